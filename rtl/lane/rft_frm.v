// Framing: finds each track's sync mark in the detector's decisions, numbers
// the codewords as rows and checks resync marks and parity. A track's framing
// state circulates in a four-register ring that meets the track's decision in
// its own slot, so a three-stage pipeline (history, Hamming distance, state
// update) closes every track's recursion within one frame.
module rft_frm #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    sova_valid,
    sova_track,
    sova_bit,
    sova_rel,
    sova_y,
    sova_flags,
    lregs_trk_ctrl,
    lregs_sync_pattern,
    lregs_sync_cfg,
    lregs_resync_pattern,
    lregs_resync_cfg,
    lregs_sector_cfg,
    lregs_sector_cfg2,
    lregs_sector_arm,
    lregs_pre_cfg,
    pqual_miss,
    frm_dec_valid,
    frm_y,
    frm_train,
    frm_train_bit,
    frm_hold,
    frm_valid,
    frm_track,
    frm_bit,
    frm_rel,
    frm_flags,
    frm_dec_flags,
    frm_bitpos,
    frm_row,
    frm_seg_flags,
    frm_parity,
    frm_pos,
    frm_pos_found,
    frm_active,
    frm_event,
    frm_event_track,
    frm_status
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_frm.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  input wire clk;
  input wire rst_n;

  // detector decisions
  input wire sova_valid;
  input wire [SLOT_W-1:0] sova_track;
  input wire sova_bit;
  input wire [REL_W-1:0] sova_rel;
  input wire [Y_W-1:0] sova_y;
  input wire [FLAG_W-1:0] sova_flags;

  // Only some fields of each register image are read.
  /* verilator lint_off UNUSEDSIGNAL */
  // per-track configuration
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_sync_pattern;
  input wire [TPL*REG_W-1:0] lregs_sync_cfg;
  input wire [TPL*REG_W-1:0] lregs_resync_pattern;
  input wire [TPL*REG_W-1:0] lregs_resync_cfg;
  input wire [TPL*REG_W-1:0] lregs_sector_cfg;
  input wire [TPL*REG_W-1:0] lregs_sector_cfg2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] lregs_sector_arm;
  // Only QUAL_EN of PRE_CFG is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_pre_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] pqual_miss;

  // every decision, with training bits
  output reg frm_dec_valid;
  output reg [Y_W-1:0] frm_y;
  output reg frm_train;
  output reg frm_train_bit;
  output reg frm_hold;

  // codeword bits
  output reg frm_valid;
  output reg [SLOT_W-1:0] frm_track;
  output reg frm_bit;
  output reg [REL_W-1:0] frm_rel;
  output reg [FLAG_W-1:0] frm_flags;
  output reg [FLAG_W-1:0] frm_dec_flags;
  output reg [CW_BIT_W-1:0] frm_bitpos;
  output reg [ROW_W-1:0] frm_row;
  output reg [2:0] frm_seg_flags;
  output reg [PAR_W-1:0] frm_parity;

  // per-track position and status
  output reg [TPL*POS_W-1:0] frm_pos;
  output reg [TPL-1:0] frm_pos_found;
  output reg [TPL-1:0] frm_active;
  output reg [EVT_W-1:0] frm_event;
  output reg [SLOT_W-1:0] frm_event_track;
  output reg [TPL*REG_W-1:0] frm_status;


  // status bits of TRK_STATUS that this unit drives
  localparam integer STATUS_POS_FOUND = 1;
  localparam integer STATUS_FLYWHEEL = 2;
  localparam integer STATUS_LOSS_OF_SYNC = 3;
  localparam integer STATUS_IN_SECTOR = 4;
  localparam integer STATUS_ROW_LSB = 16;

  // effective mark length: 0 and values above 32 read as 32
  function [LEN_W-1:0] mark_len;
    input [LEN_W-1:0] field;
    begin
      if (field == {LEN_W{1'b0}} || field > LEN_MAX) begin
        mark_len = LEN_MAX;
      end else begin
        mark_len = field;
      end
    end
  endfunction

  integer t;
  genvar slot;
  genvar pair;

  // per-slot configuration, zero for slots without a track
  wire [      REG_W-1:0] sync_pattern   [0:FRAME_LEN-1];
  wire [      REG_W-1:0] resync_pattern [0:FRAME_LEN-1];
  wire [      LEN_W-1:0] sync_len       [0:FRAME_LEN-1];
  wire [      LEN_W-1:0] resync_len     [0:FRAME_LEN-1];
  wire [      TOL_W-1:0] sync_tol       [0:FRAME_LEN-1];
  wire [      TOL_W-1:0] resync_tol     [0:FRAME_LEN-1];
  wire [      WIN_W-1:0] sync_window    [0:FRAME_LEN-1];
  wire [      WIN_W-1:0] resync_window  [0:FRAME_LEN-1];
  wire [        M_W-1:0] resync_m       [0:FRAME_LEN-1];
  wire [      ROW_W-1:0] num_cw         [0:FRAME_LEN-1];
  wire [CNT_FIELD_W-1:0] train_len      [0:FRAME_LEN-1];
  wire [     MISS_W-1:0] los_misses     [0:FRAME_LEN-1];
  wire [  FRAME_LEN-1:0] slot_enable;
  wire [  FRAME_LEN-1:0] slot_arm;
  wire [  FRAME_LEN-1:0] slot_qual;
  wire [  FRAME_LEN-1:0] slot_tone_miss;

  generate
    for (slot = 0; slot < FRAME_LEN; slot = slot + 1) begin : g_cfg
      if (slot < TPL) begin : g_track
        assign sync_pattern[slot] = lregs_sync_pattern[slot*REG_W+:REG_W];
        assign resync_pattern[slot] = lregs_resync_pattern[slot*REG_W+:REG_W];
        assign sync_len[slot] = mark_len(lregs_sync_cfg[slot*REG_W+CFG_LEN_LSB+:LEN_W]);
        assign resync_len[slot] = mark_len(lregs_resync_cfg[slot*REG_W+CFG_LEN_LSB+:LEN_W]);
        assign sync_tol[slot] = lregs_sync_cfg[slot*REG_W+CFG_TOL_LSB+:TOL_W];
        assign resync_tol[slot] = lregs_resync_cfg[slot*REG_W+CFG_TOL_LSB+:TOL_W];
        assign sync_window[slot] = lregs_sync_cfg[slot*REG_W+CFG_WIN_LSB+:WIN_W];
        assign resync_window[slot] = lregs_resync_cfg[slot*REG_W+CFG_WIN_LSB+:WIN_W];
        assign resync_m[slot] = lregs_resync_cfg[slot*REG_W+CFG_M_LSB+:M_W];
        assign num_cw[slot] = lregs_sector_cfg[slot*REG_W+SECTOR_NUM_CW_LSB+:ROW_W];
        assign train_len[slot] = lregs_sector_cfg[slot*REG_W+SECTOR_TRAIN_LSB+:CNT_FIELD_W];
        assign los_misses[slot] = lregs_sector_cfg2[slot*REG_W+SECTOR2_N_LSB+:MISS_W];
        assign slot_enable[slot] = lregs_trk_ctrl[slot*REG_W+F_CTRL_ENABLE];
        assign slot_arm[slot] = lregs_sector_arm[slot];
        assign slot_qual[slot] = lregs_pre_cfg[slot*REG_W+F_PRE_QUAL_EN];
        assign slot_tone_miss[slot] = pqual_miss[slot];
      end else begin : g_empty
        assign sync_pattern[slot] = {REG_W{1'b0}};
        assign resync_pattern[slot] = {REG_W{1'b0}};
        assign sync_len[slot] = LEN_MAX;
        assign resync_len[slot] = LEN_MAX;
        assign sync_tol[slot] = {TOL_W{1'b0}};
        assign resync_tol[slot] = {TOL_W{1'b0}};
        assign sync_window[slot] = {WIN_W{1'b0}};
        assign resync_window[slot] = {WIN_W{1'b0}};
        assign resync_m[slot] = {M_W{1'b0}};
        assign num_cw[slot] = {ROW_W{1'b0}};
        assign train_len[slot] = {CNT_FIELD_W{1'b0}};
        assign los_misses[slot] = {MISS_W{1'b0}};
        assign slot_enable[slot] = 1'b0;
        assign slot_arm[slot] = 1'b0;
        assign slot_qual[slot] = 1'b0;
        assign slot_tone_miss[slot] = 1'b0;
      end
    end
  endgenerate

  // state ring, stage 1 meets the incoming decision
  reg [ST_W-1:0] frm_state_s1;
  reg [ST_W-1:0] frm_state_s2;
  reg [ST_W-1:0] frm_state_s3;
  reg [ST_W-1:0] frm_state_s4;
  wire [ST_W-1:0] frm_state_next_s3;

  // word pipeline
  reg frm_valid_s2;
  reg [SLOT_W-1:0] frm_track_s2;
  reg [Y_W-1:0] frm_y_s2;
  reg [Y_W-1:0] frm_y_s3;
  reg frm_bit_s2;
  reg [REL_W-1:0] frm_rel_s2;
  reg [FLAG_W-1:0] frm_flags_s2;
  reg [MARK_MAX-1:0] frm_diff_s2;
  reg frm_valid_s3;
  reg [SLOT_W-1:0] frm_track_s3;
  reg frm_bit_s3;
  reg [REL_W-1:0] frm_rel_s3;
  reg [FLAG_W-1:0] frm_flags_s3;
  reg [LEN_W-1:0] frm_dist_s3;
  reg [LEN_W-1:0] frm_len_s3;
  reg [TOL_W-1:0] frm_tol_s3;

  // position tests prepared in stage 2
  reg frm_in_win_s3;
  reg frm_in_widest_s3;
  reg frm_win_last_s3;
  reg frm_early_s3;
  reg [ROW_W-1:0] frm_mark_row_s3;
  reg frm_on_time_s3;
  reg frm_mark_due_s3;
  reg frm_row_last_s3;
  reg frm_grp_wrap_s3;
  reg frm_train_last_s3;
  reg frm_mark_last_s3;
  reg frm_sync_end_s3;
  reg frm_los_hit_s3;
  reg frm_train_none_s3;
  reg frm_cw_none_s3;

  // arm requests, applied in the track's slot at stage 3
  reg [FRAME_LEN-1:0] frm_enable_q;
  reg [FRAME_LEN-1:0] frm_arm_pend;
  wire [FRAME_LEN-1:0] frm_arm_set = slot_arm | (slot_enable & ~frm_enable_q);

  // stage 1: history and masked pattern difference
  wire [MARK_MAX-1:0] frm_hist_s1 = frm_state_s1[F_HIST+:MARK_MAX];
  wire frm_search_s1 = frm_state_s1[F_MODE+:MODE_W] == MODE_SEARCH;
  wire [  MARK_MAX-1:0] frm_hist_next_s1 = sova_valid ? {frm_hist_s1[MARK_MAX-2:0], sova_bit} :
      frm_hist_s1;
  wire [     REG_W-1:0] frm_pattern_s1 = frm_search_s1 ? sync_pattern[sova_track] :
      resync_pattern[sova_track];
  wire [LEN_W-1:0] frm_len_s1 = frm_search_s1 ? sync_len[sova_track] : resync_len[sova_track];
  wire [MARK_MAX-1:0] frm_mask_s1 = ~({MARK_MAX{1'b1}} << frm_len_s1);
  wire [MARK_MAX-1:0] frm_diff_s1 = (frm_hist_next_s1 ^ frm_pattern_s1) & frm_mask_s1;

  reg [ST_W-1:0] frm_state_hist_s1;

  always @(*) begin
    frm_state_hist_s1 = frm_state_s1;
    frm_state_hist_s1[F_HIST+:MARK_MAX] = frm_hist_next_s1;
  end

  // stage 2: Hamming distance as an adder tree
  wire [      1:0] frm_pc1_s2                                                  [0:15];
  wire [      2:0] frm_pc2_s2                                                  [ 0:7];
  wire [      3:0] frm_pc3_s2                                                  [ 0:3];
  wire [      4:0] frm_pc4_s2                                                  [ 0:1];
  wire [LEN_W-1:0] frm_dist_s2 = {1'b0, frm_pc4_s2[0]} + {1'b0, frm_pc4_s2[1]};

  generate
    for (pair = 0; pair < 16; pair = pair + 1) begin : g_pc1
      assign frm_pc1_s2[pair] = {1'b0, frm_diff_s2[2*pair]} + {1'b0, frm_diff_s2[2*pair+1]};
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_pc2
      assign frm_pc2_s2[pair] = {1'b0, frm_pc1_s2[2*pair]} + {1'b0, frm_pc1_s2[2*pair+1]};
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pc3
      assign frm_pc3_s2[pair] = {1'b0, frm_pc2_s2[2*pair]} + {1'b0, frm_pc2_s2[2*pair+1]};
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_pc4
      assign frm_pc4_s2[pair] = {1'b0, frm_pc3_s2[2*pair]} + {1'b0, frm_pc3_s2[2*pair+1]};
    end
  endgenerate

  // stage 2: position tests against the track's layout
  wire [MODE_W-1:0] frm_mode_s2 = frm_state_s2[F_MODE+:MODE_W];
  wire frm_found_s2 = frm_state_s2[F_FOUND];
  wire [ROW_W-1:0] frm_row_s2 = frm_state_s2[F_ROW+:ROW_W];
  wire [CW_BIT_W-1:0] frm_bitpos_s2 = frm_state_s2[F_BITPOS+:CW_BIT_W];
  wire [CNT_FIELD_W-1:0] frm_cnt_s2 = frm_state_s2[F_CNT+:CNT_FIELD_W];
  wire [M_W-1:0] frm_grp_s2 = frm_state_s2[F_GRP+:M_W];
  wire [MISS_W-1:0] frm_miss_s2 = frm_state_s2[F_MISS+:MISS_W];
  wire frm_search_s2 = frm_mode_s2 == MODE_SEARCH;
  wire frm_data_s2 = frm_mode_s2 == MODE_DATA;
  wire frm_marking_s2 = frm_mode_s2 == MODE_MARK;

  wire [LEN_W-1:0] frm_rlen_s2 = resync_len[frm_track_s2];
  wire [M_W-1:0] frm_m_s2 = resync_m[frm_track_s2];
  wire [WIN_W-1:0] frm_rwin_s2 = resync_window[frm_track_s2];
  wire [    HALF_W-1:0] frm_half_s2 = (!frm_found_s2 || frm_rwin_s2 > {{(WIN_W - HALF_W) {1'b0}}, HALF_MAX}) ? HALF_MAX :
      frm_rwin_s2[HALF_W-1:0];
  wire frm_m_on_s2 = frm_m_s2 != {M_W{1'b0}};
  wire frm_grp_end_s2 = frm_grp_s2 == frm_m_s2 - 1'b1;
  wire frm_row_last_s2 = frm_row_s2 + 1'b1 == num_cw[frm_track_s2];

  // distance from the decision to the expected end of the mark
  wire [7:0] frm_early_dist_s2 = {2'b00, BIT_LAST - frm_bitpos_s2} + {2'b00, frm_rlen_s2};
  wire [LEN_W-1:0] frm_mark_dist_s2 = frm_rlen_s2 - 1'b1 - frm_cnt_s2[LEN_W-1:0];
  wire [6:0] frm_late_dist_s2 = {1'b0, frm_bitpos_s2} + 1'b1;

  wire frm_mark_due_s2 = frm_m_on_s2 && frm_grp_end_s2 && !frm_row_last_s2;
  wire frm_after_mark_s2 = frm_m_on_s2 && frm_grp_s2 == {M_W{1'b0}} && frm_row_s2 != {ROW_W{1'b0}};
  wire                  frm_early_in_s2 = frm_data_s2 && frm_mark_due_s2 &&
      frm_early_dist_s2 <= {3'b000, frm_half_s2};
  wire frm_mark_in_s2 = frm_marking_s2 && frm_mark_dist_s2 <= {1'b0, frm_half_s2};
  wire                  frm_late_in_s2 = frm_data_s2 && frm_after_mark_s2 &&
      frm_late_dist_s2 <= {2'b00, frm_half_s2};
  wire frm_mark_end_s2 = frm_mark_dist_s2 == {LEN_W{1'b0}};

  // After a loss of sync the search of the next mark starts right after the
  // late window of the last one and covers every row of the group in front of
  // the mark. A match there realigns to the row after that mark.
  wire frm_los_s2 = frm_state_s2[F_LOS];
  wire [ROW_W-1:0] frm_mark_row_s2 = frm_row_s2 - {{(ROW_W - M_W) {1'b0}}, frm_grp_s2} +
      {{(ROW_W - M_W) {1'b0}}, frm_m_s2};
  wire frm_los_in_s2 = frm_data_s2 && frm_los_s2 && frm_m_on_s2 &&
      frm_mark_row_s2 < num_cw[frm_track_s2] &&
      !(frm_after_mark_s2 && frm_late_dist_s2 <= {2'b00, HALF_MAX});

  // A slip widens the window of a mark whose search has already ended, so the
  // search stays closed until the decision leaves the widest window.
  wire frm_in_widest_s2 = (frm_data_s2 && frm_mark_due_s2 &&
      frm_early_dist_s2 <= {3'b000, HALF_MAX}) || frm_marking_s2 ||
      (frm_data_s2 && frm_after_mark_s2 && frm_late_dist_s2 <= {2'b00, HALF_MAX});
  wire                  frm_win_last_s2 = (frm_late_in_s2 && frm_late_dist_s2 == {2'b00, frm_half_s2}) ||
      (frm_mark_in_s2 && frm_mark_end_s2 && frm_half_s2 == {HALF_W{1'b0}});
  wire [WIN_W-1:0] frm_swin_s2 = sync_window[frm_track_s2];
  wire [MISS_W-1:0] frm_n_s2 = los_misses[frm_track_s2];

  // stage 3: decision against the pattern
  wire [MODE_W-1:0] frm_mode_s3 = frm_state_s3[F_MODE+:MODE_W];
  wire [LEN_W-1:0] frm_fresh_s3 = frm_state_s3[F_FRESH+:LEN_W];
  wire frm_slip_s3 = frm_flags_s3[FLAG_SLIP];
  wire frm_pre_s3 = frm_flags_s3[FLAG_PRE] && frm_mode_s3 == MODE_SEARCH;
  wire [LEN_W-1:0] frm_fresh_next_s3 = frm_slip_s3 ? {LEN_W{1'b0}} :
      frm_pre_s3 ? PRE_END_POS[LEN_W-1:0] : (&frm_fresh_s3) ? frm_fresh_s3 : frm_fresh_s3 + 1'b1;
  wire frm_match_s3 = frm_valid_s3 && frm_dist_s3 <= frm_tol_s3 && frm_fresh_next_s3 >= frm_len_s3;
  wire frm_enable_s3 = slot_enable[frm_track_s3];
  wire frm_arm_s3 = frm_arm_pend[frm_track_s3];

  // stage 3: next state and output word
  wire [ST_W-1:0] frm_next_s3;
  wire frm_out_valid_s3;
  wire [FLAG_W-1:0] frm_out_flags_s3;
  wire [CW_BIT_W-1:0] frm_out_bitpos_s3;
  wire [ROW_W-1:0] frm_out_row_s3;
  wire [PAR_W-1:0] frm_out_parity_s3;
  wire [EVT_W-1:0] frm_out_event_s3;
  wire in_train;

  rft_frm_track u_track (
      .state(frm_state_s3),
      .dec_valid(frm_valid_s3),
      .dec_bit(frm_bit_s3),
      .dec_flags(frm_flags_s3),
      .track_enable(frm_enable_s3),
      .track_arm(frm_arm_s3),
      .qual_on(slot_qual[frm_track_s3]),
      .fresh_next(frm_fresh_next_s3),
      .slip(frm_slip_s3),
      .pre(frm_pre_s3),
      .match(frm_match_s3),
      .sync_end(frm_sync_end_s3),
      .train_none(frm_train_none_s3),
      .cw_none(frm_cw_none_s3),
      .train_last(frm_train_last_s3),
      .in_win(frm_in_win_s3),
      .in_widest(frm_in_widest_s3),
      .win_last(frm_win_last_s3),
      .early(frm_early_s3),
      .mark_row(frm_mark_row_s3),
      .on_time(frm_on_time_s3),
      .los_hit(frm_los_hit_s3),
      .mark_last(frm_mark_last_s3),
      .row_last(frm_row_last_s3),
      .grp_wrap(frm_grp_wrap_s3),
      .mark_due(frm_mark_due_s3),
      .next_state(frm_next_s3),
      .out_valid(frm_out_valid_s3),
      .out_flags(frm_out_flags_s3),
      .out_bitpos(frm_out_bitpos_s3),
      .out_row(frm_out_row_s3),
      .out_parity(frm_out_parity_s3),
      .out_event(frm_out_event_s3),
      .in_train(in_train)
  );

  wire frm_train_bit_s3 = frm_state_s3[F_LFSR+TRAIN_LFSR_W-1];

  assign frm_state_next_s3 = frm_next_s3;

  // The qualifier's tone search miss waits for the track's slot at stage 3 and
  // leaves there as SYNC_MISS, so one point raises the code once per frame. A
  // word that raises SYNC_FOUND or SYNC_MISS itself holds it for a frame.
  reg [FRAME_LEN-1:0] frm_tone_miss_pend;
  wire frm_tone_miss_s3 = frm_tone_miss_pend[frm_track_s3];
  wire frm_tone_miss_hold_s3 = frm_out_event_s3[EVT_SYNC_MISS] | frm_out_event_s3[EVT_SYNC_FOUND];
  wire frm_tone_miss_out_s3 = frm_tone_miss_s3 & ~frm_tone_miss_hold_s3 & frm_enable_s3;

  wire [MODE_W-1:0] frm_mode_next_s3 = frm_next_s3[F_MODE+:MODE_W];
  wire frm_active_next_s3 = frm_mode_next_s3 == MODE_TRAIN || frm_mode_next_s3 == MODE_DATA ||
      frm_mode_next_s3 == MODE_MARK || frm_mode_next_s3 == MODE_TAIL;
  wire frm_found_next_s3 = frm_next_s3[F_FOUND];

  reg [REG_W-1:0] frm_status_next_s3;

  always @(*) begin
    frm_status_next_s3 = {REG_W{1'b0}};
    frm_status_next_s3[STATUS_POS_FOUND] = frm_active_next_s3 & frm_found_next_s3;
    frm_status_next_s3[STATUS_FLYWHEEL] = frm_active_next_s3 & !frm_found_next_s3;
    frm_status_next_s3[STATUS_LOSS_OF_SYNC] = frm_next_s3[F_LOS];
    frm_status_next_s3[STATUS_IN_SECTOR] = frm_active_next_s3;
    frm_status_next_s3[STATUS_ROW_LSB+:ROW_W] = frm_next_s3[F_ROW+:ROW_W];
  end

  // state ring and word pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state_s1 <= {ST_W{1'b0}};
      frm_state_s2 <= {ST_W{1'b0}};
      frm_state_s3 <= {ST_W{1'b0}};
      frm_state_s4 <= {ST_W{1'b0}};
      frm_valid_s2 <= 1'b0;
      frm_track_s2 <= {SLOT_W{1'b0}};
      frm_y_s2 <= {Y_W{1'b0}};
      frm_y_s3 <= {Y_W{1'b0}};
      frm_bit_s2 <= 1'b0;
      frm_rel_s2 <= {REL_W{1'b0}};
      frm_flags_s2 <= {FLAG_W{1'b0}};
      frm_diff_s2 <= {MARK_MAX{1'b0}};
      frm_valid_s3 <= 1'b0;
      frm_track_s3 <= {SLOT_W{1'b0}};
      frm_bit_s3 <= 1'b0;
      frm_rel_s3 <= {REL_W{1'b0}};
      frm_flags_s3 <= {FLAG_W{1'b0}};
      frm_dist_s3 <= {LEN_W{1'b0}};
      frm_len_s3 <= {LEN_W{1'b0}};
      frm_tol_s3 <= {TOL_W{1'b0}};
      frm_in_win_s3 <= 1'b0;
      frm_in_widest_s3 <= 1'b0;
      frm_win_last_s3 <= 1'b0;
      frm_early_s3 <= 1'b0;
      frm_mark_row_s3 <= {ROW_W{1'b0}};
      frm_on_time_s3 <= 1'b0;
      frm_mark_due_s3 <= 1'b0;
      frm_row_last_s3 <= 1'b0;
      frm_grp_wrap_s3 <= 1'b0;
      frm_train_last_s3 <= 1'b0;
      frm_mark_last_s3 <= 1'b0;
      frm_sync_end_s3 <= 1'b0;
      frm_los_hit_s3 <= 1'b0;
      frm_train_none_s3 <= 1'b0;
      frm_cw_none_s3 <= 1'b0;
    end else begin
      frm_state_s1 <= frm_state_s4;
      frm_state_s2 <= frm_state_hist_s1;
      frm_state_s3 <= frm_state_s2;
      frm_state_s4 <= frm_state_next_s3;

      frm_valid_s2 <= sova_valid;
      frm_track_s2 <= sova_track;
      frm_y_s2 <= sova_valid ? sova_y : {Y_W{1'b0}};
      frm_y_s3 <= frm_y_s2;
      frm_bit_s2 <= sova_bit & sova_valid;
      frm_rel_s2 <= sova_valid ? sova_rel : {REL_W{1'b0}};
      frm_flags_s2 <= sova_valid ? sova_flags : {FLAG_W{1'b0}};
      frm_diff_s2 <= frm_diff_s1;

      frm_valid_s3 <= frm_valid_s2;
      frm_track_s3 <= frm_track_s2;
      frm_bit_s3 <= frm_bit_s2;
      frm_rel_s3 <= frm_rel_s2;
      frm_flags_s3 <= frm_flags_s2;
      frm_dist_s3 <= frm_dist_s2;
      frm_len_s3 <= frm_search_s2 ? sync_len[frm_track_s2] : frm_rlen_s2;
      frm_tol_s3 <= frm_search_s2 ? sync_tol[frm_track_s2] : resync_tol[frm_track_s2];
      frm_in_win_s3 <= frm_early_in_s2 || frm_mark_in_s2 || frm_late_in_s2 || frm_los_in_s2;
      frm_in_widest_s3 <= frm_in_widest_s2;
      frm_win_last_s3 <= frm_win_last_s2;
      frm_early_s3 <= frm_early_in_s2 || frm_los_in_s2;
      frm_mark_row_s3 <= frm_mark_row_s2;
      frm_on_time_s3 <= frm_marking_s2 && frm_mark_end_s2;
      frm_mark_due_s3 <= frm_mark_due_s2;
      frm_row_last_s3 <= frm_row_last_s2;
      frm_grp_wrap_s3 <= !frm_m_on_s2 || frm_grp_end_s2;
      frm_train_last_s3 <= frm_cnt_s2 + 1'b1 == train_len[frm_track_s2];
      frm_mark_last_s3 <= frm_mark_end_s2;
      // With the qualifier on, the window counts from FLAG_PRE only.
      frm_sync_end_s3 <= frm_swin_s2 != {WIN_W{1'b0}} && frm_cnt_s2 + 1'b1 == frm_swin_s2 &&
          !frm_state_s2[F_PRE_WAIT];
      frm_los_hit_s3 <= frm_n_s2 != {MISS_W{1'b0}} && frm_miss_s2 + 1'b1 == frm_n_s2;
      frm_train_none_s3 <= train_len[frm_track_s2] == {CNT_FIELD_W{1'b0}};
      frm_cw_none_s3 <= num_cw[frm_track_s2] == {ROW_W{1'b0}};
    end
  end

  // arm requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_enable_q <= {FRAME_LEN{1'b0}};
      frm_arm_pend <= {FRAME_LEN{1'b0}};
    end else begin
      frm_enable_q <= slot_enable;
      for (t = 0; t < FRAME_LEN; t = t + 1) begin
        if (frm_arm_set[t]) begin
          frm_arm_pend[t] <= 1'b1;
        end else if (frm_track_s3 == t[SLOT_W-1:0]) begin
          frm_arm_pend[t] <= 1'b0;
        end
      end
    end
  end

  // pending tone search misses, dropped when the track is disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_tone_miss_pend <= {FRAME_LEN{1'b0}};
    end else begin
      for (t = 0; t < FRAME_LEN; t = t + 1) begin
        if (slot_tone_miss[t]) begin
          frm_tone_miss_pend[t] <= 1'b1;
        end else if (frm_track_s3 == t[SLOT_W-1:0] && !(frm_enable_s3 && frm_tone_miss_hold_s3)) begin
          frm_tone_miss_pend[t] <= 1'b0;
        end
      end
    end
  end

  // output word and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_dec_valid <= 1'b0;
      frm_y <= {Y_W{1'b0}};
      frm_train <= 1'b0;
      frm_train_bit <= 1'b0;
      frm_hold <= 1'b0;
      frm_valid <= 1'b0;
      frm_track <= {SLOT_W{1'b0}};
      frm_bit <= 1'b0;
      frm_rel <= {REL_W{1'b0}};
      frm_flags <= {FLAG_W{1'b0}};
      frm_dec_flags <= {FLAG_W{1'b0}};
      frm_bitpos <= {CW_BIT_W{1'b0}};
      frm_row <= {ROW_W{1'b0}};
      frm_seg_flags <= 3'b000;
      frm_parity <= PAR_NONE;
      frm_event <= {EVT_W{1'b0}};
      frm_event_track <= {SLOT_W{1'b0}};
    end else begin
      frm_dec_valid <= frm_valid_s3;
      frm_y <= frm_y_s3;
      frm_train <= in_train & frm_found_next_s3;
      frm_train_bit <= in_train && frm_train_bit_s3;
      frm_hold <= in_train & !frm_found_next_s3;
      frm_valid <= frm_out_valid_s3;
      frm_track <= frm_track_s3;
      frm_bit <= frm_bit_s3;
      frm_rel <= frm_out_valid_s3 ? frm_rel_s3 : {REL_W{1'b0}};
      frm_flags <= frm_out_valid_s3 ? frm_out_flags_s3 : frm_flags_s3;
      frm_dec_flags <= frm_flags_s3;
      frm_bitpos <= frm_out_bitpos_s3;
      frm_row <= frm_out_row_s3;
      frm_seg_flags <= frm_out_valid_s3 ?
          {!frm_found_next_s3, frm_next_s3[F_RESYNC_CUR], frm_found_next_s3} : 3'b000;
      frm_parity <= frm_out_valid_s3 ? frm_out_parity_s3 : {PAR_W{1'b0}};
      frm_event <= frm_out_event_s3 | ({{(EVT_W - 1) {1'b0}}, frm_tone_miss_out_s3} << EVT_SYNC_MISS);
      frm_event_track <= frm_track_s3;
    end
  end

  // per-track position and status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_pos <= {(TPL * POS_W) {1'b0}};
      frm_pos_found <= {TPL{1'b0}};
      frm_active <= {TPL{1'b0}};
      frm_status <= {(TPL * REG_W) {1'b0}};
    end else begin
      for (t = 0; t < TPL; t = t + 1) begin
        if (frm_track_s3 == t[SLOT_W-1:0]) begin
          frm_pos[t*POS_W+:POS_W] <= {frm_next_s3[F_ROW+:ROW_W], frm_next_s3[F_BITPOS+:CW_BIT_W]};
          frm_pos_found[t] <= frm_found_next_s3;
          frm_active[t] <= frm_active_next_s3;
          frm_status[t*REG_W+:REG_W] <= frm_status_next_s3;
        end
      end
    end
  end

endmodule

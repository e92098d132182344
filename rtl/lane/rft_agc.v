// Fine gain, gain loop and AFE control bus of one lane. Each front-end word
// is scaled by its track's fine gain, chosen a cycle ahead. In the track's
// slot its loop state takes the error that waited since its last slot (the
// qualifier's during acquisition, the tentative detector's from the marked
// word on), steps the VGA code when the fine gain leaves its window and owes
// the fine gain a factor of two until the AFE has applied the step. The codes
// last sent per track ride in a four-entry ring, and a difference sends one
// bus update.
module rft_agc #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    fe_valid,
    fe_track,
    fe_sample,
    fe_flags,
    fe_ofs_code,
    fe_event,
    fe_dropout_active,
    lregs_trk_ctrl,
    lregs_agc_cfg,
    lregs_agc_loop,
    tdet_valid,
    tdet_track,
    tdet_y,
    tdet_s,
    tdet_flags,
    pqual_search,
    pqual_acq,
    pqual_gain_load,
    pqual_gain,
    pqual_gerr_valid,
    pqual_gerr_track,
    pqual_gerr,
    agc_valid,
    agc_track,
    agc_sample,
    agc_flags,
    agc_gain_state,
    afe_valid,
    afe_track,
    afe_vga,
    afe_offset
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // register fields
  localparam integer GAIN_FRAC = 8;
  localparam integer CFG_GAIN_LSB = 0;
  localparam integer CFG_VGA_LSB = 16;
  localparam integer SHIFT_W = 4;
  localparam integer LAT_W = 4;
  localparam integer AGC_STEP_W = 4;
  localparam integer DWELL_W = 8;

  // loop state
  localparam integer G_W = 18;
  localparam integer G_FRAC = 16;
  localparam integer ERR_W = 11;
  localparam integer ERR_MIN_SHIFT = 4;
  localparam integer S_COARSE_W = TDET_S_W - ERR_MIN_SHIFT;
  localparam integer AGC_DELTA_W = ERR_W + G_FRAC;
  localparam integer SUM_W = AGC_DELTA_W + 1;
  localparam integer HOLD_W = 7;
  localparam integer DIR_W = 2;
  localparam [DIR_W-1:0] DIR_NONE = 2'd0;
  localparam [DIR_W-1:0] DIR_UP = 2'd1;
  localparam [DIR_W-1:0] DIR_DOWN = 2'd2;
  localparam [G_W-1:0] G_MAX = {G_W{1'b1}};
  localparam [VGA_W-1:0] VGA_STEP = 8'd16;
  localparam [VGA_W-1:0] VGA_TOP = 8'd239;

  // Tentative words in flight after a fine gain correction still hold
  // samples scaled the old way, about 67 frames at a ratio of 0.24, so the
  // loop waits 96 frames before it adapts again. The qualifier's words of
  // acquisition lag by less than 4 frames.
  localparam [HOLD_W-1:0] SETTLE = 7'd96;
  localparam [HOLD_W-1:0] SETTLE_ACQ = 7'd4;

  // Fine gain window, 0.625 to 2.5. Neither edge lies on the needed gain of
  // a track 6 dB off the nominal level (0.5 or 2.0), so such a track steps
  // at the zero-gain start or never, and not in the middle of acquisition.
  localparam [G_W-1:0] G_STEP_UP = 18'h28000;
  localparam [G_W-1:0] G_STEP_DOWN = 18'h0A000;

  // Everything a slot reads of its track, as one word per track
  localparam integer W_EN = 0;
  localparam integer W_HOLD_HW = W_EN + 1;
  localparam integer W_CFG_GAIN = W_HOLD_HW + 1;
  localparam integer W_CFG_VGA = W_CFG_GAIN + FGAIN_W;
  localparam integer W_LOOP_EN = W_CFG_VGA + VGA_W;
  localparam integer W_SEARCH_EN = W_LOOP_EN + 1;
  localparam integer W_LAT = W_SEARCH_EN + 1;
  localparam integer W_SEARCH_STEP = W_LAT + LAT_W;
  localparam integer W_DWELL_CFG = W_SEARCH_STEP + AGC_STEP_W;
  localparam integer W_SEARCH = W_DWELL_CFG + DWELL_W;
  localparam integer W_ACQ = W_SEARCH + 1;
  localparam integer W_DROPOUT = W_ACQ + 1;
  localparam integer W_G = W_DROPOUT + 1;
  localparam integer W_V = W_G + G_W;
  localparam integer W_HOLD = W_V + VGA_W;
  localparam integer W_DIR = W_HOLD + HOLD_W;
  localparam integer W_SHORT = W_DIR + DIR_W;
  localparam integer W_DWELL = W_SHORT + 1;
  localparam integer W_CLIP = W_DWELL + DWELL_W;
  localparam integer W_DD_PEND = W_CLIP + 1;
  localparam integer W_DA_PEND = W_DD_PEND + 1;
  localparam integer W_LOAD_PEND = W_DA_PEND + 1;
  localparam integer W_LOAD = W_LOAD_PEND + 1;
  localparam integer W_CLAMPED = W_LOAD + FGAIN_W;
  localparam integer SLOT_WORD_W = W_CLAMPED + G_W;

  // datapath widths
  localparam integer PROD_W = X_W + FGAIN_W + 1;
  localparam integer SCALED_W = PROD_W - GAIN_FRAC;
  localparam integer SENT_W = VGA_W + OFS_W;

  // The gain word is one stage behind the front end, whose slot is zero in
  // reset, so its slot resets to the last one and the order holds across the
  // release of reset.
  localparam [SLOT_W-1:0] TRACK_RESET = {SLOT_W{1'b1}};

  localparam signed [X_W-1:0] SAMPLE_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam signed [X_W-1:0] SAMPLE_MIN = {1'b1, {(X_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire fe_valid;
  input wire [SLOT_W-1:0] fe_track;
  input wire [X_W-1:0] fe_sample;
  input wire [FLAG_W-1:0] fe_flags;
  input wire [OFS_W-1:0] fe_ofs_code;
  // Only the saturation event is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EVT_W-1:0] fe_event;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] fe_dropout_active;
  // Only a few fields of each register image are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_agc_cfg;
  input wire [TPL*REG_W-1:0] lregs_agc_loop;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tdet_valid;
  input wire [SLOT_W-1:0] tdet_track;
  input wire [Y_W-1:0] tdet_y;
  input wire [TDET_S_W-1:0] tdet_s;
  // Only FREEZE and FLAG_PRE of the tentative word are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FLAG_W-1:0] tdet_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] pqual_search;
  input wire [TPL-1:0] pqual_acq;
  input wire [TPL-1:0] pqual_gain_load;
  input wire [TPL*FGAIN_W-1:0] pqual_gain;
  input wire pqual_gerr_valid;
  input wire [SLOT_W-1:0] pqual_gerr_track;
  input wire [GERR_W-1:0] pqual_gerr;
  output reg agc_valid;
  output reg [SLOT_W-1:0] agc_track;
  output reg [X_W-1:0] agc_sample;
  output reg [FLAG_W-1:0] agc_flags;
  output wire [TPL*REG_W-1:0] agc_gain_state;
  output reg afe_valid;
  output reg [SLOT_W-1:0] afe_track;
  output reg [VGA_W-1:0] afe_vga;
  output reg [OFS_W-1:0] afe_offset;

  // One track's word of a per-track vector, zero for slots without a track
  function [SLOT_WORD_W-1:0] track_word;
    input [TPL*SLOT_WORD_W-1:0] vector;
    input [TPL-1:0] sel;
    integer k;
    begin
      track_word = {SLOT_WORD_W{1'b0}};
      for (k = 0; k < TPL; k = k + 1) begin
        if (sel[k]) track_word = vector[k*SLOT_WORD_W+:SLOT_WORD_W];
      end
    end
  endfunction

  // The front end's slot counts through the frame from zero after reset, so
  // a ring of one-hot selects follows it here. Decoding fe_track instead put
  // a wide select on the path into the loop update, which missed the clock.
  reg [FRAME_LEN-1:0] agc_sel_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) agc_sel_s1 <= {{(FRAME_LEN - 1) {1'b0}}, 1'b1};
    else agc_sel_s1 <= {agc_sel_s1[FRAME_LEN-2:0], agc_sel_s1[FRAME_LEN-1]};
  end

  // One loop update of the fine gain, clamped to its range
  function [G_W-1:0] gain_step;
    input [G_W-1:0] gain;
    input signed [AGC_DELTA_W-1:0] delta;
    reg signed [SUM_W-1:0] sum;
    begin
      sum = $signed({{(SUM_W - G_W) {1'b0}}, gain}) - {delta[AGC_DELTA_W-1], delta};
      if (sum[SUM_W-1]) gain_step = {G_W{1'b0}};
      else if (sum[SUM_W-2:G_W] != {(SUM_W - 1 - G_W) {1'b0}}) gain_step = G_MAX;
      else gain_step = sum[G_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------- loop state

  // Per-track state, read in the track's slot and written in the cycle after
  reg [TPL*G_W-1:0] agc_g_q;
  reg [TPL*VGA_W-1:0] agc_v_q;
  reg [TPL*HOLD_W-1:0] agc_hold_q;
  reg [TPL*DIR_W-1:0] agc_dir_q;
  reg [TPL-1:0] agc_short_q;
  reg [TPL*DWELL_W-1:0] agc_dwell_q;
  reg [TPL-1:0] agc_clip_q;

  // errors and loads waiting for their track's slot
  reg [TPL-1:0] agc_dd_pend_q;
  reg [TPL*ERR_W-1:0] agc_dd_err_q;
  reg [TPL-1:0] agc_da_pend_q;
  reg [TPL*ERR_W-1:0] agc_da_err_q;
  reg [TPL-1:0] agc_load_pend_q;
  reg [TPL*FGAIN_W-1:0] agc_load_q;
  reg [TPL-1:0] agc_dd_allow;

  // Each track's pending errors are shifted by its own AGC_LOOP fields, the
  // source is chosen by the track's own acquisition flag, and the loop update
  // is added to the track's own gain, all before the slot's track is
  // selected. The one-hot track select then follows the adder instead of
  // feeding it, at the cost of one adder per track.
  wire [TPL*SLOT_WORD_W-1:0] agc_words;

  genvar d;
  generate
    for (d = 0; d < TPL; d = d + 1) begin : g_word
      wire [REG_W-1:0] loop_cfg = lregs_agc_loop[d*REG_W+:REG_W];
      wire [SHIFT_W-1:0] acq_shift = loop_cfg[F_AGC_ACQ_SHIFT_LSB+:SHIFT_W];
      wire [SHIFT_W-1:0] trk_shift = loop_cfg[F_AGC_TRK_SHIFT_LSB+:SHIFT_W];
      wire [AGC_DELTA_W-1:0] delta_da = $signed(
          {agc_da_err_q[d*ERR_W+:ERR_W], {G_FRAC{1'b0}}}
      ) >>> acq_shift;
      wire [AGC_DELTA_W-1:0] delta_dd = $signed(
          {agc_dd_err_q[d*ERR_W+:ERR_W], {G_FRAC{1'b0}}}
      ) >>> trk_shift;
      wire [AGC_DELTA_W-1:0] delta = pqual_acq[d] ? delta_da : delta_dd;
      wire [G_W-1:0] clamped = gain_step(agc_g_q[d*G_W+:G_W], delta);
      assign agc_words[d*SLOT_WORD_W+:SLOT_WORD_W] = {
        clamped,
        agc_load_q[d*FGAIN_W+:FGAIN_W],
        agc_load_pend_q[d],
        agc_da_pend_q[d],
        agc_dd_pend_q[d],
        agc_clip_q[d],
        agc_dwell_q[d*DWELL_W+:DWELL_W],
        agc_short_q[d],
        agc_dir_q[d*DIR_W+:DIR_W],
        agc_hold_q[d*HOLD_W+:HOLD_W],
        agc_v_q[d*VGA_W+:VGA_W],
        agc_g_q[d*G_W+:G_W],
        fe_dropout_active[d],
        pqual_acq[d],
        pqual_search[d],
        loop_cfg[F_AGC_SEARCH_DWELL_LSB+:DWELL_W],
        loop_cfg[F_AGC_SEARCH_STEP_LSB+:AGC_STEP_W],
        loop_cfg[F_AGC_VGA_LATENCY_LSB+:LAT_W],
        loop_cfg[F_AGC_SEARCH_EN],
        loop_cfg[F_AGC_LOOP_EN],
        lregs_agc_cfg[d*REG_W+CFG_VGA_LSB+:VGA_W],
        lregs_agc_cfg[d*REG_W+CFG_GAIN_LSB+:FGAIN_W],
        lregs_trk_ctrl[d*REG_W+F_CTRL_ADAPT_HOLD],
        lregs_trk_ctrl[d*REG_W+F_CTRL_ENABLE]
      };
    end
  endgenerate

  wire [SLOT_WORD_W-1:0] agc_word_s1 = track_word(agc_words, agc_sel_s1[TPL-1:0]);

  wire agc_slot_used_s1 = |agc_sel_s1[TPL-1:0];
  wire agc_en_s1 = agc_word_s1[W_EN];
  wire agc_hold_hw_s1 = agc_word_s1[W_HOLD_HW];
  wire [FGAIN_W-1:0] agc_cfg_gain_s1 = agc_word_s1[W_CFG_GAIN+:FGAIN_W];
  wire [VGA_W-1:0] agc_cfg_vga_s1 = agc_word_s1[W_CFG_VGA+:VGA_W];

  // AGC_LOOP fields
  wire agc_loop_en_s1 = agc_word_s1[W_LOOP_EN];
  wire agc_search_en_s1 = agc_word_s1[W_SEARCH_EN];
  wire [LAT_W-1:0] agc_latency_s1 = agc_word_s1[W_LAT+:LAT_W];
  wire [AGC_STEP_W-1:0] agc_search_step_s1 = agc_word_s1[W_SEARCH_STEP+:AGC_STEP_W];
  wire [DWELL_W-1:0] agc_dwell_cfg_s1 = agc_word_s1[W_DWELL_CFG+:DWELL_W];
  wire agc_loop_on_s1 = agc_en_s1 & agc_loop_en_s1;

  // per-track lines of the lane vectors
  wire agc_search_s1 = agc_word_s1[W_SEARCH];
  wire agc_acq_s1 = agc_word_s1[W_ACQ];
  wire agc_dropout_s1 = agc_word_s1[W_DROPOUT];

  wire [G_W-1:0] agc_g_old_s1 = agc_word_s1[W_G+:G_W];
  wire [VGA_W-1:0] agc_v_old_s1 = agc_word_s1[W_V+:VGA_W];
  wire [HOLD_W-1:0] agc_hold_old_s1 = agc_word_s1[W_HOLD+:HOLD_W];
  wire [DIR_W-1:0] agc_dir_old_s1 = agc_word_s1[W_DIR+:DIR_W];
  wire agc_short_old_s1 = agc_word_s1[W_SHORT];
  wire [DWELL_W-1:0] agc_dwell_old_s1 = agc_word_s1[W_DWELL+:DWELL_W];
  wire agc_clip_old_s1 = agc_word_s1[W_CLIP];
  wire agc_dd_pend_s1 = agc_word_s1[W_DD_PEND];
  wire agc_da_pend_s1 = agc_word_s1[W_DA_PEND];
  wire agc_load_pend_s1 = agc_word_s1[W_LOAD_PEND];
  wire [FGAIN_W-1:0] agc_load_s1 = agc_word_s1[W_LOAD+:FGAIN_W];
  wire [G_W-1:0] agc_clamped_s1 = agc_word_s1[W_CLAMPED+:G_W];

  // Fine gain of the next slot, chosen a cycle ahead. Selecting it in the
  // word's own cycle put the one-hot select in front of the multiplier,
  // which missed the clock. The state of that slot was written two cycles
  // earlier, so nothing is lost.
  wire [TPL-1:0] agc_sel_next = {agc_sel_s1[TPL-2:0], agc_sel_s1[FRAME_LEN-1]};
  wire [SLOT_WORD_W-1:0] agc_word_next = track_word(agc_words, agc_sel_next);
  wire agc_loop_on_next = agc_word_next[W_EN] & agc_word_next[W_LOOP_EN];
  wire [FGAIN_W-1:0] agc_gain_next = agc_loop_on_next ? agc_word_next[W_G+GAIN_FRAC+:FGAIN_W] :
      agc_word_next[W_CFG_GAIN+:FGAIN_W];

  reg [FGAIN_W-1:0] agc_gain_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) agc_gain_s1 <= {FGAIN_W{1'b0}};
    else agc_gain_s1 <= agc_gain_next;
  end

  // 1. zero-gain start or one loop update
  wire agc_busy_s1 = agc_hold_old_s1 != {HOLD_W{1'b0}};
  wire agc_adapt_s1 = ~agc_load_pend_s1 & ~agc_busy_s1 & ~agc_hold_hw_s1 & ~agc_search_s1;
  wire agc_use_s1 = agc_adapt_s1 & (agc_acq_s1 ? agc_da_pend_s1 : agc_dd_pend_s1);

  wire [G_W-1:0] agc_g1_s1 = agc_load_pend_s1 ? {agc_load_s1, {GAIN_FRAC{1'b0}}} :
      agc_use_s1 ? agc_clamped_s1 : agc_g_old_s1;

  wire [HOLD_W-1:0] agc_hold_dec_s1 = agc_busy_s1 ? agc_hold_old_s1 - 1'b1 : {HOLD_W{1'b0}};
  wire agc_searching_s1 = agc_search_s1 & agc_search_en_s1;
  wire agc_clip_now_s1 = agc_clip_old_s1 |
      (fe_event[EVT_SAT] & (agc_dwell_old_s1 >= {{(DWELL_W - LAT_W) {1'b0}}, agc_latency_s1}));
  wire [DWELL_W-1:0] agc_dwell_inc_s1 = agc_dwell_old_s1 + 1'b1;

  // The rest of the slot runs one cycle later, because the update above
  // fills the cycle. The track's next slot is a frame away.
  reg agc_here_s2;
  reg [SLOT_W-1:0] agc_track_s2;
  reg agc_loop_on_s2;
  reg [FGAIN_W-1:0] agc_cfg_gain_s2;
  reg [VGA_W-1:0] agc_cfg_vga_s2;
  reg [G_W-1:0] agc_g1_s2;
  reg [VGA_W-1:0] agc_v_old_s2;
  reg [HOLD_W-1:0] agc_hold_dec_s2;
  reg [DIR_W-1:0] agc_dir_old_s2;
  reg agc_short_old_s2;
  reg agc_acq_s2;
  reg agc_window_s2;
  reg [LAT_W-1:0] agc_latency_s2;
  reg agc_searching_s2;
  reg agc_clip_now_s2;
  reg [DWELL_W-1:0] agc_dwell_inc_s2;
  reg agc_window_end_s2;
  reg agc_dropout_s2;
  reg [AGC_STEP_W-1:0] agc_search_step_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_here_s2 <= 1'b0;
      agc_track_s2 <= {SLOT_W{1'b0}};
      agc_loop_on_s2 <= 1'b0;
      agc_cfg_gain_s2 <= {FGAIN_W{1'b0}};
      agc_cfg_vga_s2 <= {VGA_W{1'b0}};
      agc_g1_s2 <= {G_W{1'b0}};
      agc_v_old_s2 <= {VGA_W{1'b0}};
      agc_hold_dec_s2 <= {HOLD_W{1'b0}};
      agc_dir_old_s2 <= DIR_NONE;
      agc_short_old_s2 <= 1'b0;
      agc_acq_s2 <= 1'b0;
      agc_window_s2 <= 1'b0;
      agc_latency_s2 <= {LAT_W{1'b0}};
      agc_searching_s2 <= 1'b0;
      agc_clip_now_s2 <= 1'b0;
      agc_dwell_inc_s2 <= {DWELL_W{1'b0}};
      agc_window_end_s2 <= 1'b0;
      agc_dropout_s2 <= 1'b0;
      agc_search_step_s2 <= {AGC_STEP_W{1'b0}};
    end else begin
      agc_here_s2 <= agc_slot_used_s1;
      agc_track_s2 <= fe_track;
      agc_loop_on_s2 <= agc_loop_on_s1;
      agc_cfg_gain_s2 <= agc_cfg_gain_s1;
      agc_cfg_vga_s2 <= agc_cfg_vga_s1;
      agc_g1_s2 <= agc_g1_s1;
      agc_v_old_s2 <= agc_v_old_s1;
      agc_hold_dec_s2 <= agc_hold_dec_s1;
      agc_dir_old_s2 <= agc_dir_old_s1;
      agc_short_old_s2 <= agc_short_old_s1;
      agc_acq_s2 <= agc_acq_s1;
      agc_window_s2 <= ~agc_busy_s1 & ~agc_hold_hw_s1 & ~agc_search_s1;
      agc_latency_s2 <= agc_latency_s1;
      agc_searching_s2 <= agc_searching_s1;
      agc_clip_now_s2 <= agc_clip_now_s1;
      agc_dwell_inc_s2 <= agc_dwell_inc_s1;
      agc_window_end_s2 <= agc_dwell_inc_s1 == agc_dwell_cfg_s1;
      agc_dropout_s2 <= agc_dropout_s1;
      agc_search_step_s2 <= agc_search_step_s1;
    end
  end

  // 2. fine gain correction owed to an earlier VGA step
  wire [HOLD_W-1:0] agc_settle_old_s2 = agc_short_old_s2 ? SETTLE_ACQ : SETTLE;
  wire agc_correct_s2 = (agc_dir_old_s2 != DIR_NONE) & (agc_hold_dec_s2 == agc_settle_old_s2);
  wire [G_W-1:0] agc_g_double_s2 = agc_g1_s2[G_W-1] ? G_MAX : {agc_g1_s2[G_W-2:0], 1'b0};
  wire [G_W-1:0] agc_g2_s2 = !agc_correct_s2 ? agc_g1_s2 :
      (agc_dir_old_s2 == DIR_UP) ? {1'b0, agc_g1_s2[G_W-1:1]} : agc_g_double_s2;
  wire [DIR_W-1:0] agc_dir2_s2 = agc_correct_s2 ? DIR_NONE : agc_dir_old_s2;

  // 3. fine gain window
  wire agc_step_up_s2 = agc_window_s2 & (agc_g2_s2 >= G_STEP_UP) & (agc_v_old_s2 <= VGA_TOP);
  wire agc_step_down_s2 = agc_window_s2 & (agc_g2_s2 < G_STEP_DOWN) & (agc_v_old_s2 >= VGA_STEP);
  wire agc_step_s2 = agc_step_up_s2 | agc_step_down_s2;
  wire [HOLD_W-1:0] agc_settle_new_s2 = agc_acq_s2 ? SETTLE_ACQ : SETTLE;
  wire [HOLD_W-1:0] agc_hold_step_s2 = agc_settle_new_s2 + ((agc_latency_s2 == {LAT_W{1'b0}}) ?
      {{(HOLD_W - 1) {1'b0}}, 1'b1} : {{(HOLD_W - LAT_W) {1'b0}}, agc_latency_s2});
  wire [VGA_W-1:0] agc_v3_s2 = agc_step_up_s2 ? agc_v_old_s2 + VGA_STEP :
      agc_step_down_s2 ? agc_v_old_s2 - VGA_STEP : agc_v_old_s2;
  wire [DIR_W-1:0] agc_dir3_s2 = agc_step_up_s2 ? DIR_UP : agc_step_down_s2 ? DIR_DOWN :
      agc_dir2_s2;
  wire [HOLD_W-1:0] agc_hold3_s2 = agc_step_s2 ? agc_hold_step_s2 : agc_hold_dec_s2;
  wire agc_short3_s2 = agc_step_s2 ? agc_acq_s2 : agc_short_old_s2;

  // 4. VGA range search
  wire [VGA_W:0] agc_v_up_s2 = {1'b0, agc_v3_s2} + {{(VGA_W + 1 - AGC_STEP_W) {1'b0}}, agc_search_step_s2};
  wire [VGA_W:0] agc_v_down_s2 = {1'b0, agc_v3_s2} -
      {{(VGA_W + 1 - AGC_STEP_W) {1'b0}}, agc_search_step_s2};
  reg [VGA_W-1:0] agc_v4_s2;
  always @(*) begin
    agc_v4_s2 = agc_v3_s2;
    if (agc_searching_s2 && agc_window_end_s2) begin
      if (agc_clip_now_s2)
        agc_v4_s2 = agc_v_down_s2[VGA_W] ? {VGA_W{1'b0}} : agc_v_down_s2[VGA_W-1:0];
      else if (agc_dropout_s2)
        agc_v4_s2 = agc_v_up_s2[VGA_W] ? {VGA_W{1'b1}} : agc_v_up_s2[VGA_W-1:0];
    end
  end
  wire [DWELL_W-1:0] agc_dwell4_s2 = (agc_searching_s2 & ~agc_window_end_s2) ? agc_dwell_inc_s2 :
      {DWELL_W{1'b0}};
  wire agc_clip4_s2 = agc_searching_s2 & ~agc_window_end_s2 & agc_clip_now_s2;

  // state after the slot, or the register values with the loop off
  wire [G_W-1:0] agc_g_new_s2 = agc_loop_on_s2 ? agc_g2_s2 : {agc_cfg_gain_s2, {GAIN_FRAC{1'b0}}};
  wire [VGA_W-1:0] agc_v_new_s2 = agc_loop_on_s2 ? agc_v4_s2 : agc_cfg_vga_s2;
  wire [HOLD_W-1:0] agc_hold_new_s2 = agc_loop_on_s2 ? agc_hold3_s2 : {HOLD_W{1'b0}};
  wire [DIR_W-1:0] agc_dir_new_s2 = agc_loop_on_s2 ? agc_dir3_s2 : DIR_NONE;
  wire agc_short_new_s2 = agc_loop_on_s2 & agc_short3_s2;
  wire [DWELL_W-1:0] agc_dwell_new_s2 = agc_loop_on_s2 ? agc_dwell4_s2 : {DWELL_W{1'b0}};
  wire agc_clip_new_s2 = agc_loop_on_s2 & agc_clip4_s2;

  // arriving errors, positive when the signal is too large
  wire signed [ERR_W-1:0] agc_dd_diff = $signed(
      {{(ERR_W - Y_W) {tdet_y[Y_W-1]}}, tdet_y}
  ) - $signed(
      {{(ERR_W - TDET_S_W) {tdet_s[TDET_S_W-1]}}, tdet_s}
  );
  wire [ERR_W-1:0] agc_dd_arrive_err = tdet_s[TDET_S_W-1] ? -agc_dd_diff : agc_dd_diff;
  wire agc_dd_arrive = tdet_valid & ~tdet_flags[FLAG_FREEZE] & (tdet_s != {TDET_S_W{1'b0}});

  // |s| in steps of 16 for the ERR_MIN test, exact at -512 as an unsigned value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TDET_S_W-1:0] agc_dd_s_mag = tdet_s[TDET_S_W-1] ? -tdet_s : tdet_s;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [S_COARSE_W-1:0] agc_dd_s_coarse = agc_dd_s_mag[TDET_S_W-1:ERR_MIN_SHIFT];

  genvar t;
  generate
    for (t = 0; t < TPL; t = t + 1) begin : g_track
      localparam [SLOT_W-1:0] SLOT = t;
      wire here = agc_sel_s1[SLOT];
      wire write = agc_here_s2 & (agc_track_s2 == SLOT);
      wire [AGC_ERR_MIN_W-1:0] err_min = lregs_agc_loop[t*REG_W+F_AGC_ERR_MIN_LSB+:AGC_ERR_MIN_W];
      wire dd_large = agc_dd_s_coarse >= {{(S_COARSE_W - AGC_ERR_MIN_W) {1'b0}}, err_min};
      wire dd_word = tdet_valid & (tdet_track == SLOT);
      wire dd_in = agc_dd_arrive & dd_large & (tdet_track == SLOT) &
          (agc_dd_allow[t] | tdet_flags[FLAG_PRE]);
      wire da_in = pqual_gerr_valid & (pqual_gerr_track == SLOT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          agc_g_q[t*G_W+:G_W] <= {G_W{1'b0}};
          agc_v_q[t*VGA_W+:VGA_W] <= {VGA_W{1'b0}};
          agc_hold_q[t*HOLD_W+:HOLD_W] <= {HOLD_W{1'b0}};
          agc_dir_q[t*DIR_W+:DIR_W] <= DIR_NONE;
          agc_short_q[t] <= 1'b0;
          agc_dwell_q[t*DWELL_W+:DWELL_W] <= {DWELL_W{1'b0}};
          agc_clip_q[t] <= 1'b0;
        end else if (write) begin
          agc_g_q[t*G_W+:G_W] <= agc_g_new_s2;
          agc_v_q[t*VGA_W+:VGA_W] <= agc_v_new_s2;
          agc_hold_q[t*HOLD_W+:HOLD_W] <= agc_hold_new_s2;
          agc_dir_q[t*DIR_W+:DIR_W] <= agc_dir_new_s2;
          agc_short_q[t] <= agc_short_new_s2;
          agc_dwell_q[t*DWELL_W+:DWELL_W] <= agc_dwell_new_s2;
          agc_clip_q[t] <= agc_clip_new_s2;
        end
      end

      // Tentative words of the preamble tone are skipped, tracking starts
      // with the word that carries FLAG_PRE.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) agc_dd_allow[t] <= 1'b1;
        else
          agc_dd_allow[t] <= (agc_dd_allow[t] | (dd_word & tdet_flags[FLAG_PRE])) &
            ~pqual_acq[t] & ~pqual_search[t];
      end

      // A word that arrives in the track's slot waits for the next one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          agc_dd_pend_q[t] <= 1'b0;
          agc_dd_err_q[t*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
          agc_da_pend_q[t] <= 1'b0;
          agc_da_err_q[t*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
          agc_load_pend_q[t] <= 1'b0;
          agc_load_q[t*FGAIN_W+:FGAIN_W] <= {FGAIN_W{1'b0}};
        end else begin
          if (dd_in) begin
            agc_dd_pend_q[t] <= 1'b1;
            agc_dd_err_q[t*ERR_W+:ERR_W] <= agc_dd_arrive_err;
          end else if (here) begin
            agc_dd_pend_q[t] <= 1'b0;
          end
          if (da_in) begin
            agc_da_pend_q[t] <= 1'b1;
            agc_da_err_q[t*ERR_W+:ERR_W] <= pqual_gerr;
          end else if (here) begin
            agc_da_pend_q[t] <= 1'b0;
          end
          if (pqual_gain_load[t]) begin
            agc_load_pend_q[t] <= 1'b1;
            agc_load_q[t*FGAIN_W+:FGAIN_W] <= pqual_gain[t*FGAIN_W+:FGAIN_W];
          end else if (here) begin
            agc_load_pend_q[t] <= 1'b0;
          end
        end
      end

      assign agc_gain_state[t*REG_W+:REG_W] = {
        {(REG_W - 16 - VGA_W) {1'b0}},
        agc_v_q[t*VGA_W+:VGA_W],
        {(16 - FGAIN_W) {1'b0}},
        agc_g_q[t*G_W+GAIN_FRAC+:FGAIN_W]
      };
    end
  endgenerate

  // The VGA code of the word's track comes from the register while the loop
  // is off, so a track without the loop runs as before.
  wire [VGA_W-1:0] agc_vga_s1 = agc_loop_on_s1 ? agc_v_old_s1 : agc_cfg_vga_s1;

  // fine gain
  wire signed [PROD_W-1:0] agc_prod_s1 = $signed(fe_sample) * $signed({1'b0, agc_gain_s1});
  // The rounded product keeps its integer bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] agc_round_s1 = agc_prod_s1 + $signed(
      {{(PROD_W - GAIN_FRAC) {1'b0}}, 1'b1, {(GAIN_FRAC - 1) {1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] agc_scaled_s1 = agc_round_s1[GAIN_FRAC+:SCALED_W];
  wire agc_over_s1 = (agc_scaled_s1[SCALED_W-1:X_W-1] != {(SCALED_W - X_W + 1) {1'b0}}) &
      (agc_scaled_s1[SCALED_W-1:X_W-1] != {(SCALED_W - X_W + 1) {1'b1}});
  wire [X_W-1:0] agc_sample_s1 = !agc_over_s1 ? agc_scaled_s1[X_W-1:0] :
      agc_scaled_s1[SCALED_W-1] ? SAMPLE_MIN : SAMPLE_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_valid  <= 1'b0;
      agc_track  <= TRACK_RESET;
      agc_sample <= {X_W{1'b0}};
      agc_flags  <= {FLAG_W{1'b0}};
    end else begin
      agc_valid  <= fe_valid;
      agc_track  <= fe_track;
      agc_sample <= agc_sample_s1;
      agc_flags  <= fe_flags;
    end
  end

  // Codes last sent per track. The ring entry at position 1 belongs to the
  // track of the word at the input, and it comes back there one frame later.
  reg [SENT_W-1:0] agc_sent_s1;
  reg [SENT_W-1:0] agc_sent_s2;
  reg [SENT_W-1:0] agc_sent_s3;
  reg [SENT_W-1:0] agc_sent_s4;
  reg agc_fresh_s1;
  reg agc_fresh_s2;
  reg agc_fresh_s3;
  reg agc_fresh_s4;
  reg agc_en_seen_s1;
  reg agc_en_seen_s2;
  reg agc_en_seen_s3;
  reg agc_en_seen_s4;

  wire [SENT_W-1:0] agc_codes_s1 = {agc_vga_s1, fe_ofs_code};
  wire agc_rise_s1 = agc_en_s1 & ~agc_en_seen_s1;
  wire agc_send_s1 = agc_slot_used_s1 & (agc_fresh_s1 | agc_rise_s1 | (agc_codes_s1 != agc_sent_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_sent_s1 <= {SENT_W{1'b0}};
      agc_sent_s2 <= {SENT_W{1'b0}};
      agc_sent_s3 <= {SENT_W{1'b0}};
      agc_sent_s4 <= {SENT_W{1'b0}};
      agc_fresh_s1 <= 1'b1;
      agc_fresh_s2 <= 1'b1;
      agc_fresh_s3 <= 1'b1;
      agc_fresh_s4 <= 1'b1;
      agc_en_seen_s1 <= 1'b0;
      agc_en_seen_s2 <= 1'b0;
      agc_en_seen_s3 <= 1'b0;
      agc_en_seen_s4 <= 1'b0;
    end else begin
      agc_sent_s2 <= agc_send_s1 ? agc_codes_s1 : agc_sent_s1;
      agc_sent_s3 <= agc_sent_s2;
      agc_sent_s4 <= agc_sent_s3;
      agc_sent_s1 <= agc_sent_s4;
      agc_fresh_s2 <= agc_fresh_s1 & ~agc_slot_used_s1;
      agc_fresh_s3 <= agc_fresh_s2;
      agc_fresh_s4 <= agc_fresh_s3;
      agc_fresh_s1 <= agc_fresh_s4;
      agc_en_seen_s2 <= agc_en_s1;
      agc_en_seen_s3 <= agc_en_seen_s2;
      agc_en_seen_s4 <= agc_en_seen_s3;
      agc_en_seen_s1 <= agc_en_seen_s4;
    end
  end

  // AFE control bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afe_valid <= 1'b0;
      afe_track <= {SLOT_W{1'b0}};
      afe_vga <= {VGA_W{1'b0}};
      afe_offset <= {OFS_W{1'b0}};
    end else begin
      afe_valid <= agc_send_s1;
      afe_track <= fe_track;
      afe_vga <= agc_vga_s1;
      afe_offset <= fe_ofs_code;
    end
  end

endmodule

// Parity post-processor between framing and the segment buffer. Every
// decision of a track is held for PPP_DELAY of the track's own decisions in
// a RAM of four records a word, while the correlator finds the best odd event
// of each codeword. When parity failed and the event's metric beats the
// threshold, its bits leave flipped with the programmed reliability. With the
// unit disabled the framing word passes through one cycle later. A codeword
// with an erased or frozen decision is never corrected.
module rft_ppp #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    frm_dec_valid,
    frm_valid,
    frm_track,
    frm_bit,
    frm_y,
    frm_rel,
    frm_flags,
    frm_dec_flags,
    frm_bitpos,
    frm_row,
    frm_seg_flags,
    frm_parity,
    stat_target,
    lregs_trk_ctrl,
    ppp_cfg,
    ppp_event_list,
    ppp_valid,
    ppp_track,
    ppp_bit,
    ppp_rel,
    ppp_flags,
    ppp_bitpos,
    ppp_row,
    ppp_seg_flags,
    ppp_parity,
    ppp_active,
    ppp_event,
    ppp_event_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer NEV = NUM_PPP_EVENTS;
  localparam integer EV_W = 3;
  localparam integer SEGF_W = 3;

  // delay RAM: 32 words of four 16-bit records per slot
  localparam integer REC_W = 16;
  localparam integer RECS = 4;
  localparam integer LANE_W = 2;
  localparam integer WORD_IDX_W = 5;
  localparam integer RAM_W = RECS * REC_W;
  localparam integer RAM_DEPTH = FRAME_LEN << WORD_IDX_W;
  localparam integer RAM_ADDR_W = SLOT_W + WORD_IDX_W;
  localparam integer COUNT_W = LANE_W + WORD_IDX_W;
  localparam integer STAGE_W = (RECS - 1) * REC_W;
  localparam [COUNT_W-1:0] DELAY = PPP_DELAY[COUNT_W-1:0];
  localparam [WORD_IDX_W-1:0] DELAY_WORDS = PPP_DELAY[COUNT_W-1:LANE_W];
  localparam [LANE_W-1:0] LANE_LAST = 2'd3;
  localparam integer TAIL_W = 2;
  localparam [TAIL_W-1:0] TAIL_FRAMES = 2'd3;

  // record fields
  localparam integer R_BIT = 0;
  localparam integer R_REL = 1;
  localparam integer R_FLAGS = R_REL + REL_W;
  localparam integer R_BITPOS = R_FLAGS + FLAG_W;
  localparam integer R_CW = R_BITPOS + CW_BIT_W;

  // per-track ring at the input stage: staged records, decision count, fill,
  // decisions until the last codeword bit leaves, tail frames, flagged codeword
  localparam integer F_STAGE = 0;
  localparam integer F_COUNT = F_STAGE + STAGE_W;
  localparam integer F_FILL = F_COUNT + COUNT_W;
  localparam integer F_HELD = F_FILL + COUNT_W;
  localparam integer F_TAIL = F_HELD + COUNT_W;
  localparam integer F_TAINT = F_TAIL + TAIL_W;
  localparam integer IN_W = F_TAINT + 1;

  localparam [CW_BIT_W-1:0] BIT_LAST = 6'd63;
  localparam integer FLIP_IDX_W = 3;

  input wire clk;
  input wire rst_n;
  input wire frm_dec_valid;
  input wire frm_valid;
  input wire [SLOT_W-1:0] frm_track;
  input wire frm_bit;
  input wire [Y_W-1:0] frm_y;
  input wire [REL_W-1:0] frm_rel;
  input wire [FLAG_W-1:0] frm_flags;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FLAG_W-1:0] frm_dec_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CW_BIT_W-1:0] frm_bitpos;
  input wire [ROW_W-1:0] frm_row;
  input wire [SEGF_W-1:0] frm_seg_flags;
  input wire [PAR_W-1:0] frm_parity;
  input wire [TPL*REG_W-1:0] stat_target;
  // Only ENABLE of each track and the defined fields of the globals are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [REG_W-1:0] ppp_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NEV*REG_W-1:0] ppp_event_list;
  output reg ppp_valid;
  output reg [SLOT_W-1:0] ppp_track;
  output reg ppp_bit;
  output reg [REL_W-1:0] ppp_rel;
  output reg [FLAG_W-1:0] ppp_flags;
  output reg [CW_BIT_W-1:0] ppp_bitpos;
  output reg [ROW_W-1:0] ppp_row;
  output reg [SEGF_W-1:0] ppp_seg_flags;
  output reg [PAR_W-1:0] ppp_parity;
  output reg [TPL-1:0] ppp_active;
  output reg [EVT_W-1:0] ppp_event;
  output reg [SLOT_W-1:0] ppp_event_track;

  integer t;
  genvar slot;

  wire cfg_enable = ppp_cfg[F_PPP_ENABLE];
  wire [PPP_THRESH_W-1:0] cfg_thresh = ppp_cfg[F_PPP_THRESH_LSB+:PPP_THRESH_W];
  wire [REL_W-1:0] cfg_rel = ppp_cfg[F_PPP_REL_LSB+:REL_W];

  wire [FRAME_LEN-1:0] slot_enable;

  generate
    for (slot = 0; slot < FRAME_LEN; slot = slot + 1) begin : g_enable
      if (slot < TPL) begin : g_track
        assign slot_enable[slot] = lregs_trk_ctrl[slot*REG_W+F_CTRL_ENABLE];
      end else begin : g_empty
        assign slot_enable[slot] = 1'b0;
      end
    end
  endgenerate

  // energies and correlator
  wire energy_wr_valid;
  wire [SLOT_W-1:0] energy_wr_track;
  wire [EV_W-1:0] energy_wr_event;
  wire [PPP_EN_W-1:0] energy_wr_value;
  wire corr_close;
  wire [SLOT_W-1:0] corr_close_track;
  wire corr_keep_valid;
  wire [PPP_M_W-1:0] corr_keep_metric;
  wire [PPP_MASK_W-1:0] corr_keep_mask;
  wire [CW_BIT_W-1:0] corr_keep_end;

  rft_ppp_energy #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_energy (
      .clk(clk),
      .rst_n(rst_n),
      .stat_target(stat_target),
      .ppp_event_list(ppp_event_list),
      .energy_wr_valid(energy_wr_valid),
      .energy_wr_track(energy_wr_track),
      .energy_wr_event(energy_wr_event),
      .energy_wr_value(energy_wr_value)
  );

  rft_ppp_corr #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .in_dec_valid(frm_dec_valid && cfg_enable),
      .in_track(frm_track),
      .in_bit(frm_bit),
      .in_y(frm_y),
      .in_cw(frm_valid),
      .in_bitpos(frm_bitpos),
      .stat_target(stat_target),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .ppp_event_list(ppp_event_list),
      .energy_wr_valid(energy_wr_valid),
      .energy_wr_track(energy_wr_track),
      .energy_wr_event(energy_wr_event),
      .energy_wr_value(energy_wr_value),
      .corr_close(corr_close),
      .corr_close_track(corr_close_track),
      .corr_keep_valid(corr_keep_valid),
      .corr_keep_metric(corr_keep_metric),
      .corr_keep_mask(corr_keep_mask),
      .corr_keep_end(corr_keep_end)
  );

  // stage 0: record into the track's staging word, RAM write and read address
  reg [IN_W-1:0] in_s0;
  reg [IN_W-1:0] in_r1;
  reg [IN_W-1:0] in_r2;
  reg [IN_W-1:0] in_r3;

  wire track_on_s0 = slot_enable[frm_track];
  wire en_s0 = track_on_s0 && cfg_enable;
  wire dec_s0 = frm_dec_valid && en_s0;
  wire [REC_W-1:0] rec_s0 = {frm_valid, frm_bitpos, frm_flags, frm_rel, frm_bit};
  wire [STAGE_W-1:0] stage_s0 = in_s0[F_STAGE+:STAGE_W];
  wire [COUNT_W-1:0] count_s0 = in_s0[F_COUNT+:COUNT_W];
  wire [COUNT_W-1:0] fill_s0 = in_s0[F_FILL+:COUNT_W];
  wire [COUNT_W-1:0] held_s0 = in_s0[F_HELD+:COUNT_W];
  wire [TAIL_W-1:0] tail_s0 = in_s0[F_TAIL+:TAIL_W];
  wire taint_s0 = in_s0[F_TAINT];
  wire [LANE_W-1:0] lane_s0 = count_s0[LANE_W-1:0];
  wire [WORD_IDX_W-1:0] word_s0 = count_s0[COUNT_W-1:LANE_W];
  wire due_s0 = dec_s0 && fill_s0 == DELAY;

  wire ram_wr_en = dec_s0 && lane_s0 == LANE_LAST;
  wire [RAM_ADDR_W-1:0] ram_wr_addr = {frm_track, word_s0};
  wire [RAM_W-1:0] ram_wr_data = {rec_s0, stage_s0};

  reg [STAGE_W-1:0] stage_next_s0;
  reg [COUNT_W-1:0] held_next_s0;
  reg [TAIL_W-1:0] tail_next_s0;
  reg taint_next_s0;
  reg [IN_W-1:0] in_next_s0;

  // ERASE or FREEZE on any bit of the codeword so far. The taint takes the
  // decision's own flags, because frm_flags also holds the flags that
  // framing carries from the mark or training decisions before the word.
  wire flagged_s0 = frm_dec_flags[FLAG_ERASE] || frm_dec_flags[FLAG_FREEZE];

  always @(*) begin
    stage_next_s0 = stage_s0;
    if (dec_s0 && lane_s0 != LANE_LAST) begin
      stage_next_s0[lane_s0*REC_W+:REC_W] = rec_s0;
    end

    held_next_s0 = held_s0;
    if (dec_s0) begin
      if (frm_valid) begin
        held_next_s0 = DELAY;
      end else if (held_s0 != {COUNT_W{1'b0}}) begin
        held_next_s0 = held_s0 - 1'b1;
      end
    end

    taint_next_s0 = taint_s0;
    if (dec_s0 && frm_valid) begin
      taint_next_s0 = (frm_bitpos != {CW_BIT_W{1'b0}} && taint_s0) || flagged_s0;
    end

    // The tail counts frames, with or without a decision. It also covers the
    // pass-through latency, which framing's own tail does not.
    if (held_next_s0 != {COUNT_W{1'b0}} || (frm_dec_valid && frm_valid)) begin
      tail_next_s0 = TAIL_FRAMES;
    end else if (tail_s0 != {TAIL_W{1'b0}}) begin
      tail_next_s0 = tail_s0 - 1'b1;
    end else begin
      tail_next_s0 = {TAIL_W{1'b0}};
    end

    if (!track_on_s0) begin
      in_next_s0 = {IN_W{1'b0}};
    end else if (!cfg_enable) begin
      in_next_s0 = {IN_W{1'b0}};
      in_next_s0[F_TAIL+:TAIL_W] = tail_next_s0;
    end else begin
      in_next_s0 = in_s0;
      in_next_s0[F_STAGE+:STAGE_W] = stage_next_s0;
      in_next_s0[F_HELD+:COUNT_W] = held_next_s0;
      in_next_s0[F_TAIL+:TAIL_W] = tail_next_s0;
      in_next_s0[F_TAINT] = taint_next_s0;
      if (dec_s0) begin
        in_next_s0[F_COUNT+:COUNT_W] = count_s0 + 1'b1;
        if (fill_s0 != DELAY) begin
          in_next_s0[F_FILL+:COUNT_W] = fill_s0 + 1'b1;
        end
      end
    end
  end

  // codeword entries, two per track: input side closes, output side reads
  reg [ROW_W-1:0] ent_row[0:FRAME_LEN-1][0:1];
  reg [SEGF_W-1:0] ent_seg_flags[0:FRAME_LEN-1][0:1];
  reg [PAR_W-1:0] ent_parity[0:FRAME_LEN-1][0:1];
  reg ent_fix[0:FRAME_LEN-1][0:1];
  reg ent_taint[0:FRAME_LEN-1][0:1];
  reg [PPP_MASK_W-1:0] ent_mask[0:FRAME_LEN-1][0:1];
  reg [CW_BIT_W-1:0] ent_end[0:FRAME_LEN-1][0:1];
  reg [FRAME_LEN-1:0] ent_in_sel;
  reg [FRAME_LEN-1:0] ent_out_sel;

  wire close_s0 = dec_s0 && frm_valid && frm_bitpos == BIT_LAST;
  wire close_sel = ent_in_sel[corr_close_track];
  wire close_fail = ent_parity[corr_close_track][close_sel] == PAR_FAIL;
  // THRESH is the largest loss of likelihood that a correction may cost, so
  // the kept metric is compared with its negative. A detector that decides by
  // the same metric leaves almost no event with a gain.
  wire [PPP_M_W-1:0] close_floor = {PPP_M_W{1'b0}} -
      {{(PPP_M_W - PPP_THRESH_W) {1'b0}}, cfg_thresh};
  // The samples of an erased or frozen decision say nothing about the written
  // bits, so the event that they favour would be a guess. Such a codeword
  // keeps PAR_FAIL and is left to the host's erasure decoding.
  wire close_clean = !ent_taint[corr_close_track][close_sel];
  wire close_fix = corr_keep_valid && close_fail && close_clean && $signed(
      corr_keep_metric
  ) > $signed(
      close_floor
  );

  // stages 1 to 3: read of the held record
  reg due_s1;
  reg [RAM_ADDR_W-1:0] rd_addr_s1;
  reg [LANE_W-1:0] lane_s1;
  reg [SLOT_W-1:0] track_s1;

  reg due_s2;
  reg [RAM_ADDR_W-1:0] rd_addr_s2;
  reg [LANE_W-1:0] lane_s2;
  reg [SLOT_W-1:0] track_s2;

  reg due_s3;
  reg [LANE_W-1:0] lane_s3;
  reg [SLOT_W-1:0] track_s3;

  wire [RAM_W-1:0] ram_rd_data;

  rft_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W),
      .FORCE_MACRO(1)
  ) u_delay (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(due_s2),
      .rd_addr(rd_addr_s2),
      .rd_data(ram_rd_data)
  );

  // stage 3: held record, correction and parity from the codeword entry
  wire [REC_W-1:0] held_rec_s3 = ram_rd_data[lane_s3*REC_W+:REC_W];
  wire out_sel_s3 = ent_out_sel[track_s3];
  wire [CW_BIT_W-1:0] held_bitpos_s3 = held_rec_s3[R_BITPOS+:CW_BIT_W];
  wire [CW_BIT_W:0] flip_dist_s3 = {1'b0, ent_end[track_s3][out_sel_s3]} - {1'b0, held_bitpos_s3};
  wire flip_s3 = ent_fix[track_s3][out_sel_s3] &&
      flip_dist_s3[CW_BIT_W:FLIP_IDX_W] == {(CW_BIT_W + 1 - FLIP_IDX_W) {1'b0}} &&
      ent_mask[track_s3][out_sel_s3][flip_dist_s3[FLIP_IDX_W-1:0]];
  wire held_valid_s3 = due_s3 && held_rec_s3[R_CW];
  wire held_last_s3 = held_valid_s3 && held_bitpos_s3 == BIT_LAST;
  wire [PAR_W-1:0] held_parity_s3 = ent_fix[track_s3][out_sel_s3] ? PAR_CORRECTED :
      ent_parity[track_s3][out_sel_s3];

  reg out_valid_s3;
  reg out_bit_s3;
  reg [REL_W-1:0] out_rel_s3;
  reg [FLAG_W-1:0] out_flags_s3;
  reg [CW_BIT_W-1:0] out_bitpos_s3;
  reg [ROW_W-1:0] out_row_s3;
  reg [SEGF_W-1:0] out_seg_flags_s3;
  reg [PAR_W-1:0] out_parity_s3;
  reg [EVT_W-1:0] out_event_s3;

  always @(*) begin
    out_valid_s3 = 1'b0;
    out_bit_s3 = 1'b0;
    out_rel_s3 = {REL_W{1'b0}};
    out_flags_s3 = {FLAG_W{1'b0}};
    out_bitpos_s3 = {CW_BIT_W{1'b0}};
    out_row_s3 = {ROW_W{1'b0}};
    out_seg_flags_s3 = {SEGF_W{1'b0}};
    out_parity_s3 = {PAR_W{1'b0}};
    out_event_s3 = {EVT_W{1'b0}};
    if (!cfg_enable) begin
      // pass-through, one cycle
      if (frm_valid) begin
        out_valid_s3 = 1'b1;
        out_bit_s3 = frm_bit;
        out_rel_s3 = frm_rel;
        out_flags_s3 = frm_flags;
        out_bitpos_s3 = frm_bitpos;
        out_row_s3 = frm_row;
        out_seg_flags_s3 = frm_seg_flags;
        out_parity_s3 = frm_parity;
      end
    end else if (held_valid_s3) begin
      out_valid_s3 = 1'b1;
      out_bit_s3 = held_rec_s3[R_BIT] ^ flip_s3;
      out_rel_s3 = flip_s3 ? cfg_rel : held_rec_s3[R_REL+:REL_W];
      out_flags_s3 = held_rec_s3[R_FLAGS+:FLAG_W];
      out_bitpos_s3 = held_bitpos_s3;
      out_row_s3 = ent_row[track_s3][out_sel_s3];
      out_seg_flags_s3 = ent_seg_flags[track_s3][out_sel_s3];
      out_parity_s3 = held_last_s3 ? held_parity_s3 : PAR_NONE;
      out_event_s3[EVT_PARITY_FAIL] = held_last_s3 && ent_parity[track_s3][out_sel_s3] == PAR_FAIL;
      out_event_s3[EVT_CORRECTED] = held_last_s3 && ent_fix[track_s3][out_sel_s3];
    end
  end

  // input ring and word pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_s0 <= {IN_W{1'b0}};
      in_r1 <= {IN_W{1'b0}};
      in_r2 <= {IN_W{1'b0}};
      in_r3 <= {IN_W{1'b0}};
      due_s1 <= 1'b0;
      rd_addr_s1 <= {RAM_ADDR_W{1'b0}};
      lane_s1 <= {LANE_W{1'b0}};
      track_s1 <= {SLOT_W{1'b0}};
      due_s2 <= 1'b0;
      rd_addr_s2 <= {RAM_ADDR_W{1'b0}};
      lane_s2 <= {LANE_W{1'b0}};
      track_s2 <= {SLOT_W{1'b0}};
      due_s3 <= 1'b0;
      lane_s3 <= {LANE_W{1'b0}};
      track_s3 <= {SLOT_W{1'b0}};
    end else begin
      in_s0 <= in_r3;
      in_r3 <= in_r2;
      in_r2 <= in_r1;
      in_r1 <= in_next_s0;

      due_s1 <= due_s0;
      rd_addr_s1 <= {frm_track, word_s0 - DELAY_WORDS};
      lane_s1 <= lane_s0;
      track_s1 <= frm_track;

      due_s2 <= due_s1;
      rd_addr_s2 <= rd_addr_s1;
      lane_s2 <= lane_s1;
      track_s2 <= track_s1;

      due_s3 <= due_s2;
      lane_s3 <= lane_s2;
      track_s3 <= track_s2;
    end
  end

  // codeword entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_in_sel  <= {FRAME_LEN{1'b0}};
      ent_out_sel <= {FRAME_LEN{1'b0}};
      for (t = 0; t < FRAME_LEN; t = t + 1) begin
        ent_row[t][0] <= {ROW_W{1'b0}};
        ent_row[t][1] <= {ROW_W{1'b0}};
        ent_seg_flags[t][0] <= {SEGF_W{1'b0}};
        ent_seg_flags[t][1] <= {SEGF_W{1'b0}};
        ent_parity[t][0] <= {PAR_W{1'b0}};
        ent_parity[t][1] <= {PAR_W{1'b0}};
        ent_fix[t][0] <= 1'b0;
        ent_fix[t][1] <= 1'b0;
        ent_taint[t][0] <= 1'b0;
        ent_taint[t][1] <= 1'b0;
        ent_mask[t][0] <= {PPP_MASK_W{1'b0}};
        ent_mask[t][1] <= {PPP_MASK_W{1'b0}};
        ent_end[t][0] <= {CW_BIT_W{1'b0}};
        ent_end[t][1] <= {CW_BIT_W{1'b0}};
      end
    end else begin
      for (t = 0; t < FRAME_LEN; t = t + 1) begin
        if (!slot_enable[t] || !cfg_enable) begin
          ent_in_sel[t]  <= 1'b0;
          ent_out_sel[t] <= 1'b0;
        end else begin
          if (corr_close && corr_close_track == t[SLOT_W-1:0]) begin
            ent_in_sel[t] <= !ent_in_sel[t];
          end
          if (held_last_s3 && track_s3 == t[SLOT_W-1:0]) begin
            ent_out_sel[t] <= !ent_out_sel[t];
          end
        end
      end

      if (close_s0) begin
        ent_row[frm_track][ent_in_sel[frm_track]] <= frm_row;
        ent_seg_flags[frm_track][ent_in_sel[frm_track]] <= frm_seg_flags;
        ent_parity[frm_track][ent_in_sel[frm_track]] <= frm_parity;
        ent_taint[frm_track][ent_in_sel[frm_track]] <= taint_next_s0;
      end
      if (corr_close) begin
        ent_fix[corr_close_track][close_sel]  <= close_fix;
        ent_mask[corr_close_track][close_sel] <= corr_keep_mask;
        ent_end[corr_close_track][close_sel]  <= corr_keep_end;
      end
    end
  end

  // output word, events and held tracks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppp_valid <= 1'b0;
      ppp_track <= {SLOT_W{1'b0}};
      ppp_bit <= 1'b0;
      ppp_rel <= {REL_W{1'b0}};
      ppp_flags <= {FLAG_W{1'b0}};
      ppp_bitpos <= {CW_BIT_W{1'b0}};
      ppp_row <= {ROW_W{1'b0}};
      ppp_seg_flags <= {SEGF_W{1'b0}};
      ppp_parity <= {PAR_W{1'b0}};
      ppp_event <= {EVT_W{1'b0}};
      ppp_event_track <= {SLOT_W{1'b0}};
      ppp_active <= {TPL{1'b0}};
    end else begin
      ppp_valid <= out_valid_s3;
      ppp_track <= cfg_enable ? track_s3 : frm_track;
      ppp_bit <= out_bit_s3;
      ppp_rel <= out_rel_s3;
      ppp_flags <= out_flags_s3;
      ppp_bitpos <= out_bitpos_s3;
      ppp_row <= out_row_s3;
      ppp_seg_flags <= out_seg_flags_s3;
      ppp_parity <= out_parity_s3;
      ppp_event <= out_event_s3;
      ppp_event_track <= track_s3;
      for (t = 0; t < TPL; t = t + 1) begin
        if (frm_track == t[SLOT_W-1:0]) begin
          ppp_active[t] <= track_on_s0 && (held_next_s0 != {COUNT_W{1'b0}} ||
              tail_next_s0 != {TAIL_W{1'b0}});
        end
      end
    end
  end

endmodule

// Write formatter of a lane. Each track's sector state rides in a ring of four
// registers, and in the track's slot the head stage runs the track's bit-rate
// oscillator, picks the next channel bit of the sector (preamble, marks,
// training burst, codeword payload and parity, postamble) and sends the bit
// chosen one tick earlier on the writer bus, so that its precompensation code
// can look one cell ahead. The write stream fills a two-byte buffer in the
// same ring, one byte per frame at most. A sector's last payload bit must come
// from the byte with TLAST, or the track raises UNDERRUN, unless the sector
// has already underrun.
module rft_wfmt #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    wr_tdata,
    wr_tvalid,
    wr_tready,
    wr_tlast,
    lregs_trk_ctrl,
    lregs_sector_arm,
    lregs_sync_pattern,
    lregs_sync_cfg,
    lregs_resync_pattern,
    lregs_resync_cfg,
    lregs_sector_cfg,
    lregs_wr_cfg,
    lregs_wr_period,
    wb_strobe,
    wb_track,
    wb_nrz,
    wb_precomp,
    wb_gate,
    wfmt_event,
    wfmt_event_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = APB_DATA_W;
  localparam integer BYTE_W = 8;
  localparam integer BIT_IDX_W = 3;
  localparam integer FILL_W = 2;
  localparam integer COUNT_W = 12;
  localparam integer MARK_LEN_W = 6;
  localparam integer MARK_IDX_W = 5;
  localparam integer M_W = 4;
  localparam integer M_LSB = 16;
  localparam integer TRAIN_LSB = 16;
  localparam integer HIST_W = 3;
  localparam integer WFMT_STEP_W = PERIOD_W - WR_PERIOD_LSB;
  localparam integer ACC_W = WFMT_STEP_W + 1;
  localparam integer ONE_LSB = PERIOD_FRAC - WR_PERIOD_LSB;
  localparam integer TABLE_W = 4 * PRECOMP_W;

  // modes, in the order of the sector
  localparam integer MODE_W = 4;
  localparam [MODE_W-1:0] MODE_IDLE = 4'd0;
  localparam [MODE_W-1:0] MODE_PRE = 4'd1;
  localparam [MODE_W-1:0] MODE_SYNC = 4'd2;
  localparam [MODE_W-1:0] MODE_TRAIN = 4'd3;
  localparam [MODE_W-1:0] MODE_DATA = 4'd4;
  localparam [MODE_W-1:0] MODE_MARK = 4'd5;
  localparam [MODE_W-1:0] MODE_POST = 4'd6;
  localparam [MODE_W-1:0] MODE_LAST = 4'd7;
  localparam [MODE_W-1:0] MODE_END = 4'd8;

  localparam [COUNT_W-1:0] CW_LAST_BIT = 12'd63;
  localparam [COUNT_W-1:0] CW_LAST_PAYLOAD = 12'd1;
  localparam [FILL_W-1:0] FILL_ONE = 2'd1;
  localparam [FILL_W-1:0] FILL_FULL = 2'd2;
  localparam [WFMT_STEP_W-1:0] PERIOD_ONE = 16'h2000;
  localparam [MARK_LEN_W-1:0] MARK_MAX = 6'd32;
  localparam [COUNT_W-1:0] MARK_MAX_LOAD = 12'd31;
  localparam [ACC_W-1:0] ACC_ONE = 17'h02000;

  input wire clk;
  input wire rst_n;
  input wire [TPL*BYTE_W-1:0] wr_tdata;
  input wire [TPL-1:0] wr_tvalid;
  output wire [TPL-1:0] wr_tready;
  input wire [TPL-1:0] wr_tlast;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL-1:0] lregs_sector_arm;
  input wire [TPL*REG_W-1:0] lregs_sync_pattern;
  input wire [TPL*REG_W-1:0] lregs_sync_cfg;
  input wire [TPL*REG_W-1:0] lregs_resync_pattern;
  input wire [TPL*REG_W-1:0] lregs_resync_cfg;
  input wire [TPL*REG_W-1:0] lregs_sector_cfg;
  input wire [TPL*REG_W-1:0] lregs_wr_cfg;
  input wire [TPL*REG_W-1:0] lregs_wr_period;
  output reg wb_strobe;
  output reg [SLOT_W-1:0] wb_track;
  output reg wb_nrz;
  output reg [PRECOMP_W-1:0] wb_precomp;
  output reg [TPL-1:0] wb_gate;
  output reg [EVT_W-1:0] wfmt_event;
  output reg [SLOT_W-1:0] wfmt_event_track;

  // per-track state rings, index FRAME_LEN - 1 is the head
  reg     [          MODE_W-1:0] wfmt_mode_q                                  [0:FRAME_LEN-1];
  reg     [         COUNT_W-1:0] wfmt_count_q                                 [0:FRAME_LEN-1];
  reg     [           ROW_W-1:0] wfmt_row_q                                   [0:FRAME_LEN-1];
  reg     [             M_W-1:0] wfmt_since_q                                 [0:FRAME_LEN-1];
  reg     [    TRAIN_LFSR_W-1:0] wfmt_lfsr_q                                  [0:FRAME_LEN-1];
  reg                            wfmt_parity_q                                [0:FRAME_LEN-1];
  reg     [     WFMT_STEP_W-1:0] wfmt_acc_q                                   [0:FRAME_LEN-1];
  reg     [          BYTE_W-1:0] wfmt_byte_a_q                                [0:FRAME_LEN-1];
  reg     [          BYTE_W-1:0] wfmt_byte_b_q                                [0:FRAME_LEN-1];
  reg     [          FILL_W-1:0] wfmt_fill_q                                  [0:FRAME_LEN-1];
  reg     [       BIT_IDX_W-1:0] wfmt_bit_idx_q                               [0:FRAME_LEN-1];
  reg                            wfmt_pad_q                                   [0:FRAME_LEN-1];
  reg                            wfmt_ended_q                                 [0:FRAME_LEN-1];
  reg                            wfmt_dry_q                                   [0:FRAME_LEN-1];
  reg     [          HIST_W-1:0] wfmt_hist_q                                  [0:FRAME_LEN-1];
  reg                            wfmt_primed_q                                [0:FRAME_LEN-1];
  reg                            wfmt_we_q                                    [0:FRAME_LEN-1];

  reg     [          SLOT_W-1:0] wfmt_slot_q;
  reg     [       FRAME_LEN-1:0] wfmt_ready_q;
  reg     [       FRAME_LEN-1:0] wfmt_pend_q;

  // registers of all four slots, zero above TRACKS_PER_LANE
  reg     [       FRAME_LEN-1:0] wfmt_we_all;
  reg     [       FRAME_LEN-1:0] wfmt_arm_all;
  reg     [       FRAME_LEN-1:0] wfmt_valid_all;
  reg     [       FRAME_LEN-1:0] wfmt_last_all;
  reg     [       FRAME_LEN-1:0] wfmt_gate_all;
  reg     [FRAME_LEN*BYTE_W-1:0] wfmt_data_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_sync_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_sync_cfg_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_resync_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_resync_cfg_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_sector_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_cfg_all;
  reg     [ FRAME_LEN*REG_W-1:0] wfmt_period_all;

  // head stage, slot wfmt_slot_q
  wire    [          MODE_W-1:0] wfmt_mode_h = wfmt_mode_q[FRAME_LEN-1];
  wire    [         COUNT_W-1:0] wfmt_count_h = wfmt_count_q[FRAME_LEN-1];
  wire    [           ROW_W-1:0] wfmt_row_h = wfmt_row_q[FRAME_LEN-1];
  wire    [             M_W-1:0] wfmt_since_h = wfmt_since_q[FRAME_LEN-1];
  wire    [    TRAIN_LFSR_W-1:0] wfmt_lfsr_h = wfmt_lfsr_q[FRAME_LEN-1];
  wire    [     WFMT_STEP_W-1:0] wfmt_acc_h = wfmt_acc_q[FRAME_LEN-1];
  wire    [          BYTE_W-1:0] wfmt_byte_a_h = wfmt_byte_a_q[FRAME_LEN-1];
  wire    [          BYTE_W-1:0] wfmt_byte_b_h = wfmt_byte_b_q[FRAME_LEN-1];
  wire    [          FILL_W-1:0] wfmt_fill_h = wfmt_fill_q[FRAME_LEN-1];
  wire    [       BIT_IDX_W-1:0] wfmt_bit_idx_h = wfmt_bit_idx_q[FRAME_LEN-1];
  wire    [          HIST_W-1:0] wfmt_hist_h = wfmt_hist_q[FRAME_LEN-1];

  wire                           wfmt_we_now;
  wire                           wfmt_start;
  wire                           wfmt_active;
  wire    [           ACC_W-1:0] wfmt_sum;
  wire    [           ACC_W-1:0] wfmt_rest;
  wire                           wfmt_tick;
  wire                           wfmt_take;
  wire    [          BYTE_W-1:0] wfmt_take_data;
  wire                           wfmt_take_last;

  // decoded registers of the head slot
  wire    [           REG_W-1:0] wfmt_sync_pattern;
  wire    [           REG_W-1:0] wfmt_resync_pattern;
  wire    [      MARK_LEN_W-1:0] wfmt_sync_len;
  wire    [      MARK_LEN_W-1:0] wfmt_resync_len;
  wire    [             M_W-1:0] wfmt_m;
  wire    [           ROW_W-1:0] wfmt_codewords;
  wire    [         COUNT_W-1:0] wfmt_train_len;
  wire    [    WR_PRE_LEN_W-1:0] wfmt_pre_len;
  wire    [   WR_POST_LEN_W-1:0] wfmt_post_len;
  wire    [         TABLE_W-1:0] wfmt_table;
  wire    [         COUNT_W-1:0] wfmt_sync_load;
  wire    [         COUNT_W-1:0] wfmt_resync_load;
  wire    [         COUNT_W-1:0] wfmt_pre_load;
  wire    [         COUNT_W-1:0] wfmt_post_load;

  // next state of the head slot
  reg     [          MODE_W-1:0] wfmt_mode_n;
  reg     [         COUNT_W-1:0] wfmt_count_n;
  reg     [           ROW_W-1:0] wfmt_row_n;
  reg     [             M_W-1:0] wfmt_since_n;
  reg     [    TRAIN_LFSR_W-1:0] wfmt_lfsr_n;
  reg                            wfmt_parity_n;
  reg     [     WFMT_STEP_W-1:0] wfmt_acc_n;
  reg     [          BYTE_W-1:0] wfmt_byte_a_n;
  reg     [          BYTE_W-1:0] wfmt_byte_b_n;
  reg     [          FILL_W-1:0] wfmt_fill_n;
  reg     [       BIT_IDX_W-1:0] wfmt_bit_idx_n;
  reg                            wfmt_pad_n;
  reg                            wfmt_ended_n;
  reg                            wfmt_dry_n;
  reg     [          HIST_W-1:0] wfmt_hist_n;
  reg                            wfmt_primed_n;
  reg                            wfmt_bit;
  reg                            wfmt_emit;
  reg                            wfmt_next_flip;
  reg                            wfmt_underrun;
  reg                            wfmt_tlast_miss;
  reg                            wfmt_gate_n;
  reg                            wfmt_gate_set;
  reg     [       PRECOMP_W-1:0] wfmt_code;
  reg     [          SLOT_W-1:0] wfmt_slot_next;
  integer                        idx;

  // widen the per-track inputs to four slots
  always @(*) begin
    wfmt_we_all = {FRAME_LEN{1'b0}};
    wfmt_arm_all = {FRAME_LEN{1'b0}};
    wfmt_valid_all = {FRAME_LEN{1'b0}};
    wfmt_last_all = {FRAME_LEN{1'b0}};
    wfmt_data_all = {(FRAME_LEN * BYTE_W) {1'b0}};
    wfmt_sync_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_sync_cfg_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_resync_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_resync_cfg_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_sector_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_cfg_all = {(FRAME_LEN * REG_W) {1'b0}};
    wfmt_period_all = {(FRAME_LEN * REG_W) {1'b0}};
    for (idx = 0; idx < TPL; idx = idx + 1) begin
      wfmt_we_all[idx] = lregs_trk_ctrl[idx*REG_W+F_CTRL_WRITE_EN];
    end
    wfmt_arm_all[TPL-1:0] = lregs_sector_arm;
    wfmt_valid_all[TPL-1:0] = wr_tvalid;
    wfmt_last_all[TPL-1:0] = wr_tlast;
    wfmt_data_all[TPL*BYTE_W-1:0] = wr_tdata;
    wfmt_gate_all = {FRAME_LEN{1'b0}};
    wfmt_gate_all[TPL-1:0] = wb_gate;
    wfmt_sync_all[TPL*REG_W-1:0] = lregs_sync_pattern;
    wfmt_sync_cfg_all[TPL*REG_W-1:0] = lregs_sync_cfg;
    wfmt_resync_all[TPL*REG_W-1:0] = lregs_resync_pattern;
    wfmt_resync_cfg_all[TPL*REG_W-1:0] = lregs_resync_cfg;
    wfmt_sector_all[TPL*REG_W-1:0] = lregs_sector_cfg;
    wfmt_cfg_all[TPL*REG_W-1:0] = lregs_wr_cfg;
    wfmt_period_all[TPL*REG_W-1:0] = lregs_wr_period;
  end

  // Every slot's oscillator remainder is formed before the head slot is
  // selected, so that the slot decode does not sit in front of the subtract.
  wire [FRAME_LEN*ACC_W-1:0] wfmt_rest_all;

  genvar slot;
  generate
    for (slot = 0; slot < FRAME_LEN; slot = slot + 1) begin : g_rest
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REG_W-1:0] period_reg = wfmt_period_all[slot*REG_W+:REG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WFMT_STEP_W-1:0] period = period_reg[WR_PERIOD_LSB+:WFMT_STEP_W];
      wire [WFMT_STEP_W-1:0] step = (period[WFMT_STEP_W-1:ONE_LSB] == 0) ? PERIOD_ONE : period;
      assign wfmt_rest_all[slot*ACC_W+:ACC_W] = wfmt_sum - {1'b0, step};
    end
  endgenerate

  // registers of the head slot
  assign wfmt_sync_pattern = wfmt_sync_all[wfmt_slot_q*REG_W+:REG_W];
  assign wfmt_resync_pattern = wfmt_resync_all[wfmt_slot_q*REG_W+:REG_W];
  assign wfmt_sync_len = wfmt_sync_cfg_all[wfmt_slot_q*REG_W+:MARK_LEN_W];
  assign wfmt_resync_len = wfmt_resync_cfg_all[wfmt_slot_q*REG_W+:MARK_LEN_W];
  assign wfmt_m = wfmt_resync_cfg_all[wfmt_slot_q*REG_W+M_LSB+:M_W];
  assign wfmt_codewords = wfmt_sector_all[wfmt_slot_q*REG_W+:ROW_W];
  assign wfmt_train_len = wfmt_sector_all[wfmt_slot_q*REG_W+TRAIN_LSB+:COUNT_W];
  assign wfmt_pre_len = wfmt_cfg_all[wfmt_slot_q*REG_W+F_WR_PRE_LEN_LSB+:WR_PRE_LEN_W];
  assign wfmt_post_len = wfmt_cfg_all[wfmt_slot_q*REG_W+F_WR_POST_LEN_LSB+:WR_POST_LEN_W];
  assign wfmt_table = wfmt_cfg_all[wfmt_slot_q*REG_W+F_WR_PRECOMP_LSB+:TABLE_W];

  // A mark length of 0 or above 32 is a 32-bit mark, as in the framing unit.
  assign wfmt_sync_load = ((wfmt_sync_len == 0) || (wfmt_sync_len > MARK_MAX)) ? MARK_MAX_LOAD :
      {{(COUNT_W - MARK_LEN_W) {1'b0}}, wfmt_sync_len - 1'b1};
  assign wfmt_resync_load = ((wfmt_resync_len == 0) || (wfmt_resync_len > MARK_MAX)) ?
      MARK_MAX_LOAD : {{(COUNT_W - MARK_LEN_W) {1'b0}}, wfmt_resync_len - 1'b1};
  assign wfmt_pre_load = {{(COUNT_W - WR_PRE_LEN_W - 2) {1'b0}}, wfmt_pre_len - 1'b1, 2'b11};
  assign wfmt_post_load = {{(COUNT_W - WR_POST_LEN_W - 2) {1'b0}}, wfmt_post_len - 1'b1, 2'b11};

  // start, stop and the bit-cell oscillator
  assign wfmt_we_now = wfmt_we_all[wfmt_slot_q];
  assign wfmt_start = wfmt_we_now && (!wfmt_we_q[FRAME_LEN-1] || wfmt_arm_all[wfmt_slot_q] ||
                                      wfmt_pend_q[wfmt_slot_q]);
  assign wfmt_active = wfmt_we_now && (wfmt_mode_h != MODE_IDLE);
  assign wfmt_sum = {1'b0, wfmt_acc_h} + ACC_ONE;
  assign wfmt_rest = wfmt_rest_all[wfmt_slot_q*ACC_W+:ACC_W];
  assign wfmt_tick = wfmt_active && !wfmt_start && !wfmt_rest[ACC_W-1];

  // write stream, taken in the head cycle after the tick's use of the buffer
  assign wfmt_take = wfmt_valid_all[wfmt_slot_q] && wfmt_ready_q[wfmt_slot_q] && wfmt_we_now;
  assign wfmt_take_data = wfmt_data_all[wfmt_slot_q*BYTE_W+:BYTE_W];
  assign wfmt_take_last = wfmt_last_all[wfmt_slot_q];

  always @(*) begin
    wfmt_mode_n = wfmt_mode_h;
    wfmt_count_n = wfmt_count_h;
    wfmt_row_n = wfmt_row_h;
    wfmt_since_n = wfmt_since_h;
    wfmt_lfsr_n = wfmt_lfsr_h;
    wfmt_parity_n = wfmt_parity_q[FRAME_LEN-1];
    wfmt_acc_n = wfmt_acc_h;
    wfmt_byte_a_n = wfmt_byte_a_h;
    wfmt_byte_b_n = wfmt_byte_b_h;
    wfmt_fill_n = wfmt_fill_h;
    wfmt_bit_idx_n = wfmt_bit_idx_h;
    wfmt_pad_n = wfmt_pad_q[FRAME_LEN-1];
    wfmt_ended_n = wfmt_ended_q[FRAME_LEN-1];
    wfmt_dry_n = wfmt_dry_q[FRAME_LEN-1];
    wfmt_hist_n = wfmt_hist_h;
    wfmt_primed_n = wfmt_primed_q[FRAME_LEN-1];
    wfmt_bit = 1'b0;
    wfmt_emit = 1'b0;
    wfmt_next_flip = 1'b0;
    wfmt_underrun = 1'b0;
    wfmt_tlast_miss = 1'b0;
    wfmt_gate_n = wfmt_gate_all[wfmt_slot_q];
    wfmt_gate_set = 1'b0;

    if (!wfmt_we_now) begin
      // writer disabled: idle and empty
      wfmt_mode_n = MODE_IDLE;
      wfmt_acc_n = {WFMT_STEP_W{1'b0}};
      wfmt_fill_n = {FILL_W{1'b0}};
      wfmt_bit_idx_n = {BIT_IDX_W{1'b0}};
      wfmt_ended_n = 1'b0;
      wfmt_pad_n = 1'b0;
      wfmt_gate_n = 1'b0;
    end else if (wfmt_start) begin
      // new sector; a partly used byte is dropped, whole bytes stay
      wfmt_mode_n = (wfmt_pre_len != 0) ? MODE_PRE : MODE_SYNC;
      wfmt_count_n = (wfmt_pre_len != 0) ? wfmt_pre_load : wfmt_sync_load;
      wfmt_row_n = {ROW_W{1'b0}};
      wfmt_since_n = {M_W{1'b0}};
      wfmt_lfsr_n = TRAIN_LFSR_SEED;
      wfmt_parity_n = 1'b0;
      wfmt_acc_n = {WFMT_STEP_W{1'b0}};
      wfmt_pad_n = 1'b0;
      wfmt_ended_n = 1'b0;
      wfmt_dry_n = 1'b0;
      wfmt_hist_n = {HIST_W{1'b0}};
      wfmt_primed_n = 1'b0;
      wfmt_gate_n = 1'b0;
      if (wfmt_bit_idx_h != 0) begin
        wfmt_byte_a_n = wfmt_byte_b_h;
        wfmt_fill_n = wfmt_fill_h - 1'b1;
        wfmt_bit_idx_n = {BIT_IDX_W{1'b0}};
      end
    end else if (wfmt_active) begin
      wfmt_acc_n = wfmt_tick ? wfmt_rest[WFMT_STEP_W-1:0] : wfmt_sum[WFMT_STEP_W-1:0];
    end

    if (wfmt_tick) begin
      // the bit of this tick
      case (wfmt_mode_h)
        MODE_PRE, MODE_POST: wfmt_bit = PRE_WORD[wfmt_count_h[1:0]];
        MODE_SYNC: wfmt_bit = wfmt_sync_pattern[wfmt_count_h[MARK_IDX_W-1:0]];
        MODE_MARK: wfmt_bit = wfmt_resync_pattern[wfmt_count_h[MARK_IDX_W-1:0]];
        MODE_TRAIN: wfmt_bit = wfmt_lfsr_h[TRAIN_LFSR_W-1];
        MODE_DATA: begin
          if (wfmt_count_h == 0) begin
            wfmt_bit = wfmt_parity_q[FRAME_LEN-1];
          end else if (wfmt_pad_q[FRAME_LEN-1] || (wfmt_fill_h == 0)) begin
            wfmt_underrun = !wfmt_pad_q[FRAME_LEN-1];
            wfmt_pad_n = 1'b1;
            wfmt_dry_n = 1'b1;
          end else begin
            wfmt_bit = wfmt_byte_a_h[wfmt_bit_idx_h];
            wfmt_bit_idx_n = wfmt_bit_idx_h + 1'b1;

            // TLAST check on the sector's last payload bit: the byte in use
            // must be the TLAST byte, which is then the only one buffered.
            // After an underrun the stream lags the sector, and that is
            // counted already.
            wfmt_tlast_miss = !wfmt_dry_q[FRAME_LEN-1] && (wfmt_row_h + 1'b1 == wfmt_codewords) &&
                (wfmt_count_h == CW_LAST_PAYLOAD) &&
                !(wfmt_ended_q[FRAME_LEN-1] && (wfmt_fill_h == FILL_ONE));
            if (wfmt_bit_idx_h == {BIT_IDX_W{1'b1}}) begin
              wfmt_byte_a_n = wfmt_byte_b_h;
              wfmt_fill_n   = wfmt_fill_h - 1'b1;
            end
          end
        end
        default: wfmt_bit = 1'b0;
      endcase

      // the cell chosen one tick earlier goes out now
      wfmt_emit = wfmt_primed_q[FRAME_LEN-1] && (wfmt_mode_h != MODE_END);
      wfmt_next_flip = (wfmt_mode_h == MODE_LAST) ? 1'b0 : (wfmt_bit ^ wfmt_hist_h[0]);
      if (wfmt_mode_h != MODE_LAST && wfmt_mode_h != MODE_END) begin
        wfmt_hist_n   = {wfmt_hist_h[HIST_W-2:0], wfmt_bit};
        wfmt_primed_n = 1'b1;
      end
      if (wfmt_emit) wfmt_gate_set = 1'b1;

      // field sequence
      if (wfmt_mode_h == MODE_TRAIN) begin
        wfmt_lfsr_n = {
          wfmt_lfsr_h[TRAIN_LFSR_W-2:0], wfmt_lfsr_h[TRAIN_LFSR_W-1] ^ wfmt_lfsr_h[TRAIN_LFSR_W-2]
        };
      end
      if (wfmt_mode_h == MODE_DATA) begin
        wfmt_parity_n = (wfmt_count_h == 0) ? 1'b0 : (wfmt_parity_q[FRAME_LEN-1] ^ wfmt_bit);
      end
      wfmt_count_n = wfmt_count_h - 1'b1;
      case (wfmt_mode_h)
        MODE_LAST: wfmt_mode_n = MODE_END;
        MODE_END: begin
          wfmt_mode_n = MODE_IDLE;
          wfmt_gate_n = 1'b0;
        end
        default: begin
          if (wfmt_count_h == 0) begin
            wfmt_mode_n = next_mode(
              wfmt_mode_h,
              wfmt_row_h + 1'b1,
              wfmt_since_h + 1'b1,
              wfmt_codewords,
              wfmt_m,
              wfmt_train_len,
              wfmt_post_len
            );
            if (wfmt_mode_h == MODE_DATA) begin
              wfmt_row_n   = wfmt_row_h + 1'b1;
              wfmt_pad_n   = 1'b0;
              wfmt_since_n = (wfmt_mode_n == MODE_MARK) ? {M_W{1'b0}} : wfmt_since_h + 1'b1;
            end
            case (wfmt_mode_n)
              MODE_SYNC: wfmt_count_n = wfmt_sync_load;
              MODE_TRAIN: wfmt_count_n = wfmt_train_len - 1'b1;
              MODE_DATA: wfmt_count_n = CW_LAST_BIT;
              MODE_MARK: wfmt_count_n = wfmt_resync_load;
              MODE_POST: wfmt_count_n = wfmt_post_load;
              default: wfmt_count_n = {COUNT_W{1'b0}};
            endcase
          end
        end
      endcase
    end

    // a byte taken now is first used in the next frame
    if (wfmt_take) begin
      if (wfmt_fill_n == 0) wfmt_byte_a_n = wfmt_take_data;
      else wfmt_byte_b_n = wfmt_take_data;
      wfmt_fill_n  = wfmt_fill_n + 1'b1;
      wfmt_ended_n = wfmt_take_last;
    end
    if (wfmt_gate_set) wfmt_gate_n = 1'b1;
  end

  // field that follows the last bit of the head slot's field
  function [MODE_W-1:0] next_mode;
    input [MODE_W-1:0] mode;
    input [ROW_W-1:0] next_row;
    input [M_W-1:0] next_since;
    input [ROW_W-1:0] codewords;
    input [M_W-1:0] m;
    input [COUNT_W-1:0] train_len;
    input [WR_POST_LEN_W-1:0] post_len;
    reg [MODE_W-1:0] tail;
    reg [MODE_W-1:0] data;
    begin
      tail = (post_len != 0) ? MODE_POST : MODE_LAST;
      data = (codewords != 0) ? MODE_DATA : tail;
      case (mode)
        MODE_PRE: next_mode = MODE_SYNC;
        MODE_SYNC: next_mode = (train_len != 0) ? MODE_TRAIN : data;
        MODE_TRAIN: next_mode = data;
        MODE_DATA:
        next_mode = (next_row == codewords) ? tail :
            ((m != 0) && (next_since == m)) ? MODE_MARK : MODE_DATA;
        MODE_MARK: next_mode = MODE_DATA;
        default: next_mode = MODE_LAST;
      endcase
    end
  endfunction


  // precompensation code of the cell that goes out
  always @(*) begin
    wfmt_code = {PRECOMP_W{1'b0}};
    if (wfmt_hist_h[0] ^ wfmt_hist_h[1]) begin
      case ({
        wfmt_hist_h[1] ^ wfmt_hist_h[2], wfmt_next_flip
      })
        2'b00:   wfmt_code = wfmt_table[0*PRECOMP_W+:PRECOMP_W];
        2'b01:   wfmt_code = wfmt_table[1*PRECOMP_W+:PRECOMP_W];
        2'b10:   wfmt_code = wfmt_table[2*PRECOMP_W+:PRECOMP_W];
        default: wfmt_code = wfmt_table[3*PRECOMP_W+:PRECOMP_W];
      endcase
    end
  end

  // ring and head slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfmt_slot_q <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      for (idx = 0; idx < FRAME_LEN; idx = idx + 1) begin
        wfmt_mode_q[idx] <= MODE_IDLE;
        wfmt_count_q[idx] <= {COUNT_W{1'b0}};
        wfmt_row_q[idx] <= {ROW_W{1'b0}};
        wfmt_since_q[idx] <= {M_W{1'b0}};
        wfmt_lfsr_q[idx] <= TRAIN_LFSR_SEED;
        wfmt_parity_q[idx] <= 1'b0;
        wfmt_acc_q[idx] <= {WFMT_STEP_W{1'b0}};
        wfmt_byte_a_q[idx] <= {BYTE_W{1'b0}};
        wfmt_byte_b_q[idx] <= {BYTE_W{1'b0}};
        wfmt_fill_q[idx] <= {FILL_W{1'b0}};
        wfmt_bit_idx_q[idx] <= {BIT_IDX_W{1'b0}};
        wfmt_pad_q[idx] <= 1'b0;
        wfmt_ended_q[idx] <= 1'b0;
        wfmt_dry_q[idx] <= 1'b0;
        wfmt_hist_q[idx] <= {HIST_W{1'b0}};
        wfmt_primed_q[idx] <= 1'b0;
        wfmt_we_q[idx] <= 1'b0;
      end
    end else begin
      wfmt_slot_q <= wfmt_slot_q + 1'b1;
      for (idx = 1; idx < FRAME_LEN; idx = idx + 1) begin
        wfmt_mode_q[idx] <= wfmt_mode_q[idx-1];
        wfmt_count_q[idx] <= wfmt_count_q[idx-1];
        wfmt_row_q[idx] <= wfmt_row_q[idx-1];
        wfmt_since_q[idx] <= wfmt_since_q[idx-1];
        wfmt_lfsr_q[idx] <= wfmt_lfsr_q[idx-1];
        wfmt_parity_q[idx] <= wfmt_parity_q[idx-1];
        wfmt_acc_q[idx] <= wfmt_acc_q[idx-1];
        wfmt_byte_a_q[idx] <= wfmt_byte_a_q[idx-1];
        wfmt_byte_b_q[idx] <= wfmt_byte_b_q[idx-1];
        wfmt_fill_q[idx] <= wfmt_fill_q[idx-1];
        wfmt_bit_idx_q[idx] <= wfmt_bit_idx_q[idx-1];
        wfmt_pad_q[idx] <= wfmt_pad_q[idx-1];
        wfmt_ended_q[idx] <= wfmt_ended_q[idx-1];
        wfmt_dry_q[idx] <= wfmt_dry_q[idx-1];
        wfmt_hist_q[idx] <= wfmt_hist_q[idx-1];
        wfmt_primed_q[idx] <= wfmt_primed_q[idx-1];
        wfmt_we_q[idx] <= wfmt_we_q[idx-1];
      end
      wfmt_mode_q[0] <= wfmt_mode_n;
      wfmt_count_q[0] <= wfmt_count_n;
      wfmt_row_q[0] <= wfmt_row_n;
      wfmt_since_q[0] <= wfmt_since_n;
      wfmt_lfsr_q[0] <= wfmt_lfsr_n;
      wfmt_parity_q[0] <= wfmt_parity_n;
      wfmt_acc_q[0] <= wfmt_acc_n;
      wfmt_byte_a_q[0] <= wfmt_byte_a_n;
      wfmt_byte_b_q[0] <= wfmt_byte_b_n;
      wfmt_fill_q[0] <= wfmt_fill_n;
      wfmt_bit_idx_q[0] <= wfmt_bit_idx_n;
      wfmt_pad_q[0] <= wfmt_pad_n;
      wfmt_ended_q[0] <= wfmt_ended_n;
      wfmt_dry_q[0] <= wfmt_dry_n;
      wfmt_hist_q[0] <= wfmt_hist_n;
      wfmt_primed_q[0] <= wfmt_primed_n;
      wfmt_we_q[0] <= wfmt_we_now;
    end
  end

  // Ready of the slot that reaches the head next, from the state that it
  // carries one stage before the head.
  always @(*) begin
    wfmt_slot_next = wfmt_slot_q + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfmt_ready_q <= {FRAME_LEN{1'b0}};
      wfmt_pend_q  <= {FRAME_LEN{1'b0}};
    end else begin
      for (idx = 0; idx < FRAME_LEN; idx = idx + 1) begin
        wfmt_ready_q[idx] <= (wfmt_slot_next == idx[SLOT_W-1:0]) &&
            (wfmt_mode_q[FRAME_LEN-2] >= MODE_PRE) && (wfmt_mode_q[FRAME_LEN-2] <= MODE_MARK) &&
            (wfmt_fill_q[FRAME_LEN-2] != FILL_FULL) && !wfmt_ended_q[FRAME_LEN-2];
        wfmt_pend_q[idx] <= (wfmt_pend_q[idx] || wfmt_arm_all[idx]) &&
            (wfmt_slot_q != idx[SLOT_W-1:0]);
      end
    end
  end

  assign wr_tready = wfmt_ready_q[TPL-1:0] & wfmt_we_all[TPL-1:0];

  // writer bus and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_strobe <= 1'b0;
      wb_track <= {SLOT_W{1'b0}};
      wb_nrz <= 1'b0;
      wb_precomp <= {PRECOMP_W{1'b0}};
      wb_gate <= {TPL{1'b0}};
      wfmt_event <= {EVT_W{1'b0}};
      wfmt_event_track <= {SLOT_W{1'b0}};
    end else begin
      wb_strobe <= wfmt_emit;
      wb_track <= wfmt_slot_q;
      wb_nrz <= wfmt_emit && wfmt_hist_h[0];
      wb_precomp <= wfmt_emit ? wfmt_code : {PRECOMP_W{1'b0}};
      for (idx = 0; idx < TPL; idx = idx + 1) begin
        if (wfmt_slot_q == idx[SLOT_W-1:0]) wb_gate[idx] <= wfmt_gate_n;
      end
      wfmt_event <= {EVT_W{1'b0}};
      wfmt_event[EVT_UNDERRUN] <= wfmt_underrun || wfmt_tlast_miss;
      wfmt_event_track <= wfmt_slot_q;
    end
  end

endmodule

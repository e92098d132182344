// Baud-rate FIR equalizer of one lane with per-track coefficients and a
// delayed LMS update. Each track's delay line and coefficient set ride in
// four-entry rings that step with the slot, so the FIR_TAPS multipliers always
// see the line and the coefficients of the word they work on. Register
// accesses write the ring entry at the input, the LMS writes it two stages
// later, and neither ever stalls the words.
module rft_eq #(
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    itr_valid,
    itr_track,
    itr_sample,
    itr_flags,
    tdet_valid,
    tdet_track,
    tdet_y,
    tdet_s,
    tdet_flags,
    lregs_trk_ctrl,
    lregs_eq_cfg,
    lregs_ureg_req,
    lregs_ureg_write,
    lregs_ureg_track,
    lregs_ureg_addr,
    lregs_ureg_wdata,
    eq_reg_ack,
    eq_reg_rdata,
    eq_valid,
    eq_track,
    eq_y,
    eq_flags
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"

  // Slots of the stages in cycle 0: stage s1 is ten cycles behind the front
  // end's output, which carries slot 0 in cycle 0.
  localparam [SLOT_W-1:0] EQ_SLOT_RESET_S1 = 2'd2;
  localparam [SLOT_W-1:0] EQ_SLOT_RESET_S2 = 2'd1;
  localparam [SLOT_W-1:0] EQ_SLOT_RESET_S3 = 2'd0;
  localparam [SLOT_W-1:0] EQ_SLOT_RESET = 2'd3;
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer TAPS = FIR_TAPS;
  localparam integer MAIN_TAP = FIR_TAPS / 2;
  localparam integer REG_W = 32;

  // coefficients and their register window
  localparam integer COEF_FRAC = 8;
  localparam integer COEF_SET_W = TAPS * COEF_W;
  localparam integer LMS_FRAC_W = 10;
  localparam integer FRAC_SET_W = TAPS * LMS_FRAC_W;
  localparam integer PAIR_LOW = MAIN_TAP - 1;
  localparam integer PAIR_HIGH = MAIN_TAP + 1;
  localparam integer WINDOW_LSB = 6;
  localparam integer INDEX_LSB = 2;
  localparam integer INDEX_W = WINDOW_LSB - INDEX_LSB;
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_STEPS = FRAME_LEN[SETTLE_W-1:0];
  localparam [COEF_W-1:0] COEF_ONE = {{(COEF_W - COEF_FRAC - 1) {1'b0}}, 1'b1, {COEF_FRAC{1'b0}}};
  localparam [COEF_SET_W-1:0] COEF_RESET = {{(COEF_SET_W - COEF_W) {1'b0}}, COEF_ONE} <<
      (MAIN_TAP * COEF_W);

  // The line reaches back over the tentative detector's delay, plus one word
  // for a track whose next interpolant entered before the error came back.
  localparam integer HIST = TAPS + TDET_DELAY + 1;

  // delay line entry: samples and FREEZE of the history, marks up to the main tap
  localparam integer MARK_TAPS = MAIN_TAP + 1;
  localparam integer LINE_SMP_LSB = 0;
  localparam integer LINE_FRZ_LSB = HIST * X_W;
  localparam integer LINE_ERASE_LSB = LINE_FRZ_LSB + HIST;
  localparam integer LINE_SLIP_LSB = LINE_ERASE_LSB + MARK_TAPS;
  localparam integer LINE_PRE_LSB = LINE_SLIP_LSB + MARK_TAPS;
  localparam integer LINE_W = LINE_PRE_LSB + MARK_TAPS;

  // LMS error
  localparam integer ERR_W = 6;
  localparam integer DIFF_W = TDET_S_W + 1;
  localparam signed [DIFF_W-1:0] ERR_MAX = (1 <<< (ERR_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] ERR_MIN = -ERR_MAX;

  // adder tree
  localparam integer PROD_W = COEF_W + X_W;
  localparam integer PAIRS = (TAPS + 1) / 2;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer HALVES = (PAIRS + 1) / 2;
  localparam integer HALF_W = PAIR_W + 1;
  localparam integer GROUPS = (HALVES + 1) / 2;
  localparam integer GROUP_W = HALF_W + 1;
  localparam integer ACC_W = GROUP_W + 1;
  localparam integer Y_SHIFT = COEF_FRAC + 1;
  localparam integer SCALED_W = ACC_W - Y_SHIFT;

  localparam signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire itr_valid;
  input wire [SLOT_W-1:0] itr_track;
  input wire [X_W-1:0] itr_sample;
  input wire [FLAG_W-1:0] itr_flags;
  input wire tdet_valid;
  input wire [SLOT_W-1:0] tdet_track;
  input wire [Y_W-1:0] tdet_y;
  input wire [TDET_S_W-1:0] tdet_s;
  // Only FREEZE of the error word is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FLAG_W-1:0] tdet_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  // Only LMS_EN and STEP are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_eq_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lregs_ureg_req;
  input wire lregs_ureg_write;
  input wire [SLOT_W-1:0] lregs_ureg_track;
  // The window decode reads the upper offset bits and the index.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_OFS_W-1:0] lregs_ureg_addr;
  input wire [APB_DATA_W-1:0] lregs_ureg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg eq_reg_ack;
  output reg [APB_DATA_W-1:0] eq_reg_rdata;
  output reg eq_valid;
  output reg [SLOT_W-1:0] eq_track;
  output reg [Y_W-1:0] eq_y;
  output reg [FLAG_W-1:0] eq_flags;

  // One track's register image, zero for slots without a track
  function [REG_W-1:0] track_reg;
    input [TPL*REG_W-1:0] image;
    input [SLOT_W-1:0] slot;
    integer k;
    begin
      track_reg = {REG_W{1'b0}};
      for (k = 0; k < TPL; k = k + 1) begin
        if (slot == k[SLOT_W-1:0]) track_reg = image[k*REG_W+:REG_W];
      end
    end
  endfunction

  // Only ENABLE and ADAPT_HOLD are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] eq_ctrl_s0 = track_reg(lregs_trk_ctrl, itr_track);
  wire [REG_W-1:0] eq_cfg_s0 = track_reg(lregs_eq_cfg, itr_track);
  /* verilator lint_on UNUSEDSIGNAL */
  wire eq_en_s0 = eq_ctrl_s0[F_CTRL_ENABLE];

  // coefficient access, served in the track's slot
  reg eq_ureg_pend;
  reg eq_ureg_write;
  reg [SLOT_W-1:0] eq_ureg_track;
  reg [INDEX_W-1:0] eq_ureg_index;
  reg [COEF_W-1:0] eq_ureg_wdata;

  wire eq_ureg_hit = lregs_ureg_req &
      (lregs_ureg_addr[REG_OFS_W-1:WINDOW_LSB] == R_FIR_COEF_BASE[REG_OFS_W-1:WINDOW_LSB]);
  // The rings belong to tracks by the slot of the input word, and pipelines
  // upstream repeat a slot for a few cycles after reset. An access waits
  // until the input slot has advanced by one for a whole frame, so it can
  // never land in another track's entry.
  reg [SLOT_W-1:0] eq_slot_before;
  reg [SETTLE_W-1:0] eq_slot_steps;
  wire eq_slot_settled = eq_slot_steps == SETTLE_STEPS;
  wire eq_ureg_serve_s0 = eq_ureg_pend & eq_slot_settled & (eq_ureg_track == itr_track);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_slot_before <= {SLOT_W{1'b0}};
      eq_slot_steps  <= {SETTLE_W{1'b0}};
    end else begin
      eq_slot_before <= itr_track;
      if (itr_track != eq_slot_before + 1'b1) eq_slot_steps <= {SETTLE_W{1'b0}};
      else if (!eq_slot_settled) eq_slot_steps <= eq_slot_steps + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_ureg_pend  <= 1'b0;
      eq_ureg_write <= 1'b0;
      eq_ureg_track <= {SLOT_W{1'b0}};
      eq_ureg_index <= {INDEX_W{1'b0}};
      eq_ureg_wdata <= {COEF_W{1'b0}};
    end else if (eq_ureg_hit) begin
      eq_ureg_pend  <= 1'b1;
      eq_ureg_write <= lregs_ureg_write;
      eq_ureg_track <= lregs_ureg_track;
      eq_ureg_index <= lregs_ureg_addr[INDEX_LSB+:INDEX_W];
      eq_ureg_wdata <= lregs_ureg_wdata[COEF_W-1:0];
    end else if (eq_ureg_serve_s0) begin
      eq_ureg_pend <= 1'b0;
    end
  end

  // coefficient ring
  reg [COEF_SET_W-1:0] eq_coef_s0;
  reg [COEF_SET_W-1:0] eq_coef_s1;
  reg [COEF_SET_W-1:0] eq_coef_s2;
  reg [COEF_SET_W-1:0] eq_coef_s3;
  reg [COEF_SET_W-1:0] eq_coef_next_s0;
  reg [COEF_W-1:0] eq_coef_read_s0;

  // LMS fractions ride in a ring of their own. The main tap has none, and the
  // high pair tap shares the one stored at the low pair tap.
  reg [FRAC_SET_W-1:0] eq_frac_s0;
  reg [FRAC_SET_W-1:0] eq_frac_s1;
  reg [FRAC_SET_W-1:0] eq_frac_s2;
  reg [FRAC_SET_W-1:0] eq_frac_s3;
  reg [FRAC_SET_W-1:0] eq_frac_next_s0;
  wire [COEF_SET_W-1:0] eq_coef_next_s2;
  wire [FRAC_SET_W-1:0] eq_frac_next_s2;
  wire eq_ureg_store_s0 = eq_ureg_serve_s0 & eq_ureg_write;

  always @(*) begin : coef_port
    integer k;
    eq_coef_next_s0 = eq_coef_s0;
    eq_frac_next_s0 = eq_frac_s0;
    eq_coef_read_s0 = {COEF_W{1'b0}};
    for (k = 0; k < TAPS; k = k + 1) begin
      if (eq_ureg_index == k[INDEX_W-1:0]) begin
        eq_coef_read_s0 = eq_coef_s0[k*COEF_W+:COEF_W];
        if (eq_ureg_store_s0) begin
          eq_coef_next_s0[k*COEF_W+:COEF_W] = eq_ureg_wdata;
          if (k == PAIR_HIGH) eq_frac_next_s0[PAIR_LOW*LMS_FRAC_W+:LMS_FRAC_W] = {LMS_FRAC_W{1'b0}};
          else eq_frac_next_s0[k*LMS_FRAC_W+:LMS_FRAC_W] = {LMS_FRAC_W{1'b0}};
        end
      end
    end
    eq_frac_next_s0[MAIN_TAP*LMS_FRAC_W+:LMS_FRAC_W]  = {LMS_FRAC_W{1'b0}};
    eq_frac_next_s0[PAIR_HIGH*LMS_FRAC_W+:LMS_FRAC_W] = {LMS_FRAC_W{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_coef_s0   <= COEF_RESET;
      eq_coef_s1   <= COEF_RESET;
      eq_coef_s2   <= COEF_RESET;
      eq_coef_s3   <= COEF_RESET;
      eq_frac_s0   <= {FRAC_SET_W{1'b0}};
      eq_frac_s1   <= {FRAC_SET_W{1'b0}};
      eq_frac_s2   <= {FRAC_SET_W{1'b0}};
      eq_frac_s3   <= {FRAC_SET_W{1'b0}};
      eq_reg_ack   <= 1'b0;
      eq_reg_rdata <= {APB_DATA_W{1'b0}};
    end else begin
      eq_coef_s1   <= eq_coef_next_s0;
      eq_coef_s2   <= eq_coef_s1;
      eq_coef_s3   <= eq_coef_next_s2;
      eq_coef_s0   <= eq_coef_s3;
      eq_frac_s1   <= eq_frac_next_s0;
      eq_frac_s2   <= eq_frac_s1;
      eq_frac_s3   <= eq_frac_next_s2;
      eq_frac_s0   <= eq_frac_s3;
      eq_reg_ack   <= eq_ureg_serve_s0;
      eq_reg_rdata <= {APB_DATA_W{1'b0}};
      if (eq_ureg_serve_s0 && !eq_ureg_write) eq_reg_rdata[COEF_W-1:0] <= eq_coef_read_s0;
    end
  end

  // delay line ring
  reg [LINE_W-1:0] eq_line_s0;
  reg [LINE_W-1:0] eq_line_s1;
  reg [LINE_W-1:0] eq_line_s2;
  reg [LINE_W-1:0] eq_line_s3;

  // The oldest sample and flags fall off the top of each field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIST*X_W-1:0] eq_smp_s0 = eq_line_s0[LINE_SMP_LSB+:HIST*X_W];
  wire [HIST-1:0] eq_frz_s0 = eq_line_s0[LINE_FRZ_LSB+:HIST];
  wire [MARK_TAPS-1:0] eq_erase_s0 = eq_line_s0[LINE_ERASE_LSB+:MARK_TAPS];
  wire [MARK_TAPS-1:0] eq_slip_s0 = eq_line_s0[LINE_SLIP_LSB+:MARK_TAPS];
  wire [MARK_TAPS-1:0] eq_pre_s0 = eq_line_s0[LINE_PRE_LSB+:MARK_TAPS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] eq_line_shift_s0 = {
    eq_pre_s0[MARK_TAPS-2:0],
    itr_flags[FLAG_PRE],
    eq_slip_s0[MARK_TAPS-2:0],
    itr_flags[FLAG_SLIP],
    eq_erase_s0[MARK_TAPS-2:0],
    itr_flags[FLAG_ERASE],
    eq_frz_s0[HIST-2:0],
    itr_flags[FLAG_FREEZE],
    eq_smp_s0[(HIST-1)*X_W-1:0],
    itr_sample
  };
  // A valid word is always filtered, so a word still in flight when ENABLE
  // falls keeps its output. The empty slots of a disabled track clear its line.
  wire [LINE_W-1:0] eq_line_next_s0 = itr_valid ? eq_line_shift_s0 :
      !eq_en_s0 ? {LINE_W{1'b0}} : eq_line_s0;

  reg eq_valid_s1;
  reg [SLOT_W-1:0] eq_track_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_line_s0  <= {LINE_W{1'b0}};
      eq_line_s1  <= {LINE_W{1'b0}};
      eq_line_s2  <= {LINE_W{1'b0}};
      eq_line_s3  <= {LINE_W{1'b0}};
      eq_valid_s1 <= 1'b0;
      eq_track_s1 <= EQ_SLOT_RESET_S1;
    end else begin
      eq_line_s1  <= eq_line_next_s0;
      eq_line_s2  <= eq_line_s1;
      eq_line_s3  <= eq_line_s2;
      eq_line_s0  <= eq_line_s3;
      eq_valid_s1 <= itr_valid;
      eq_track_s1 <= itr_track;
    end
  end

  // LMS error word, matched to its regressor
  //
  // The error word of step j arrives two frames after z(j + TDET_DELAY)
  // entered. The line has not yet taken this cycle's word, so its newest
  // entry is the track's word of the previous frame if that one was valid,
  // which the output register eq_valid still shows.
  wire eq_newer_s0 = eq_valid;
  reg [TAPS*X_W-1:0] eq_regressor_s0;
  reg eq_regressor_frz_s0;

  always @(*) begin : regressor
    integer k;
    eq_regressor_s0 = {(TAPS * X_W) {1'b0}};
    eq_regressor_frz_s0 = 1'b0;
    for (k = 0; k < TAPS; k = k + 1) begin
      if (eq_newer_s0) begin
        eq_regressor_s0[k*X_W+:X_W] = eq_smp_s0[(TDET_DELAY+1+k)*X_W+:X_W];
        eq_regressor_frz_s0 = eq_regressor_frz_s0 | eq_frz_s0[TDET_DELAY+1+k];
      end else begin
        eq_regressor_s0[k*X_W+:X_W] = eq_smp_s0[(TDET_DELAY+k)*X_W+:X_W];
        eq_regressor_frz_s0 = eq_regressor_frz_s0 | eq_frz_s0[TDET_DELAY+k];
      end
    end
  end

  wire signed [DIFF_W-1:0] eq_diff_s0 = $signed(
      {tdet_s[TDET_S_W-1], tdet_s}
  ) - $signed(
      {{(DIFF_W - Y_W) {tdet_y[Y_W-1]}}, tdet_y}
  );
  // The clamped error fits its low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] eq_clamped_s0 = (eq_diff_s0 > ERR_MAX) ? ERR_MAX :
      (eq_diff_s0 < ERR_MIN) ? ERR_MIN : eq_diff_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERR_W-1:0] eq_error_s0 = eq_clamped_s0[ERR_W-1:0];

  wire eq_lms_go_s0 = tdet_valid & (tdet_track == itr_track) & eq_slot_settled &
      eq_cfg_s0[F_EQ_LMS_EN] & ~eq_ctrl_s0[F_CTRL_ADAPT_HOLD] & ~tdet_flags[FLAG_FREEZE] &
      ~eq_regressor_frz_s0 & ~eq_ureg_store_s0;

  // The LMS writes the ring entry that sits at stage 2 two cycles later,
  // which belongs to the same track.
  rft_eq_lms #(
      .FIR_TAPS(FIR_TAPS)
  ) u_lms (
      .clk(clk),
      .rst_n(rst_n),
      .lms_go_l0(eq_lms_go_s0),
      .lms_error_l0(eq_error_s0),
      .lms_step_l0(eq_cfg_s0[F_EQ_STEP_LSB+:EQ_STEP_W]),
      .lms_regressor_l0(eq_regressor_s0),
      .lms_coef_l2(eq_coef_s2),
      .lms_frac_l2(eq_frac_s2),
      .lms_coef_next_l2(eq_coef_next_s2),
      .lms_frac_next_l2(eq_frac_next_s2)
  );

  // Stage 1: products summed in pairs, output flags
  wire [ TAPS*PROD_W-1:0] eq_prod_s1;
  wire [PAIRS*PAIR_W-1:0] eq_pair_s1;

  genvar i;
  generate
    for (i = 0; i < TAPS; i = i + 1) begin : g_tap
      wire signed [COEF_W-1:0] coef = eq_coef_s1[i*COEF_W+:COEF_W];
      wire signed [X_W-1:0] sample = eq_line_s1[LINE_SMP_LSB+i*X_W+:X_W];
      wire signed [PROD_W-1:0] prod = coef * sample;
      assign eq_prod_s1[i*PROD_W+:PROD_W] = prod;
    end

    for (i = 0; i < PAIRS; i = i + 1) begin : g_pair
      wire signed [PROD_W-1:0] low = eq_prod_s1[2*i*PROD_W+:PROD_W];
      if (2 * i + 1 < TAPS) begin : g_two
        wire signed [PROD_W-1:0] high = eq_prod_s1[(2*i+1)*PROD_W+:PROD_W];
        assign eq_pair_s1[i*PAIR_W+:PAIR_W] = {low[PROD_W-1], low} + {high[PROD_W-1], high};
      end else begin : g_one
        assign eq_pair_s1[i*PAIR_W+:PAIR_W] = {low[PROD_W-1], low};
      end
    end
  endgenerate

  wire [  TAPS-1:0] eq_frz_s1 = eq_line_s1[LINE_FRZ_LSB+:TAPS];
  reg  [FLAG_W-1:0] eq_flags_s1;
  always @(*) begin
    eq_flags_s1 = {FLAG_W{1'b0}};
    eq_flags_s1[FLAG_ERASE] = eq_valid_s1 & eq_line_s1[LINE_ERASE_LSB+MAIN_TAP];
    eq_flags_s1[FLAG_FREEZE] = eq_valid_s1 & (|eq_frz_s1);
    eq_flags_s1[FLAG_SLIP] = eq_valid_s1 & eq_line_s1[LINE_SLIP_LSB+MAIN_TAP];
    eq_flags_s1[FLAG_PRE] = eq_valid_s1 & eq_line_s1[LINE_PRE_LSB+MAIN_TAP];
  end

  reg eq_valid_s2;
  reg [SLOT_W-1:0] eq_track_s2;
  reg [FLAG_W-1:0] eq_flags_s2;
  reg [PAIRS*PAIR_W-1:0] eq_pair_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_s2 <= 1'b0;
      eq_track_s2 <= EQ_SLOT_RESET_S2;
      eq_flags_s2 <= {FLAG_W{1'b0}};
      eq_pair_s2  <= {(PAIRS * PAIR_W) {1'b0}};
    end else begin
      eq_valid_s2 <= eq_valid_s1;
      eq_track_s2 <= eq_track_s1;
      eq_flags_s2 <= eq_flags_s1;
      eq_pair_s2  <= eq_pair_s1;
    end
  end

  // Stage 2: pair sums added in groups of four
  wire [ HALVES*HALF_W-1:0] eq_half_s2;
  wire [GROUPS*GROUP_W-1:0] eq_group_s2;

  generate
    for (i = 0; i < HALVES; i = i + 1) begin : g_half
      wire signed [PAIR_W-1:0] low = eq_pair_s2[2*i*PAIR_W+:PAIR_W];
      if (2 * i + 1 < PAIRS) begin : g_two
        wire signed [PAIR_W-1:0] high = eq_pair_s2[(2*i+1)*PAIR_W+:PAIR_W];
        assign eq_half_s2[i*HALF_W+:HALF_W] = {low[PAIR_W-1], low} + {high[PAIR_W-1], high};
      end else begin : g_one
        assign eq_half_s2[i*HALF_W+:HALF_W] = {low[PAIR_W-1], low};
      end
    end

    for (i = 0; i < GROUPS; i = i + 1) begin : g_group
      wire signed [HALF_W-1:0] low = eq_half_s2[2*i*HALF_W+:HALF_W];
      if (2 * i + 1 < HALVES) begin : g_two
        wire signed [HALF_W-1:0] high = eq_half_s2[(2*i+1)*HALF_W+:HALF_W];
        assign eq_group_s2[i*GROUP_W+:GROUP_W] = {low[HALF_W-1], low} + {high[HALF_W-1], high};
      end else begin : g_one
        assign eq_group_s2[i*GROUP_W+:GROUP_W] = {low[HALF_W-1], low};
      end
    end
  endgenerate

  reg eq_valid_s3;
  reg [SLOT_W-1:0] eq_track_s3;
  reg [FLAG_W-1:0] eq_flags_s3;
  reg [GROUPS*GROUP_W-1:0] eq_group_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_s3 <= 1'b0;
      eq_track_s3 <= EQ_SLOT_RESET_S3;
      eq_flags_s3 <= {FLAG_W{1'b0}};
      eq_group_s3 <= {(GROUPS * GROUP_W) {1'b0}};
    end else begin
      eq_valid_s3 <= eq_valid_s2;
      eq_track_s3 <= eq_track_s2;
      eq_flags_s3 <= eq_flags_s2;
      eq_group_s3 <= eq_group_s2;
    end
  end

  // Stage 3: total, rounding and saturation
  reg signed [ACC_W-1:0] eq_sum_s3;
  always @(*) begin : total
    integer g;
    eq_sum_s3 = {ACC_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      eq_sum_s3 = eq_sum_s3 +
          $signed({eq_group_s3[g*GROUP_W+GROUP_W-1], eq_group_s3[g*GROUP_W+:GROUP_W]});
    end
  end

  // The rounded sum keeps its integer bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] eq_round_s3 = eq_sum_s3 + $signed(
      {{(ACC_W - Y_SHIFT) {1'b0}}, 1'b1, {(Y_SHIFT - 1) {1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] eq_scaled_s3 = eq_round_s3[Y_SHIFT+:SCALED_W];
  wire eq_over_s3 = (eq_scaled_s3[SCALED_W-1:Y_W-1] != {(SCALED_W - Y_W + 1) {1'b0}}) &
      (eq_scaled_s3[SCALED_W-1:Y_W-1] != {(SCALED_W - Y_W + 1) {1'b1}});
  wire [Y_W-1:0] eq_y_s3 = !eq_over_s3 ? eq_scaled_s3[Y_W-1:0] :
      eq_scaled_s3[SCALED_W-1] ? Y_MIN : Y_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid <= 1'b0;
      eq_track <= EQ_SLOT_RESET;
      eq_y <= {Y_W{1'b0}};
      eq_flags <= {FLAG_W{1'b0}};
    end else begin
      eq_valid <= eq_valid_s3;
      eq_track <= eq_track_s3;
      eq_y <= eq_valid_s3 ? eq_y_s3 : {Y_W{1'b0}};
      eq_flags <= eq_flags_s3;
    end
  end

endmodule

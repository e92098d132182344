// LMS update of the equalizer, shared by the tracks of a lane. Stage L1 forms
// the error-regressor products and the sum of the two pair taps beside the
// main tap, and the coarse part of the step shift. Stage L2 finishes the
// rounding shift, which also halves the pair sum, and adds the result to the
// accumulators of the ring entry that belongs to the same track two cycles
// later. The main tap is never touched, and both pair taps always get the
// same update on a shared fraction, so their difference cannot move.
module rft_eq_lms #(
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    lms_go_l0,
    lms_error_l0,
    lms_step_l0,
    lms_regressor_l0,
    lms_coef_l2,
    lms_frac_l2,
    lms_coef_next_l2,
    lms_frac_next_l2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAPS = FIR_TAPS;
  localparam integer MAIN_TAP = FIR_TAPS / 2;
  localparam integer PAIR_LOW = MAIN_TAP - 1;
  localparam integer PAIR_HIGH = MAIN_TAP + 1;

  // error, products and accumulators
  localparam integer ERR_W = 6;
  localparam integer FRAC_W = 10;
  localparam integer ACC_W = COEF_W + FRAC_W;
  localparam integer PROD_W = ERR_W + X_W;
  localparam integer LMS_DELTA_W = PROD_W;

  input wire clk;
  input wire rst_n;
  input wire lms_go_l0;
  input wire [ERR_W-1:0] lms_error_l0;
  input wire [EQ_STEP_W-1:0] lms_step_l0;
  input wire [TAPS*X_W-1:0] lms_regressor_l0;
  input wire [TAPS*COEF_W-1:0] lms_coef_l2;
  input wire [TAPS*FRAC_W-1:0] lms_frac_l2;
  output reg [TAPS*COEF_W-1:0] lms_coef_next_l2;
  output reg [TAPS*FRAC_W-1:0] lms_frac_next_l2;

  // stage L1 inputs
  reg lms_go_l1;
  reg signed [ERR_W-1:0] lms_error_l1;
  reg [EQ_STEP_W-1:0] lms_step_l1;
  // The main tap's sample keeps the indexing plain and is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TAPS*X_W-1:0] lms_regressor_l1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_go_l1 <= 1'b0;
      lms_error_l1 <= {ERR_W{1'b0}};
      lms_step_l1 <= {EQ_STEP_W{1'b0}};
      lms_regressor_l1 <= {(TAPS * X_W) {1'b0}};
    end else begin
      lms_go_l1 <= lms_go_l0;
      lms_error_l1 <= lms_error_l0;
      lms_step_l1 <= lms_step_l0;
      lms_regressor_l1 <= lms_regressor_l0;
    end
  end

  // products
  wire [TAPS*PROD_W-1:0] lms_prod_l1;

  genvar i;
  generate
    for (i = 0; i < TAPS; i = i + 1) begin : g_prod
      if (i == MAIN_TAP) begin : g_main
        assign lms_prod_l1[i*PROD_W+:PROD_W] = {PROD_W{1'b0}};
      end else begin : g_tap
        wire signed [X_W-1:0] sample = lms_regressor_l1[i*X_W+:X_W];
        wire signed [PROD_W-1:0] prod = lms_error_l1 * sample;
        assign lms_prod_l1[i*PROD_W+:PROD_W] = prod;
      end
    end
  endgenerate

  // The pair sum keeps its extra bit and is shifted one place further, which
  // halves it without a second rounding.
  wire signed [PROD_W-1:0] lms_pair_low_l1 = lms_prod_l1[PAIR_LOW*PROD_W+:PROD_W];
  wire signed [PROD_W-1:0] lms_pair_high_l1 = lms_prod_l1[PAIR_HIGH*PROD_W+:PROD_W];
  wire signed [PROD_W:0] lms_pair_sum_l1 = {lms_pair_low_l1[PROD_W-1], lms_pair_low_l1} +
      {lms_pair_high_l1[PROD_W-1], lms_pair_high_l1};

  // The step shift is split into a coarse part in L1 and a fine part in L2,
  // because the whole shift in front of the accumulator add misses the clock.
  // Arithmetic shifts compose exactly, so the split changes no result.
  localparam integer FINE_W = 2;
  localparam integer SHIFT_W = PROD_W + 1;

  reg [TAPS*SHIFT_W-1:0] lms_coarse_l1;
  reg [TAPS*FINE_W-1:0] lms_fine_l1;
  reg [TAPS-1:0] lms_plain_l1;

  always @(*) begin : coarse
    integer k;
    reg signed [SHIFT_W-1:0] value;
    reg [EQ_STEP_W-1:0] amount;
    reg pair;
    lms_coarse_l1 = {(TAPS * SHIFT_W) {1'b0}};
    lms_fine_l1   = {(TAPS * FINE_W) {1'b0}};
    lms_plain_l1  = {TAPS{1'b0}};
    for (k = 0; k < TAPS; k = k + 1) begin
      pair = (k == PAIR_LOW) || (k == PAIR_HIGH);
      if (pair) value = lms_pair_sum_l1;
      else value = {lms_prod_l1[k*PROD_W+PROD_W-1], lms_prod_l1[k*PROD_W+:PROD_W]};
      amount = lms_step_l1;
      if (!pair && amount != {EQ_STEP_W{1'b0}}) amount = amount - 1'b1;
      lms_plain_l1[k] = !pair && lms_step_l1 == {EQ_STEP_W{1'b0}};
      lms_coarse_l1[k*SHIFT_W+:SHIFT_W] = value >>> {amount[EQ_STEP_W-1:FINE_W], {FINE_W{1'b0}}};
      lms_fine_l1[k*FINE_W+:FINE_W] = amount[FINE_W-1:0];
    end
  end

  reg lms_go_l2;
  reg [TAPS*SHIFT_W-1:0] lms_coarse_l2;
  reg [TAPS*FINE_W-1:0] lms_fine_l2;
  reg [TAPS-1:0] lms_plain_l2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_go_l2 <= 1'b0;
      lms_coarse_l2 <= {(TAPS * SHIFT_W) {1'b0}};
      lms_fine_l2 <= {(TAPS * FINE_W) {1'b0}};
      lms_plain_l2 <= {TAPS{1'b0}};
    end else begin
      lms_go_l2 <= lms_go_l1;
      lms_coarse_l2 <= lms_coarse_l1;
      lms_fine_l2 <= lms_fine_l1;
      lms_plain_l2 <= lms_plain_l1;
    end
  end

  // fine shift; the bit below the shift goes in as the carry of the add
  reg [TAPS*LMS_DELTA_W-1:0] lms_delta_l2;
  reg [TAPS-1:0] lms_round_l2;

  always @(*) begin : fine
    integer k;
    reg signed [SHIFT_W-1:0] value;
    reg signed [SHIFT_W-1:0] half;
    // The pair sum is shifted at least once, so the top bit is only a sign copy.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SHIFT_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    lms_delta_l2 = {(TAPS * LMS_DELTA_W) {1'b0}};
    lms_round_l2 = {TAPS{1'b0}};
    for (k = 0; k < TAPS; k = k + 1) begin
      value = lms_coarse_l2[k*SHIFT_W+:SHIFT_W];
      if (lms_plain_l2[k]) begin
        scaled = value;
        half   = {SHIFT_W{1'b0}};
      end else begin
        half   = value >>> lms_fine_l2[k*FINE_W+:FINE_W];
        scaled = half >>> 1;
      end
      if (k != MAIN_TAP) begin
        lms_delta_l2[k*LMS_DELTA_W+:LMS_DELTA_W] = scaled[LMS_DELTA_W-1:0];
        lms_round_l2[k] = half[0];
      end
    end
  end

  // accumulate and range check
  wire [TAPS*(ACC_W+1)-1:0] lms_sum_l2;
  wire [TAPS-1:0] lms_over_l2;

  generate
    for (i = 0; i < TAPS; i = i + 1) begin : g_acc
      // Both pair taps read the one fraction that is stored at the low tap.
      localparam integer FRAC_TAP = (i == PAIR_HIGH) ? PAIR_LOW : i;
      wire signed [ACC_W-1:0] acc = {
        lms_coef_l2[i*COEF_W+:COEF_W], lms_frac_l2[FRAC_TAP*FRAC_W+:FRAC_W]
      };
      wire signed [LMS_DELTA_W-1:0] delta = lms_delta_l2[i*LMS_DELTA_W+:LMS_DELTA_W];
      wire signed [ACC_W:0] sum = {acc[ACC_W-1], acc} + {
        {(ACC_W + 1 - LMS_DELTA_W) {delta[LMS_DELTA_W-1]}}, delta
      } + {{ACC_W{1'b0}}, lms_round_l2[i]};
      assign lms_sum_l2[i*(ACC_W+1)+:ACC_W+1] = sum;
      assign lms_over_l2[i] = sum[ACC_W] != sum[ACC_W-1];
    end
  endgenerate

  wire lms_pair_over_l2 = lms_over_l2[PAIR_LOW] | lms_over_l2[PAIR_HIGH];

  always @(*) begin : apply
    integer k;
    reg keep;
    lms_coef_next_l2 = lms_coef_l2;
    lms_frac_next_l2 = lms_frac_l2;
    for (k = 0; k < TAPS; k = k + 1) begin
      if (k == PAIR_LOW || k == PAIR_HIGH) keep = lms_pair_over_l2;
      else keep = lms_over_l2[k];
      if (lms_go_l2 && k != MAIN_TAP && !keep) begin
        lms_coef_next_l2[k*COEF_W+:COEF_W] = lms_sum_l2[k*(ACC_W+1)+FRAC_W+:COEF_W];
        if (k != PAIR_HIGH) lms_frac_next_l2[k*FRAC_W+:FRAC_W] = lms_sum_l2[k*(ACC_W+1)+:FRAC_W];
      end
    end
  end

endmodule

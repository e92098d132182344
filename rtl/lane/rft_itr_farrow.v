// Cubic Farrow interpolator of the timing recovery. The six taps come from
// the NCO's stage 3, the older or the newer six of the track's history, and
// four sub-filters designed for a flat response up to 0.3 cycles per sample give
// the coefficients of a cubic in d = mu - 1/2. The sub-filters are symmetric
// or antisymmetric, so each takes the three pair sums or differences, and
// the cubic is evaluated in Horner form with one multiplication by d per
// stage.
module rft_itr_farrow (
    clk,
    itr_taps_s3,
    itr_mu_s4,
    itr_interp_s7
);

  `include "rft_defs.vh"
  `include "rft_itr_coef.vh"

  localparam integer TAPS = 6;
  localparam integer MU_W = 12;
  localparam integer TAP_W = TAPS * X_W;
  localparam integer PAIR_W = X_W + 1;

  // sub-filter outputs carry V_FRAC bits below the sample LSB
  localparam integer V_FRAC = 3;
  localparam integer V_SHIFT = ITR_COEF_FRAC - V_FRAC;
  localparam integer V0_W = 14;
  localparam integer V_W = 15;
  localparam integer T_W = 15;
  localparam integer Y_W_WIDE = X_W + 1;

  localparam integer V0_SUM_W = V0_W + V_SHIFT;
  localparam integer V_SUM_W = V_W + V_SHIFT;
  localparam integer T_SUM_W = T_W + MU_W;
  localparam integer Y_SHIFT = MU_W + V_FRAC;
  localparam integer Y_SUM_W = Y_W_WIDE + Y_SHIFT;

  localparam [V0_SUM_W-1:0] V0_ROUND = {{V0_W{1'b0}}, 1'b1, {(V_SHIFT - 1) {1'b0}}};
  localparam [V_SUM_W-1:0] V_ROUND = {{V_W{1'b0}}, 1'b1, {(V_SHIFT - 1) {1'b0}}};
  localparam [T_SUM_W-1:0] T_ROUND = {{T_W{1'b0}}, 1'b1, {(MU_W - 1) {1'b0}}};
  localparam [Y_SUM_W-1:0] Y_ROUND = {{Y_W_WIDE{1'b0}}, 1'b1, {(Y_SHIFT - 1) {1'b0}}};

  localparam signed [X_W-1:0] Y_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam signed [X_W-1:0] Y_MIN = {1'b1, {(X_W - 1) {1'b0}}};

  input wire clk;
  input wire [TAP_W-1:0] itr_taps_s3;
  input wire [MU_W-1:0] itr_mu_s4;
  output wire [X_W-1:0] itr_interp_s7;

  // stage 3: taps x[-2..3] to pair sums and differences
  wire signed [X_W-1:0] itr_xm2_s3 = itr_taps_s3[X_W-1:0];
  wire signed [X_W-1:0] itr_xm1_s3 = itr_taps_s3[2*X_W-1:X_W];
  wire signed [X_W-1:0] itr_x0_s3 = itr_taps_s3[3*X_W-1:2*X_W];
  wire signed [X_W-1:0] itr_x1_s3 = itr_taps_s3[4*X_W-1:3*X_W];
  wire signed [X_W-1:0] itr_x2_s3 = itr_taps_s3[5*X_W-1:4*X_W];
  wire signed [X_W-1:0] itr_x3_s3 = itr_taps_s3[6*X_W-1:5*X_W];

  reg signed [PAIR_W-1:0] itr_even0_s4;
  reg signed [PAIR_W-1:0] itr_even1_s4;
  reg signed [PAIR_W-1:0] itr_even2_s4;
  reg signed [PAIR_W-1:0] itr_odd0_s4;
  reg signed [PAIR_W-1:0] itr_odd1_s4;
  reg signed [PAIR_W-1:0] itr_odd2_s4;

  always @(posedge clk) begin
    itr_even0_s4 <= itr_x1_s3 + itr_x0_s3;
    itr_even1_s4 <= itr_x2_s3 + itr_xm1_s3;
    itr_even2_s4 <= itr_x3_s3 + itr_xm2_s3;
    itr_odd0_s4  <= itr_x1_s3 - itr_x0_s3;
    itr_odd1_s4  <= itr_x2_s3 - itr_xm1_s3;
    itr_odd2_s4  <= itr_x3_s3 - itr_xm2_s3;
  end

  // stage 4: sub-filters
  wire signed [V0_W-1:0] itr_v0_s4;
  wire signed [V_W-1:0] itr_v1_s4;
  wire signed [V_W-1:0] itr_v2_s4;
  wire signed [V_W-1:0] itr_v3_s4;
  wire [V_SHIFT-1:0] itr_v0_unused_s4;
  wire [V_SHIFT-1:0] itr_v1_unused_s4;
  wire [V_SHIFT-1:0] itr_v2_unused_s4;
  wire [V_SHIFT-1:0] itr_v3_unused_s4;

  assign {itr_v0_s4, itr_v0_unused_s4} = ITR_C0_0 * itr_even0_s4 + ITR_C0_1 * itr_even1_s4 +
      ITR_C0_2 * itr_even2_s4 + $signed(
      V0_ROUND
  );
  assign {itr_v1_s4, itr_v1_unused_s4} = ITR_C1_0 * itr_odd0_s4 + ITR_C1_1 * itr_odd1_s4 +
      ITR_C1_2 * itr_odd2_s4 + $signed(
      V_ROUND
  );
  assign {itr_v2_s4, itr_v2_unused_s4} = ITR_C2_0 * itr_even0_s4 + ITR_C2_1 * itr_even1_s4 +
      ITR_C2_2 * itr_even2_s4 + $signed(
      V_ROUND
  );
  assign {itr_v3_s4, itr_v3_unused_s4} = ITR_C3_0 * itr_odd0_s4 + ITR_C3_1 * itr_odd1_s4 +
      ITR_C3_2 * itr_odd2_s4 + $signed(
      V_ROUND
  );

  // d = m - 2048 in two's complement
  wire signed [MU_W-1:0] itr_d_s4 = {~itr_mu_s4[MU_W-1], itr_mu_s4[MU_W-2:0]};

  reg signed  [V0_W-1:0] itr_v0_s5;
  reg signed  [ V_W-1:0] itr_v1_s5;
  reg signed  [ V_W-1:0] itr_v2_s5;
  reg signed  [ V_W-1:0] itr_v3_s5;
  reg signed  [MU_W-1:0] itr_d_s5;

  always @(posedge clk) begin
    itr_v0_s5 <= itr_v0_s4;
    itr_v1_s5 <= itr_v1_s4;
    itr_v2_s5 <= itr_v2_s4;
    itr_v3_s5 <= itr_v3_s4;
    itr_d_s5  <= itr_d_s4;
  end

  // stage 5: t2 = v2 + round(d * v3)
  wire signed [T_W-1:0] itr_t2_s5;
  wire [MU_W-1:0] itr_t2_unused_s5;
  assign {itr_t2_s5, itr_t2_unused_s5} = $signed(
      {itr_v2_s5, {MU_W{1'b0}}}
  ) + itr_d_s5 * itr_v3_s5 + $signed(
      T_ROUND
  );

  reg signed [ T_W-1:0] itr_t2_s6;
  reg signed [ V_W-1:0] itr_v1_s6;
  reg signed [V0_W-1:0] itr_v0_s6;
  reg signed [MU_W-1:0] itr_d_s6;

  always @(posedge clk) begin
    itr_t2_s6 <= itr_t2_s5;
    itr_v1_s6 <= itr_v1_s5;
    itr_v0_s6 <= itr_v0_s5;
    itr_d_s6  <= itr_d_s5;
  end

  // stage 6: t1 = v1 + round(d * t2)
  wire signed [T_W-1:0] itr_t1_s6;
  wire [MU_W-1:0] itr_t1_unused_s6;
  assign {itr_t1_s6, itr_t1_unused_s6} = $signed(
      {itr_v1_s6, {MU_W{1'b0}}}
  ) + itr_d_s6 * itr_t2_s6 + $signed(
      T_ROUND
  );

  reg signed [ T_W-1:0] itr_t1_s7;
  reg signed [V0_W-1:0] itr_v0_s7;
  reg signed [MU_W-1:0] itr_d_s7;

  always @(posedge clk) begin
    itr_t1_s7 <= itr_t1_s6;
    itr_v0_s7 <= itr_v0_s6;
    itr_d_s7  <= itr_d_s6;
  end

  // stage 7: y = round((v0 + d * t1) / 8), saturated
  wire signed [Y_W_WIDE-1:0] itr_y_s7;
  wire [Y_SHIFT-1:0] itr_y_unused_s7;
  assign {itr_y_s7, itr_y_unused_s7} = $signed(
      {itr_v0_s7, {MU_W{1'b0}}}
  ) + itr_d_s7 * itr_t1_s7 + $signed(
      Y_ROUND
  );

  wire itr_y_high_s7 = ~itr_y_s7[Y_W_WIDE-1] & itr_y_s7[X_W-1];
  wire itr_y_low_s7 = itr_y_s7[Y_W_WIDE-1] & ~itr_y_s7[X_W-1];

  assign itr_interp_s7 = itr_y_high_s7 ? Y_MAX : (itr_y_low_s7 ? Y_MIN : itr_y_s7[X_W-1:0]);

endmodule

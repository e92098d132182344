// Cubic Farrow interpolator of the timing recovery. The four taps come from
// the track's five-sample history, the older or the newer four, and the
// Lagrange cubic is evaluated in Horner form with one multiplication by mu
// per stage. Its coefficients scaled by 6 are exact integers, and the last
// multiplication uses g = round(8 * mu / 3), which carries the 1/6.
module rft_itr_farrow (
    clk,
    itr_hist_s4,
    itr_older_s4,
    itr_mu_s4,
    itr_interp_s7
);

  `include "rft_defs.vh"

  localparam integer MU_W = 12;
  localparam integer TAP_W = 4 * X_W;
  localparam integer V3_W = X_W + 3;
  localparam integer V_W = X_W + 4;
  localparam integer G_W = 14;
  localparam integer Y_W_WIDE = X_W + 2;

  // products and their rounding
  localparam integer HORNER_SHIFT = MU_W;
  localparam integer LAST_SHIFT = 16;
  localparam integer P2_W = V_W + HORNER_SHIFT;
  localparam integer P3_W = Y_W_WIDE + LAST_SHIFT;
  localparam [P2_W-1:0] HORNER_ROUND = {
    {(P2_W - HORNER_SHIFT) {1'b0}}, 1'b1, {(HORNER_SHIFT - 1) {1'b0}}
  };
  localparam [P3_W-1:0] LAST_ROUND = {
    {(P3_W - LAST_SHIFT) {1'b0}}, 1'b1, {(LAST_SHIFT - 1) {1'b0}}
  };

  // g = floor((8 * mu + 1) / 3), exact for every 12-bit mu
  localparam integer THIRD_SHIFT = 17;
  localparam [15:0] THIRD_RECIP = 16'd43691;

  localparam signed [X_W-1:0] Y_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam signed [X_W-1:0] Y_MIN = {1'b1, {(X_W - 1) {1'b0}}};

  input wire clk;
  input wire [5*X_W-1:0] itr_hist_s4;
  input wire itr_older_s4;
  input wire [MU_W-1:0] itr_mu_s4;
  output wire [X_W-1:0] itr_interp_s7;

  // stage 4: taps and the scaled coefficients
  wire [TAP_W-1:0] itr_taps_s4 = itr_older_s4 ?
      itr_hist_s4[TAP_W-1:0] : itr_hist_s4[TAP_W+X_W-1:X_W];

  wire signed [V_W-1:0] itr_xm1_s4 = {{(V_W - X_W) {itr_taps_s4[X_W-1]}}, itr_taps_s4[X_W-1:0]};
  wire signed [V_W-1:0] itr_x0_s4 = {
    {(V_W - X_W) {itr_taps_s4[2*X_W-1]}}, itr_taps_s4[2*X_W-1:X_W]
  };
  wire signed [V_W-1:0] itr_x1_s4 = {
    {(V_W - X_W) {itr_taps_s4[3*X_W-1]}}, itr_taps_s4[3*X_W-1:2*X_W]
  };
  wire signed [V_W-1:0] itr_x2_s4 = {
    {(V_W - X_W) {itr_taps_s4[4*X_W-1]}}, itr_taps_s4[4*X_W-1:3*X_W]
  };

  // v3 = -x[-1] + 3 x[0] - 3 x[1] + x[2]
  wire signed [V3_W-1:0] itr_diff01_s4 = itr_x0_s4[V3_W-1:0] - itr_x1_s4[V3_W-1:0];
  wire signed [V3_W-1:0] itr_v3_s4 = itr_x2_s4[V3_W-1:0] - itr_xm1_s4[V3_W-1:0] +
      itr_diff01_s4 + (itr_diff01_s4 <<< 1);

  // v2 = 3 (x[-1] - 2 x[0] + x[1])
  wire signed [V_W-1:0] itr_curve_s4 = itr_xm1_s4 + itr_x1_s4 - (itr_x0_s4 <<< 1);
  wire signed [V_W-1:0] itr_v2_s4 = itr_curve_s4 + (itr_curve_s4 <<< 1);

  // v1 = 3 (2 x[1] - x[0]) - (2 x[-1] + x[2])
  wire signed [V_W-1:0] itr_lead_s4 = (itr_x1_s4 <<< 1) - itr_x0_s4;
  wire signed [V_W-1:0] itr_v1_s4 = itr_lead_s4 + (itr_lead_s4 <<< 1) -
      ((itr_xm1_s4 <<< 1) + itr_x2_s4);

  wire [G_W-1:0] itr_g_s4;
  wire [THIRD_SHIFT-1:0] itr_g_unused_s4;
  assign {itr_g_s4, itr_g_unused_s4} = {itr_mu_s4, 3'b001} * THIRD_RECIP;

  reg signed [V3_W-1:0] itr_v3_s5;
  reg signed [ V_W-1:0] itr_v2_s5;
  reg signed [ V_W-1:0] itr_v1_s5;
  reg signed [ X_W-1:0] itr_x0_s5;
  reg        [MU_W-1:0] itr_mu_s5;
  reg        [ G_W-1:0] itr_g_s5;

  always @(posedge clk) begin
    itr_v3_s5 <= itr_v3_s4;
    itr_v2_s5 <= itr_v2_s4;
    itr_v1_s5 <= itr_v1_s4;
    itr_x0_s5 <= itr_x0_s4[X_W-1:0];
    itr_mu_s5 <= itr_mu_s4;
    itr_g_s5  <= itr_g_s4;
  end

  // stage 5: t2 = v2 + round(mu * v3)
  wire signed [V_W-1:0] itr_mv3_s5;
  wire [HORNER_SHIFT-1:0] itr_mv3_unused_s5;
  assign {itr_mv3_s5, itr_mv3_unused_s5} = $signed(
      {1'b0, itr_mu_s5}
  ) * itr_v3_s5 + $signed(
      HORNER_ROUND
  );

  reg signed [ V_W-1:0] itr_t2_s6;
  reg signed [ V_W-1:0] itr_v1_s6;
  reg signed [ X_W-1:0] itr_x0_s6;
  reg        [MU_W-1:0] itr_mu_s6;
  reg        [ G_W-1:0] itr_g_s6;

  always @(posedge clk) begin
    itr_t2_s6 <= itr_v2_s5 + itr_mv3_s5;
    itr_v1_s6 <= itr_v1_s5;
    itr_x0_s6 <= itr_x0_s5;
    itr_mu_s6 <= itr_mu_s5;
    itr_g_s6  <= itr_g_s5;
  end

  // stage 6: t1 = v1 + round(mu * t2)
  wire signed [V_W-1:0] itr_mt2_s6;
  wire [HORNER_SHIFT-1:0] itr_mt2_unused_s6;
  assign {itr_mt2_s6, itr_mt2_unused_s6} = $signed(
      {1'b0, itr_mu_s6}
  ) * itr_t2_s6 + $signed(
      HORNER_ROUND
  );

  reg signed [V_W-1:0] itr_t1_s7;
  reg signed [X_W-1:0] itr_x0_s7;
  reg        [G_W-1:0] itr_g_s7;

  always @(posedge clk) begin
    itr_t1_s7 <= itr_v1_s6 + itr_mt2_s6;
    itr_x0_s7 <= itr_x0_s6;
    itr_g_s7  <= itr_g_s6;
  end

  // stage 7: y = x[0] + round(g * t1 / 2^16), saturated
  wire signed [Y_W_WIDE-1:0] itr_gt1_s7;
  wire [LAST_SHIFT-1:0] itr_gt1_unused_s7;
  assign {itr_gt1_s7, itr_gt1_unused_s7} = $signed(
      {1'b0, itr_g_s7}
  ) * itr_t1_s7 + $signed(
      LAST_ROUND
  );

  wire signed [Y_W_WIDE-1:0] itr_x0_ext_s7 = {{(Y_W_WIDE - X_W) {itr_x0_s7[X_W-1]}}, itr_x0_s7};
  wire signed [Y_W_WIDE-1:0] itr_y_s7 = itr_x0_ext_s7 + itr_gt1_s7;
  wire itr_y_high_s7 = ~itr_y_s7[Y_W_WIDE-1] & (|itr_y_s7[Y_W_WIDE-2:X_W-1]);
  wire itr_y_low_s7 = itr_y_s7[Y_W_WIDE-1] & ~(&itr_y_s7[Y_W_WIDE-2:X_W-1]);

  assign itr_interp_s7 = itr_y_high_s7 ? Y_MAX : (itr_y_low_s7 ? Y_MIN : itr_y_s7[X_W-1:0]);

endmodule

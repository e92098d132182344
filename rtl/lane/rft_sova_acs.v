// Path-metric ring of the 16-state detector with 16 ACS units.
// The ring has four registers of 16 modulo path metrics, one per slot, so a
// track's metrics come back to the ACS units exactly when its next branch
// metrics arrive. The ACS units write a1 in one cycle, and the saturated
// deltas of their candidate differences are registered beside it. The two
// later stages find the best state with a tree of modulo comparisons.
module rft_sova_acs #(
    parameter integer PM_W = 16,
    parameter integer BM_W = 12,
    parameter integer IN_STAGE = 18
) (
    clk,
    rst_n,
    bmu_valid,
    bmu_track,
    bmu_metric,
    bmu_y,
    bmu_flags,
    bmu_restart,
    bmu_delta_shift,
    acs_valid,
    acs_track,
    acs_dec,
    acs_delta,
    acs_y,
    acs_flags,
    acs_best,
    acs_restart
);

  `include "rft_defs.vh"

  localparam integer PM_VEC_W = SOVA_STATES * PM_W;
  localparam integer NUM_QUAD = SOVA_STATES / 4;
  localparam [SOVA_DELTA_W-1:0] DELTA_MAX = {SOVA_DELTA_W{1'b1}};

  // slot of every stage in the first cycle after reset
  localparam integer SLOT_A1 = (FRAME_LEN - (IN_STAGE + 1) % FRAME_LEN) % FRAME_LEN;
  localparam integer SLOT_A2 = (SLOT_A1 + FRAME_LEN - 1) % FRAME_LEN;
  localparam integer SLOT_A3 = (SLOT_A2 + FRAME_LEN - 1) % FRAME_LEN;

  input wire clk;
  input wire rst_n;

  // branch metrics
  input wire bmu_valid;
  input wire [SLOT_W-1:0] bmu_track;
  input wire [NUM_BRANCH*BM_W-1:0] bmu_metric;
  input wire [Y_W-1:0] bmu_y;
  input wire [FLAG_W-1:0] bmu_flags;
  input wire bmu_restart;
  input wire [SOVA_DSHIFT_W-1:0] bmu_delta_shift;

  // finished steps
  output wire acs_valid;
  output wire [SLOT_W-1:0] acs_track;
  output wire [SOVA_STATES-1:0] acs_dec;
  output wire [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta;
  output wire [Y_W-1:0] acs_y;
  output wire [FLAG_W-1:0] acs_flags;
  output wire [SOVA_STATE_W-1:0] acs_best;
  output wire acs_restart;

  genvar st;
  genvar quad;

  // path-metric ring, a0 feeds the ACS units and a1 takes their result
  reg [PM_VEC_W-1:0] acs_pm_a0;
  reg [PM_VEC_W-1:0] acs_pm_a1;
  reg [PM_VEC_W-1:0] acs_pm_a2;
  reg [PM_VEC_W-1:0] acs_pm_a3;
  wire [PM_VEC_W-1:0] acs_pm_in = bmu_restart ? {PM_VEC_W{1'b0}} : acs_pm_a0;
  wire [PM_VEC_W-1:0] acs_pm_new;
  wire [SOVA_STATES-1:0] acs_dec_new;
  wire [PM_VEC_W-1:0] acs_diff_new;

  generate
    for (st = 0; st < SOVA_STATES; st = st + 1) begin : g_acs
      localparam integer PRED0 = (st % (SOVA_STATES / 2)) * 2;
      localparam integer PRED1 = PRED0 + 1;

      rft_sova_acs_unit #(
          .PM_W(PM_W),
          .BM_W(BM_W)
      ) u_unit (
          .acs_pm0(acs_pm_in[PRED0*PM_W+:PM_W]),
          .acs_pm1(acs_pm_in[PRED1*PM_W+:PM_W]),
          .acs_bm0(bmu_metric[(2*st)*BM_W+:BM_W]),
          .acs_bm1(bmu_metric[(2*st+1)*BM_W+:BM_W]),
          .acs_pm_new(acs_pm_new[st*PM_W+:PM_W]),
          .acs_dec(acs_dec_new[st]),
          .acs_diff(acs_diff_new[st*PM_W+:PM_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_pm_a0 <= {PM_VEC_W{1'b0}};
      acs_pm_a1 <= {PM_VEC_W{1'b0}};
      acs_pm_a2 <= {PM_VEC_W{1'b0}};
      acs_pm_a3 <= {PM_VEC_W{1'b0}};
    end else begin
      acs_pm_a1 <= bmu_valid ? acs_pm_new : acs_pm_in;
      acs_pm_a2 <= acs_pm_a1;
      acs_pm_a3 <= acs_pm_a2;
      acs_pm_a0 <= acs_pm_a3;
    end
  end

  // control word a1 to a3
  reg              acs_valid_a1;
  reg [SLOT_W-1:0] acs_track_a1;
  reg [   Y_W-1:0] acs_y_a1;
  reg [FLAG_W-1:0] acs_flags_a1;
  reg              acs_restart_a1;
  reg              acs_valid_a2;
  reg [SLOT_W-1:0] acs_track_a2;
  reg [   Y_W-1:0] acs_y_a2;
  reg [FLAG_W-1:0] acs_flags_a2;
  reg              acs_restart_a2;
  reg              acs_valid_a3;
  reg [SLOT_W-1:0] acs_track_a3;
  reg [   Y_W-1:0] acs_y_a3;
  reg [FLAG_W-1:0] acs_flags_a3;
  reg              acs_restart_a3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_a1   <= 1'b0;
      acs_track_a1   <= SLOT_A1[SLOT_W-1:0];
      acs_y_a1       <= {Y_W{1'b0}};
      acs_flags_a1   <= {FLAG_W{1'b0}};
      acs_restart_a1 <= 1'b1;
      acs_valid_a2   <= 1'b0;
      acs_track_a2   <= SLOT_A2[SLOT_W-1:0];
      acs_y_a2       <= {Y_W{1'b0}};
      acs_flags_a2   <= {FLAG_W{1'b0}};
      acs_restart_a2 <= 1'b1;
      acs_valid_a3   <= 1'b0;
      acs_track_a3   <= SLOT_A3[SLOT_W-1:0];
      acs_y_a3       <= {Y_W{1'b0}};
      acs_flags_a3   <= {FLAG_W{1'b0}};
      acs_restart_a3 <= 1'b1;
    end else begin
      acs_valid_a1   <= bmu_valid;
      acs_track_a1   <= bmu_track;
      acs_y_a1       <= bmu_y;
      acs_flags_a1   <= bmu_flags;
      acs_restart_a1 <= bmu_restart;
      acs_valid_a2   <= acs_valid_a1;
      acs_track_a2   <= acs_track_a1;
      acs_y_a2       <= acs_y_a1;
      acs_flags_a2   <= acs_flags_a1;
      acs_restart_a2 <= acs_restart_a1;
      acs_valid_a3   <= acs_valid_a2;
      acs_track_a3   <= acs_track_a2;
      acs_y_a3       <= acs_y_a2;
      acs_flags_a3   <= acs_flags_a2;
      acs_restart_a3 <= acs_restart_a2;
    end
  end

  // a1: decisions, and the candidate differences as saturated deltas
  wire [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta_new;

  generate
    for (st = 0; st < SOVA_STATES; st = st + 1) begin : g_delta
      // A negative difference is inverted rather than negated. The missing
      // one reaches the shifted value only where every bit shifted out is
      // zero, so it is added to the four kept bits alone.
      wire [PM_W-1:0] diff = acs_diff_new[st*PM_W+:PM_W];
      wire negative = diff[PM_W-1];
      wire [PM_W-1:0] ones = negative ? ~diff : diff;
      wire [PM_W-1:0] shifted = ones >> bmu_delta_shift;
      wire [PM_W-1:0] low_mask = ~({PM_W{1'b1}} << bmu_delta_shift);
      wire carry = negative && ~|(diff & low_mask);
      wire [SOVA_DELTA_W:0] rounded = {1'b0, shifted[SOVA_DELTA_W-1:0]} +
          {{SOVA_DELTA_W{1'b0}}, carry};

      assign acs_delta_new[st*SOVA_DELTA_W+:SOVA_DELTA_W] =
          (|shifted[PM_W-1:SOVA_DELTA_W] || rounded[SOVA_DELTA_W]) ? DELTA_MAX :
          rounded[SOVA_DELTA_W-1:0];
    end
  endgenerate

  reg [SOVA_STATES-1:0] acs_dec_a1;
  reg [SOVA_STATES-1:0] acs_dec_a2;
  reg [SOVA_STATES-1:0] acs_dec_a3;
  reg [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta_a1;
  reg [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta_a2;
  reg [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta_a3;

  always @(posedge clk) begin
    acs_dec_a1   <= acs_dec_new;
    acs_dec_a2   <= acs_dec_a1;
    acs_dec_a3   <= acs_dec_a2;
    acs_delta_a1 <= acs_delta_new;
    acs_delta_a2 <= acs_delta_a1;
    acs_delta_a3 <= acs_delta_a2;
  end

  // a2: best of each group of four states. A higher state wins only when
  // its metric is strictly smaller, so ties go to the lowest state.
  wire [NUM_QUAD*PM_W-1:0] acs_quad_pm;
  wire [   NUM_QUAD*2-1:0] acs_quad_idx;
  reg  [NUM_QUAD*PM_W-1:0] acs_quad_pm_a2;
  reg  [   NUM_QUAD*2-1:0] acs_quad_idx_a2;

  generate
    for (quad = 0; quad < NUM_QUAD; quad = quad + 1) begin : g_quad
      wire [PM_W-1:0] pm0 = acs_pm_a1[(4*quad)*PM_W+:PM_W];
      wire [PM_W-1:0] pm1 = acs_pm_a1[(4*quad+1)*PM_W+:PM_W];
      wire [PM_W-1:0] pm2 = acs_pm_a1[(4*quad+2)*PM_W+:PM_W];
      wire [PM_W-1:0] pm3 = acs_pm_a1[(4*quad+3)*PM_W+:PM_W];
      wire [PM_W-1:0] lo_diff = pm1 - pm0;
      wire [PM_W-1:0] hi_diff = pm3 - pm2;
      wire [PM_W-1:0] lo_pm = lo_diff[PM_W-1] ? pm1 : pm0;
      wire [PM_W-1:0] hi_pm = hi_diff[PM_W-1] ? pm3 : pm2;
      wire [PM_W-1:0] top_diff = hi_pm - lo_pm;
      wire            take_hi = top_diff[PM_W-1];

      assign acs_quad_pm[quad*PM_W+:PM_W] = take_hi ? hi_pm : lo_pm;
      assign acs_quad_idx[quad*2+:2] = take_hi ? {1'b1, hi_diff[PM_W-1]} : {1'b0, lo_diff[PM_W-1]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_quad_pm_a2  <= {(NUM_QUAD * PM_W) {1'b0}};
      acs_quad_idx_a2 <= {(NUM_QUAD * 2) {1'b0}};
    end else begin
      acs_quad_pm_a2  <= acs_quad_pm;
      acs_quad_idx_a2 <= acs_quad_idx;
    end
  end

  // a3: best of the four groups
  wire [PM_W-1:0] acs_q0_pm = acs_quad_pm_a2[0*PM_W+:PM_W];
  wire [PM_W-1:0] acs_q1_pm = acs_quad_pm_a2[1*PM_W+:PM_W];
  wire [PM_W-1:0] acs_q2_pm = acs_quad_pm_a2[2*PM_W+:PM_W];
  wire [PM_W-1:0] acs_q3_pm = acs_quad_pm_a2[3*PM_W+:PM_W];
  wire [PM_W-1:0] acs_half_lo_diff = acs_q1_pm - acs_q0_pm;
  wire [PM_W-1:0] acs_half_hi_diff = acs_q3_pm - acs_q2_pm;
  wire acs_half_lo_take = acs_half_lo_diff[PM_W-1];
  wire acs_half_hi_take = acs_half_hi_diff[PM_W-1];
  wire [PM_W-1:0] acs_half_lo_pm = acs_half_lo_take ? acs_q1_pm : acs_q0_pm;
  wire [PM_W-1:0] acs_half_hi_pm = acs_half_hi_take ? acs_q3_pm : acs_q2_pm;
  wire [SOVA_STATE_W-2:0] acs_half_lo_idx = acs_half_lo_take ? {1'b1, acs_quad_idx_a2[2+:2]} :
      {1'b0, acs_quad_idx_a2[0+:2]};
  wire [SOVA_STATE_W-2:0] acs_half_hi_idx = acs_half_hi_take ? {1'b1, acs_quad_idx_a2[6+:2]} :
      {1'b0, acs_quad_idx_a2[4+:2]};
  wire [PM_W-1:0] acs_top_diff = acs_half_hi_pm - acs_half_lo_pm;
  wire acs_top_take = acs_top_diff[PM_W-1];
  reg [SOVA_STATE_W-1:0] acs_best_a3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acs_best_a3 <= {SOVA_STATE_W{1'b0}};
    else acs_best_a3 <= acs_top_take ? {1'b1, acs_half_hi_idx} : {1'b0, acs_half_lo_idx};
  end

  assign acs_valid = acs_valid_a3;
  assign acs_track = acs_track_a3;
  assign acs_dec = acs_dec_a3;
  assign acs_delta = acs_delta_a3;
  assign acs_y = acs_y_a3;
  assign acs_flags = acs_flags_a3;
  assign acs_best = acs_best_a3;
  assign acs_restart = acs_restart_a3;

endmodule

// Branch metrics of the noise-predictive detector, one step per cycle.
// A step filters its sample with the two predictor taps of all 16 contexts,
// subtracts the 32 branch constants, squares the saturated errors and weights
// them with the context's mantissa and shift. The sample history and the
// parameter store are rings aligned with the stages that read them, so a
// step only ever meets its own track's state.
module rft_sova_bmu #(
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer IN_STAGE = 13
) (
    clk,
    rst_n,
    eq_valid,
    eq_track,
    eq_y,
    eq_flags,
    lregs_trk_ctrl,
    lregs_det_cfg,
    lregs_det_target,
    pstore_pred_s0,
    pstore_tb_s1,
    pstore_weight_s2,
    pstore_add_s3,
    bmu_valid,
    bmu_track,
    bmu_metric,
    bmu_y,
    bmu_flags,
    bmu_restart,
    bmu_delta_shift
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // metric widths
  localparam integer PRED_FRAC = 6;
  localparam integer PROD_W = 2 * PRED_W;
  localparam integer YSUM_W = 17;
  localparam integer YC_W = 11;
  localparam integer DIFF_W = 12;
  localparam integer MAG_W = 7;
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer WSQ_W = SQ_W + WMANT_W;
  localparam integer ADDSUM_W = SOVA_BM_W + 1;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer HIST_W = 2 * Y_W;
  localparam integer NUM_EUCLID = 8;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam [SOVA_BM_W-1:0] BM_MAX = {SOVA_BM_W{1'b1}};
  localparam signed [YSUM_W-1:0] Y_ROUND = 1 <<< (PRED_FRAC - 1);

  // slot of every stage in the first cycle after reset
  localparam integer SLOT_S0 = (FRAME_LEN - (IN_STAGE + 1) % FRAME_LEN) % FRAME_LEN;
  localparam integer SLOT_S1 = (SLOT_S0 + FRAME_LEN - 1) % FRAME_LEN;
  localparam integer SLOT_S2 = (SLOT_S1 + FRAME_LEN - 1) % FRAME_LEN;
  localparam integer SLOT_S3 = (SLOT_S2 + FRAME_LEN - 1) % FRAME_LEN;
  localparam integer SLOT_S4 = (SLOT_S3 + FRAME_LEN - 1) % FRAME_LEN;

  // DET_CFG and DET_TARGET fields
  localparam integer F_CFG_DELTA_SHIFT = 0;
  localparam integer F_CFG_EUCLID_WEIGHT = 4;
  localparam integer F_TGT_T0 = 0;
  localparam integer F_TGT_T1 = 8;
  localparam integer F_TGT_T2 = 16;
  localparam integer TARGET_W = 3 * TGT_W;

  localparam integer PRED_PAIR_W = 2 * PRED_W;

  input wire clk;
  input wire rst_n;

  // equalized samples
  input wire eq_valid;
  input wire [SLOT_W-1:0] eq_track;
  input wire [Y_W-1:0] eq_y;
  input wire [FLAG_W-1:0] eq_flags;

  // per-track registers, only their low fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_det_cfg;
  input wire [TPL*REG_W-1:0] lregs_det_target;
  /* verilator lint_on UNUSEDSIGNAL */

  // parameter store, each field at the stage that reads it
  input wire [NUM_CTX*PRED_PAIR_W-1:0] pstore_pred_s0;
  input wire [NUM_BRANCH*TB_W-1:0] pstore_tb_s1;
  input wire [NUM_CTX*WEIGHT_W-1:0] pstore_weight_s2;
  input wire [NUM_CTX*ADD_W-1:0] pstore_add_s3;

  // branch metrics
  output wire bmu_valid;
  output wire [SLOT_W-1:0] bmu_track;
  output wire [NUM_BRANCH*SOVA_BM_W-1:0] bmu_metric;
  output wire [Y_W-1:0] bmu_y;
  output wire [FLAG_W-1:0] bmu_flags;
  output wire bmu_restart;
  output wire [SOVA_DSHIFT_W-1:0] bmu_delta_shift;

  integer trk;
  genvar ctx;
  genvar br;
  genvar pat;

  // register fields of the input slot
  reg                     bmu_enable_in;
  reg                     bmu_euclid_in;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_in;
  reg [     WEIGHT_W-1:0] bmu_eweight_in;
  reg [     TARGET_W-1:0] bmu_target_in;
  reg                     bmu_idle_in;
  reg [          TPL-1:0] bmu_idle;

  always @* begin
    bmu_enable_in  = 1'b0;
    bmu_euclid_in  = 1'b0;
    bmu_dshift_in  = {SOVA_DSHIFT_W{1'b0}};
    bmu_eweight_in = {WEIGHT_W{1'b0}};
    bmu_target_in  = {TARGET_W{1'b0}};
    bmu_idle_in    = 1'b0;
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (eq_track == trk[SLOT_W-1:0]) begin
        bmu_enable_in  = lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE];
        bmu_euclid_in  = lregs_trk_ctrl[trk*REG_W+F_CTRL_EUCLID];
        bmu_dshift_in  = lregs_det_cfg[trk*REG_W+F_CFG_DELTA_SHIFT+:SOVA_DSHIFT_W];
        bmu_eweight_in = lregs_det_cfg[trk*REG_W+F_CFG_EUCLID_WEIGHT+:WEIGHT_W];
        bmu_target_in  = lregs_det_target[trk*REG_W+:TARGET_W];
        bmu_idle_in    = bmu_idle[trk];
      end
    end
  end

  // restart when ENABLE was low since the slot's previous pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_idle <= {TPL{1'b1}};
    end else begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        if (eq_track == trk[SLOT_W-1:0]) bmu_idle[trk] <= 1'b0;
        else if (!lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE]) bmu_idle[trk] <= 1'b1;
      end
    end
  end

  // s0: input word and sampled fields
  reg                     bmu_valid_s0;
  reg [       SLOT_W-1:0] bmu_track_s0;
  reg [          Y_W-1:0] bmu_y_s0;
  reg [       FLAG_W-1:0] bmu_flags_s0;
  reg                     bmu_restart_s0;
  reg                     bmu_euclid_s0;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_s0;
  reg [     WEIGHT_W-1:0] bmu_eweight_s0;
  reg [     TARGET_W-1:0] bmu_target_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_valid_s0   <= 1'b0;
      bmu_track_s0   <= SLOT_S0[SLOT_W-1:0];
      bmu_y_s0       <= {Y_W{1'b0}};
      bmu_flags_s0   <= {FLAG_W{1'b0}};
      bmu_restart_s0 <= 1'b1;
      bmu_euclid_s0  <= 1'b0;
      bmu_dshift_s0  <= {SOVA_DSHIFT_W{1'b0}};
      bmu_eweight_s0 <= {WEIGHT_W{1'b0}};
      bmu_target_s0  <= {TARGET_W{1'b0}};
    end else begin
      bmu_valid_s0   <= eq_valid && bmu_enable_in;
      bmu_track_s0   <= eq_track;
      bmu_y_s0       <= eq_y;
      bmu_flags_s0   <= eq_flags;
      bmu_restart_s0 <= bmu_idle_in || !bmu_enable_in;
      bmu_euclid_s0  <= bmu_euclid_in;
      bmu_dshift_s0  <= bmu_dshift_in;
      bmu_eweight_s0 <= bmu_eweight_in;
      bmu_target_s0  <= bmu_target_in;
    end
  end

  // sample history ring, entry q0 belongs to the word in s0
  reg  [HIST_W-1:0] bmu_hist_q0;
  reg  [HIST_W-1:0] bmu_hist_q1;
  reg  [HIST_W-1:0] bmu_hist_q2;
  reg  [HIST_W-1:0] bmu_hist_q3;
  wire [   Y_W-1:0] bmu_y1_s0;
  wire [   Y_W-1:0] bmu_y2_s0;

  assign bmu_y1_s0 = bmu_restart_s0 ? {Y_W{1'b0}} : bmu_hist_q0[Y_W-1:0];
  assign bmu_y2_s0 = bmu_restart_s0 ? {Y_W{1'b0}} : bmu_hist_q0[HIST_W-1:Y_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_hist_q0 <= {HIST_W{1'b0}};
      bmu_hist_q1 <= {HIST_W{1'b0}};
      bmu_hist_q2 <= {HIST_W{1'b0}};
      bmu_hist_q3 <= {HIST_W{1'b0}};
    end else begin
      bmu_hist_q1 <= bmu_valid_s0 ? {bmu_y1_s0, bmu_y_s0} : {bmu_y2_s0, bmu_y1_s0};
      bmu_hist_q2 <= bmu_hist_q1;
      bmu_hist_q3 <= bmu_hist_q2;
      bmu_hist_q0 <= bmu_hist_q3;
    end
  end

  // s1: filtered samples of the 16 contexts
  wire [NUM_CTX*YC_W-1:0] bmu_yc_s1;

  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_filter
      wire signed [PRED_W-1:0] p1 = bmu_euclid_s0 ? {PRED_W{1'b0}} :
          pstore_pred_s0[ctx*2*PRED_W+:PRED_W];
      wire signed [PRED_W-1:0] p2 = bmu_euclid_s0 ? {PRED_W{1'b0}} :
          pstore_pred_s0[ctx*2*PRED_W+PRED_W+:PRED_W];
      wire signed [PROD_W-1:0] prod1 = p1 * $signed(bmu_y1_s0);
      wire signed [PROD_W-1:0] prod2 = p2 * $signed(bmu_y2_s0);
      // The fraction bits below Y_c only carry the rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [YSUM_W-1:0] ysum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ysum = {{(YSUM_W - Y_W - PRED_FRAC) {bmu_y_s0[Y_W-1]}}, bmu_y_s0, {PRED_FRAC{1'b0}}} -
          {{(YSUM_W - PROD_W) {prod1[PROD_W-1]}}, prod1} -
          {{(YSUM_W - PROD_W) {prod2[PROD_W-1]}}, prod2} + Y_ROUND;

      reg [YC_W-1:0] bmu_ctx_yc_s1;

      always @(posedge clk) begin
        bmu_ctx_yc_s1 <= ysum[PRED_FRAC+:YC_W];
      end

      assign bmu_yc_s1[ctx*YC_W+:YC_W] = bmu_ctx_yc_s1;
    end
  endgenerate

  // s1: Euclidean branch constants of the three newest bits. A pattern and
  // its complement have opposite constants, so only those with a_k = +1 are
  // summed and registered.
  wire signed [TB_W-1:0] bmu_t0_s0 = {
    {(TB_W - TGT_W) {bmu_target_s0[F_TGT_T0+TGT_W-1]}}, bmu_target_s0[F_TGT_T0+:TGT_W]
  };
  wire signed [TB_W-1:0] bmu_t1_s0 = {
    {(TB_W - TGT_W) {bmu_target_s0[F_TGT_T1+TGT_W-1]}}, bmu_target_s0[F_TGT_T1+:TGT_W]
  };
  wire signed [TB_W-1:0] bmu_t2_s0 = {
    {(TB_W - TGT_W) {bmu_target_s0[F_TGT_T2+TGT_W-1]}}, bmu_target_s0[F_TGT_T2+:TGT_W]
  };
  wire [NUM_EUCLID*TB_W-1:0] bmu_euclid_tb_s1;

  generate
    for (pat = NUM_EUCLID / 2; pat < NUM_EUCLID; pat = pat + 1) begin : g_euclid
      wire signed [TB_W-1:0] ideal = bmu_t0_s0 + (pat[1] ? bmu_t1_s0 : -bmu_t1_s0) +
          (pat[0] ? bmu_t2_s0 : -bmu_t2_s0);

      reg signed [TB_W-1:0] bmu_pat_tb_s1;

      always @(posedge clk) begin
        bmu_pat_tb_s1 <= ideal;
      end

      assign bmu_euclid_tb_s1[pat*TB_W+:TB_W] = bmu_pat_tb_s1;
      assign bmu_euclid_tb_s1[(NUM_EUCLID-1-pat)*TB_W+:TB_W] = -bmu_pat_tb_s1;
    end
  endgenerate

  // s1 to s4: control word
  reg                     bmu_valid_s1;
  reg [       SLOT_W-1:0] bmu_track_s1;
  reg [          Y_W-1:0] bmu_y_s1;
  reg [       FLAG_W-1:0] bmu_flags_s1;
  reg                     bmu_restart_s1;
  reg                     bmu_euclid_s1;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_s1;
  reg [     WEIGHT_W-1:0] bmu_eweight_s1;
  reg                     bmu_valid_s2;
  reg [       SLOT_W-1:0] bmu_track_s2;
  reg [          Y_W-1:0] bmu_y_s2;
  reg [       FLAG_W-1:0] bmu_flags_s2;
  reg                     bmu_restart_s2;
  reg                     bmu_euclid_s2;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_s2;
  reg [     WEIGHT_W-1:0] bmu_eweight_s2;
  reg                     bmu_valid_s3;
  reg [       SLOT_W-1:0] bmu_track_s3;
  reg [          Y_W-1:0] bmu_y_s3;
  reg [       FLAG_W-1:0] bmu_flags_s3;
  reg                     bmu_restart_s3;
  reg                     bmu_euclid_s3;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_s3;
  reg                     bmu_valid_s4;
  reg [       SLOT_W-1:0] bmu_track_s4;
  reg [          Y_W-1:0] bmu_y_s4;
  reg [       FLAG_W-1:0] bmu_flags_s4;
  reg                     bmu_restart_s4;
  reg [SOVA_DSHIFT_W-1:0] bmu_dshift_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_valid_s1   <= 1'b0;
      bmu_track_s1   <= SLOT_S1[SLOT_W-1:0];
      bmu_y_s1       <= {Y_W{1'b0}};
      bmu_flags_s1   <= {FLAG_W{1'b0}};
      bmu_restart_s1 <= 1'b1;
      bmu_euclid_s1  <= 1'b0;
      bmu_dshift_s1  <= {SOVA_DSHIFT_W{1'b0}};
      bmu_eweight_s1 <= {WEIGHT_W{1'b0}};
      bmu_valid_s2   <= 1'b0;
      bmu_track_s2   <= SLOT_S2[SLOT_W-1:0];
      bmu_y_s2       <= {Y_W{1'b0}};
      bmu_flags_s2   <= {FLAG_W{1'b0}};
      bmu_restart_s2 <= 1'b1;
      bmu_euclid_s2  <= 1'b0;
      bmu_dshift_s2  <= {SOVA_DSHIFT_W{1'b0}};
      bmu_eweight_s2 <= {WEIGHT_W{1'b0}};
      bmu_valid_s3   <= 1'b0;
      bmu_track_s3   <= SLOT_S3[SLOT_W-1:0];
      bmu_y_s3       <= {Y_W{1'b0}};
      bmu_flags_s3   <= {FLAG_W{1'b0}};
      bmu_restart_s3 <= 1'b1;
      bmu_euclid_s3  <= 1'b0;
      bmu_dshift_s3  <= {SOVA_DSHIFT_W{1'b0}};
      bmu_valid_s4   <= 1'b0;
      bmu_track_s4   <= SLOT_S4[SLOT_W-1:0];
      bmu_y_s4       <= {Y_W{1'b0}};
      bmu_flags_s4   <= {FLAG_W{1'b0}};
      bmu_restart_s4 <= 1'b1;
      bmu_dshift_s4  <= {SOVA_DSHIFT_W{1'b0}};
    end else begin
      bmu_valid_s1   <= bmu_valid_s0;
      bmu_track_s1   <= bmu_track_s0;
      bmu_y_s1       <= bmu_y_s0;
      bmu_flags_s1   <= bmu_flags_s0;
      bmu_restart_s1 <= bmu_restart_s0;
      bmu_euclid_s1  <= bmu_euclid_s0;
      bmu_dshift_s1  <= bmu_dshift_s0;
      bmu_eweight_s1 <= bmu_eweight_s0;
      bmu_valid_s2   <= bmu_valid_s1;
      bmu_track_s2   <= bmu_track_s1;
      bmu_y_s2       <= bmu_y_s1;
      bmu_flags_s2   <= bmu_flags_s1;
      bmu_restart_s2 <= bmu_restart_s1;
      bmu_euclid_s2  <= bmu_euclid_s1;
      bmu_dshift_s2  <= bmu_dshift_s1;
      bmu_eweight_s2 <= bmu_eweight_s1;
      bmu_valid_s3   <= bmu_valid_s2;
      bmu_track_s3   <= bmu_track_s2;
      bmu_y_s3       <= bmu_y_s2;
      bmu_flags_s3   <= bmu_flags_s2;
      bmu_restart_s3 <= bmu_restart_s2;
      bmu_euclid_s3  <= bmu_euclid_s2;
      bmu_dshift_s3  <= bmu_dshift_s2;
      bmu_valid_s4   <= bmu_valid_s3;
      bmu_track_s4   <= bmu_track_s3;
      bmu_y_s4       <= bmu_y_s3;
      bmu_flags_s4   <= bmu_flags_s3;
      bmu_restart_s4 <= bmu_restart_s3;
      bmu_dshift_s4  <= bmu_dshift_s3;
    end
  end

  // s2 to s4: error magnitude, square and weighted metric per branch
  wire [NUM_BRANCH*SOVA_BM_W-1:0] bmu_metric_s4;

  generate
    for (br = 0; br < NUM_BRANCH; br = br + 1) begin : g_branch
      localparam integer CTX = br / 2;
      localparam integer PAT = br / 4;
      localparam integer ERR_W = MAG_W + 1;
      localparam signed [DIFF_W-1:0] DIFF_MAX = {{(DIFF_W - MAG_W) {1'b0}}, MAG_MAX};
      localparam signed [ERR_W-1:0] ERR_MAX = {1'b0, MAG_MAX};
      localparam integer WSQ_SAT_SHIFT_MAX = WSQ_W - SOVA_BM_W - 1;
      localparam [WSQ_W-1:0] WSQ_LIMIT = 1 << SOVA_BM_W;

      // s2: Y_c - T_b saturated to the error range
      wire signed [YC_W-1:0] yc = bmu_yc_s1[CTX*YC_W+:YC_W];
      wire signed [  TB_W-1:0] tb = bmu_euclid_s1 ? bmu_euclid_tb_s1[PAT*TB_W+:TB_W] :
          pstore_tb_s1[br*TB_W+:TB_W];
      wire signed [DIFF_W-1:0] diff = {{(DIFF_W - YC_W) {yc[YC_W-1]}}, yc} -
          {{(DIFF_W - TB_W) {tb[TB_W-1]}}, tb};
      wire signed [ERR_W-1:0] err = (diff > DIFF_MAX) ? ERR_MAX : (diff < -DIFF_MAX) ? -ERR_MAX :
          diff[ERR_W-1:0];

      reg signed [ERR_W-1:0] bmu_br_err_s2;

      always @(posedge clk) begin
        bmu_br_err_s2 <= err;
      end

      // s3: weighted square, shifted and saturated
      wire [WEIGHT_W-1:0] weight = bmu_euclid_s2 ? bmu_eweight_s2 :
          pstore_weight_s2[CTX*WEIGHT_W+:WEIGHT_W];
      wire [WMANT_W-1:0] wmant = weight[WMANT_W-1:0];
      wire [WSHIFT_W-1:0] wshift = weight[WMANT_W+:WSHIFT_W];
      wire signed [SQ_W-1:0] err_wide = {{(SQ_W - ERR_W) {bmu_br_err_s2[ERR_W-1]}}, bmu_br_err_s2};
      wire [SQ_W-1:0] sq = err_wide * err_wide;
      wire [WSQ_W-1:0] wsq = {{(WSQ_W - WMANT_W) {1'b0}}, wmant} * {{(WSQ_W - SQ_W) {1'b0}}, sq};
      // Bits above BM_W only matter through the compare below.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WSQ_W-1:0] wsq_shifted = wsq >> wshift;
      /* verilator lint_on UNUSEDSIGNAL */

      // The quotient saturates once the product reaches 2^(BM_W+S). A
      // product stays below 2^18, so only shifts up to 5 can saturate, and
      // the compare is cheaper than testing the shifted-out bits.
      wire [WSQ_W-1:0] wsq_limit = WSQ_LIMIT << wshift;
      wire wsq_saturated = (wshift <= WSQ_SAT_SHIFT_MAX[WSHIFT_W-1:0]) && (wsq >= wsq_limit);

      reg [SOVA_BM_W-1:0] bmu_br_wsq_s3;

      always @(posedge clk) begin
        bmu_br_wsq_s3 <= wsq_saturated ? BM_MAX : wsq_shifted[SOVA_BM_W-1:0];
      end

      // s4: additive term, saturation
      wire [ADD_W-1:0] addterm = bmu_euclid_s3 ? {ADD_W{1'b0}} : pstore_add_s3[CTX*ADD_W+:ADD_W];
      wire [ADDSUM_W-1:0] sum = {1'b0, bmu_br_wsq_s3} + {{(ADDSUM_W - ADD_W) {1'b0}}, addterm};

      reg [SOVA_BM_W-1:0] bmu_br_metric_s4;

      always @(posedge clk) begin
        bmu_br_metric_s4 <= sum[SOVA_BM_W] ? BM_MAX : sum[SOVA_BM_W-1:0];
      end

      assign bmu_metric_s4[br*SOVA_BM_W+:SOVA_BM_W] = bmu_br_metric_s4;
    end
  endgenerate

  assign bmu_valid = bmu_valid_s4;
  assign bmu_track = bmu_track_s4;
  assign bmu_metric = bmu_metric_s4;
  assign bmu_y = bmu_y_s4;
  assign bmu_flags = bmu_flags_s4;
  assign bmu_restart = bmu_restart_s4;
  assign bmu_delta_shift = bmu_dshift_s4;

endmodule

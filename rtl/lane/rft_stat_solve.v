// Shared solver of the statistics engine. A job enters in its track's turn
// and writes one context of the parameter store 24 cycles later, in the same
// slot. Jobs start 5, 5, 5 and 1 cycles apart, so stages s, s+4, s+8 and s+12
// of different jobs never meet, and each 16x16 multiplier serves one residue
// of the stage number modulo 4.
module rft_stat_solve #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    job_valid,
    job_track,
    job_refresh,
    job_ctx,
    job_moments,
    stat_delta,
    stat_commit_target,
    stat_commit_flip,
    lregs_ctx_reset,
    pstore_stat_p1,
    pstore_stat_p2,
    pstore_stat_add,
    pstore_stat_weight,
    pstore_stat_tb0,
    pstore_stat_tb1,
    stat_rd_ctx,
    stat_ps_we,
    stat_ps_track,
    stat_ps_ctx,
    stat_ps_p1,
    stat_ps_p2,
    stat_ps_add,
    stat_ps_weight,
    stat_ps_tb0,
    stat_ps_tb1,
    stat_singular,
    stat_singular_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer CTX_IDX_W = 4;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer TGT3_W = 3 * TGT_W;
  localparam integer TGT_DELTA_W = TGT_W + 1;

  // moments word
  localparam integer MEAN_W = 16;
  localparam integer SQ_W = 23;
  localparam integer MOM_W = 3 * MEAN_W + 6 * SQ_W;
  localparam integer F_M0 = 0;
  localparam integer F_M1 = MEAN_W;
  localparam integer F_M2 = 2 * MEAN_W;
  localparam integer F_S00 = 3 * MEAN_W;
  localparam integer F_S01 = F_S00 + SQ_W;
  localparam integer F_S02 = F_S01 + SQ_W;
  localparam integer F_S11 = F_S02 + SQ_W;
  localparam integer F_S12 = F_S11 + SQ_W;
  localparam integer F_S22 = F_S12 + SQ_W;

  // solver widths
  localparam integer OP_W = 14;
  localparam integer MUL_W = 16;
  localparam integer PROD_W = 2 * MUL_W;
  localparam integer COV_W = 29;
  localparam integer SCALE_W = 6;
  localparam signed [SCALE_W-1:0] VAR_SCALE = 6'sd4;
  localparam integer LIMIT_W = 15;
  localparam integer EXP_W = 5;
  localparam integer RECIP_W = 8;
  localparam integer VAR_W = 28;
  localparam integer SMALL_W = 17;
  localparam integer TAPHI_W = 15;
  localparam integer TAPHI_FRAC = 9;
  localparam integer VAR_FRAC = 10;
  localparam integer SPROD_W = TAPHI_W + SMALL_W;
  localparam integer SUM_W = 32;
  localparam integer SVAL_W = 11;
  localparam integer MANT_W = 5;
  localparam integer LN_EXP_W = 12;
  localparam integer LN_MANT_W = 7;
  localparam integer LN_SUM_W = LN_EXP_W + 1;
  localparam [LN_SUM_W-1:0] LN_ROUND = 4;
  localparam [LN_SUM_W-4:0] ADD_MAX = 255;
  localparam [EXP_W-1:0] DIAG_OFFSET = 5'd12;
  localparam [EXP_W-1:0] NORM_MSB = 5'd12;
  localparam [EXP_W-1:0] RECIP_MSB = 5'd8;
  localparam [EXP_W-1:0] MANT_MSB = 5'd5;
  localparam [EXP_W-1:0] WEIGHT_EXP = 5'd8;
  localparam [EXP_W-1:0] ADD_EXP = 5'd4;
  localparam [EXP_W-1:0] WSHIFT_MAX = 5'd15;
  localparam integer TB_FRAC = 12;
  localparam integer LAST = 24;
  localparam integer CTL_W = SLOT_W + CTX_IDX_W + 1;
  localparam integer TARGET_STAGE = 17;
  localparam integer ROUND_W = MEAN_W - 2;
  // products of two normalized operands, and a tap before rounding
  localparam integer EQ_W = 2 * OP_W - 1;
  localparam integer RAW_W = OP_W + RECIP_W;
  localparam integer KEEP_W = 3 * ROUND_W + OP_W + 3 * SCALE_W;
  // a raw tap times 4, shifted right by 14 - delta
  localparam integer TAP_WIDE_W = RAW_W + 2;
  localparam signed [SCALE_W-1:0] TAP_SHIFT = 6'sd14;

  localparam signed [OP_W-1:0] OP_MAX = 14'sd8191;
  localparam signed [OP_W-1:0] OP_MIN = -14'sd8191;
  localparam signed [PRED_W-1:0] PRED_MAX = 8'sd127;
  localparam signed [PRED_W-1:0] PRED_MIN = -8'sd128;
  localparam signed [TB_W-1:0] TB_MAX = 10'sd511;
  localparam signed [TB_W-1:0] TB_MIN = -10'sd512;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  input wire [SLOT_W-1:0] job_track;
  input wire job_refresh;
  input wire [CTX_IDX_W-1:0] job_ctx;
  input wire [MOM_W-1:0] job_moments;
  input wire [TPL*2*TGT_DELTA_W-1:0] stat_delta;
  input wire [TPL*TGT3_W-1:0] stat_commit_target;
  input wire [TPL-1:0] stat_commit_flip;
  input wire [TPL-1:0] lregs_ctx_reset;
  input wire [PRED_W-1:0] pstore_stat_p1;
  input wire [PRED_W-1:0] pstore_stat_p2;
  input wire [ADD_W-1:0] pstore_stat_add;
  input wire [WEIGHT_W-1:0] pstore_stat_weight;
  input wire [TB_W-1:0] pstore_stat_tb0;
  input wire [TB_W-1:0] pstore_stat_tb1;
  output wire [CTX_IDX_W-1:0] stat_rd_ctx;
  output wire stat_ps_we;
  output wire [SLOT_W-1:0] stat_ps_track;
  output wire [CTX_IDX_W-1:0] stat_ps_ctx;
  output wire [PRED_W-1:0] stat_ps_p1;
  output wire [PRED_W-1:0] stat_ps_p2;
  output wire [ADD_W-1:0] stat_ps_add;
  output wire [WEIGHT_W-1:0] stat_ps_weight;
  output wire [TB_W-1:0] stat_ps_tb0;
  output wire [TB_W-1:0] stat_ps_tb1;
  output wire stat_singular;
  output wire [SLOT_W-1:0] stat_singular_track;

  integer stage;
  integer trk;
  integer ctl_stage;

  // Position of the leading one plus one, zero for zero
  function [EXP_W-1:0] bit_length;
    input [SUM_W-1:0] value;
    integer position;
    begin
      bit_length = {EXP_W{1'b0}};
      for (position = 0; position < SUM_W; position = position + 1) begin
        if (value[position]) bit_length = position[EXP_W-1:0] + 1'b1;
      end
    end
  endfunction

  function track_bit;
    input [TPL-1:0] vector;
    input [SLOT_W-1:0] track;
    integer index;
    begin
      track_bit = 1'b0;
      for (index = 0; index < TPL; index = index + 1) begin
        if (track == index[SLOT_W-1:0]) track_bit = vector[index];
      end
    end
  endfunction

  // a context reset of the track drops its jobs in flight
  function killed;
    input [SLOT_W-1:0] track;
    input [TPL-1:0] mask;
    integer index;
    begin
      killed = 1'b0;
      for (index = 0; index < TPL; index = index + 1) begin
        if (track == index[SLOT_W-1:0]) killed = mask[index];
      end
    end
  endfunction

  function signed [OP_W-1:0] clip_op;
    input signed [SUM_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - OP_W) {1'b0}}, OP_MAX})) clip_op = OP_MAX;
      else if (value < $signed({{(SUM_W - OP_W) {1'b1}}, OP_MIN})) clip_op = OP_MIN;
      else clip_op = value[OP_W-1:0];
    end
  endfunction

  // Round half up at 2^(13 - delta). The scaled system gives the tap times
  // 2^-delta, with delta the exponent of r_k less that of the tap's residual.
  // The shift comes first and the half is added after it, as
  // rnd(x, s) = floor((floor(x / 2^(s-1)) + 1) / 2), which keeps the adder short.
  function signed [TAP_WIDE_W-1:0] tap_rounded;
    input signed [RAW_W-1:0] raw;
    input [EXP_W-1:0] shift;
    reg signed [TAP_WIDE_W-1:0] value;
    reg signed [TAP_WIDE_W-1:0] sum;
    begin
      value = $signed({raw, 2'b00}) >>> shift;
      sum = value + {{(TAP_WIDE_W - 1) {1'b0}}, 1'b1};
      tap_rounded = sum >>> 1;
    end
  endfunction

  // clip to a predictor tap
  function signed [PRED_W-1:0] round_tap;
    input signed [TAP_WIDE_W-1:0] rounded;
    begin
      if (rounded > $signed({{(TAP_WIDE_W - PRED_W) {1'b0}}, PRED_MAX})) round_tap = PRED_MAX;
      else if (rounded < $signed({{(TAP_WIDE_W - PRED_W) {1'b1}}, PRED_MIN})) round_tap = PRED_MIN;
      else round_tap = rounded[PRED_W-1:0];
    end
  endfunction

  // the same tap in 1/1024 for the variance
  function signed [TAPHI_W-1:0] round_tap_hi;
    input signed [PROD_W-1:0] value;
    reg signed [PROD_W-1:0] rounded;
    begin
      rounded = (value + (1 <<< (TAPHI_FRAC - 1))) >>> TAPHI_FRAC;
      if (rounded > $signed({{(PROD_W - TAPHI_W + 1) {1'b0}}, {(TAPHI_W - 1) {1'b1}}}))
        round_tap_hi = {1'b0, {(TAPHI_W - 1) {1'b1}}};
      else if (rounded < $signed({{(PROD_W - TAPHI_W + 1) {1'b1}}, {(TAPHI_W - 1) {1'b0}}}))
        round_tap_hi = {1'b1, {(TAPHI_W - 1) {1'b0}}};
      else round_tap_hi = rounded[TAPHI_W-1:0];
    end
  endfunction

  function signed [TAPHI_W-1:0] widen_tap;
    input signed [PRED_W-1:0] value;
    begin
      widen_tap = {{(TAPHI_W - PRED_W) {value[PRED_W-1]}}, value};
    end
  endfunction

  function tap_outside;
    input signed [TAP_WIDE_W-1:0] rounded;
    begin
      tap_outside = (rounded > $signed({{(TAP_WIDE_W - PRED_W) {1'b0}}, PRED_MAX})) ||
          (rounded < $signed({{(TAP_WIDE_W - PRED_W) {1'b1}}, PRED_MIN}));
    end
  endfunction

  // exponent a with C >> 2a in 2^11 to 2^13, from the bit length of C
  function signed [SCALE_W-1:0] half_exponent;
    input [EXP_W-1:0] length;
    reg signed [SCALE_W-1:0] excess;
    begin
      excess = $signed({1'b0, length}) - $signed({1'b0, DIAG_OFFSET});
      half_exponent = excess >>> 1;
    end
  endfunction

  // round half up at 2^12, then clip to a branch constant
  function signed [TB_W-1:0] round_tb;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] rounded;
    begin
      rounded = (value + (1 <<< (TB_FRAC - 1))) >>> TB_FRAC;
      if (rounded > $signed({{(SUM_W - TB_W) {1'b0}}, TB_MAX})) round_tb = TB_MAX;
      else if (rounded < $signed({{(SUM_W - TB_W) {1'b1}}, TB_MIN})) round_tb = TB_MIN;
      else round_tb = rounded[TB_W-1:0];
    end
  endfunction

  // covariance in 1/4096 from a second moment and the product of two means
  function signed [COV_W-1:0] covariance;
    input signed [SQ_W-1:0] moment;
    input signed [PROD_W-1:0] product;
    // the rounded product of two means fits the covariance
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = (product + 32'sd8) >>> 4;
      covariance = $signed({{(COV_W - SQ_W - 4) {moment[SQ_W-1]}}, moment, 4'd0}) -
          rounded[COV_W-1:0];
    end
  endfunction

  function signed [COV_W-1:0] non_negative;
    input signed [COV_W-1:0] value;
    begin
      non_negative = value[COV_W-1] ? {COV_W{1'b0}} : value;
    end
  endfunction

  function signed [OP_W-1:0] normalize_cov;
    input signed [COV_W-1:0] value;
    input signed [SCALE_W-1:0] scale;
    reg signed [SUM_W-1:0] wide;
    begin
      wide = {{(SUM_W - COV_W) {value[COV_W-1]}}, value};
      if (scale >= 0) normalize_cov = clip_op(wide >>> scale);
      else begin
        // Only a value that saturates anyway is limited before the left shift.
        if (wide > $signed({{(SUM_W - LIMIT_W) {1'b0}}, {LIMIT_W{1'b1}}}))
          wide = {{(SUM_W - LIMIT_W) {1'b0}}, {LIMIT_W{1'b1}}};
        if (wide < -$signed({{(SUM_W - LIMIT_W) {1'b0}}, {LIMIT_W{1'b1}}}))
          wide = -$signed({{(SUM_W - LIMIT_W) {1'b0}}, {LIMIT_W{1'b1}}});
        normalize_cov = clip_op(wide <<< (-scale));
      end
    end
  endfunction

  function signed [MUL_W-1:0] widen_op;
    input signed [OP_W-1:0] value;
    begin
      widen_op = {{(MUL_W - OP_W) {value[OP_W-1]}}, value};
    end
  endfunction

  // numerator scaled to the normalized determinant
  function signed [OP_W-1:0] normalize_num;
    input signed [SUM_W-1:0] value;
    input [EXP_W-1:0] exponent;
    begin
      if (exponent >= NORM_MSB) normalize_num = clip_op(value >>> (exponent - NORM_MSB));
      else normalize_num = clip_op(value <<< (NORM_MSB - exponent));
    end
  endfunction

  // control per stage: {refresh, context, track}
  reg  [            LAST:1] solve_vld;
  reg  [(LAST+1)*CTL_W-1:0] solve_ctl;
  wire [           TPL-1:0] solve_kill_mask = lregs_ctx_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_vld <= {LAST{1'b0}};
      solve_ctl <= {((LAST + 1) * CTL_W) {1'b0}};
    end else begin
      solve_vld[1] <= job_valid && !killed(job_track, solve_kill_mask);
      solve_ctl[CTL_W+:CTL_W] <= {job_refresh, job_ctx, job_track};
      for (ctl_stage = 1; ctl_stage < LAST; ctl_stage = ctl_stage + 1) begin
        solve_vld[ctl_stage+1] <= solve_vld[ctl_stage] && !killed(
            solve_ctl[ctl_stage*CTL_W+:SLOT_W], solve_kill_mask
        );
        solve_ctl[(ctl_stage+1)*CTL_W+:CTL_W] <= solve_ctl[ctl_stage*CTL_W+:CTL_W];
      end
    end
  end

  // stage fields
  wire [SLOT_W-1:0] solve_trk_s17 = solve_ctl[17*CTL_W+:SLOT_W];
  wire [CTX_IDX_W-1:0] solve_ctx_s16 = solve_ctl[16*CTL_W+SLOT_W+:CTX_IDX_W];
  wire [CTX_IDX_W-1:0] solve_ctx_s17 = solve_ctl[17*CTL_W+SLOT_W+:CTX_IDX_W];
  wire [CTX_IDX_W-1:0] solve_ctx_s20 = solve_ctl[20*CTL_W+SLOT_W+:CTX_IDX_W];
  wire solve_ref_s16 = solve_ctl[16*CTL_W+SLOT_W+CTX_IDX_W];
  wire solve_ref_s17 = solve_ctl[17*CTL_W+SLOT_W+CTX_IDX_W];
  wire solve_ref_s18 = solve_ctl[18*CTL_W+SLOT_W+CTX_IDX_W];
  wire solve_ref_s21 = solve_ctl[21*CTL_W+SLOT_W+CTX_IDX_W];
  wire solve_ref_s22 = solve_ctl[22*CTL_W+SLOT_W+CTX_IDX_W];

  // commit toggle of the job's track at its start
  reg [TARGET_STAGE:1] solve_flip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) solve_flip <= {TARGET_STAGE{1'b0}};
    else solve_flip <= {solve_flip[TARGET_STAGE-1:1], track_bit(stat_commit_flip, job_track)};
  end

  // pipeline data
  reg signed [MEAN_W-1:0] solve_mean0_s1, solve_mean1_s1, solve_mean2_s1;
  reg signed [SQ_W-1:0] solve_sq00_s1, solve_sq01_s1, solve_sq02_s1;
  reg signed [SQ_W-1:0] solve_sq11_s1, solve_sq12_s1, solve_sq22_s1;

  reg signed [MEAN_W-1:0] solve_m0_s2, solve_m1_s2, solve_m2_s2;
  reg signed [SQ_W-1:0] solve_sq00_s2, solve_sq01_s2, solve_sq02_s2;
  reg signed [SQ_W-1:0] solve_sq11_s2, solve_sq12_s2, solve_sq22_s2;

  // means and second moments ride along until their stage
  reg signed [MEAN_W-1:0] solve_m0_q[3:7];
  reg signed [MEAN_W-1:0] solve_m1_q[3:7];
  reg signed [MEAN_W-1:0] solve_m2_q[3:7];
  reg signed [SQ_W-1:0] solve_sq00_s3;
  reg signed [SQ_W-1:0] solve_sq11_s3, solve_sq11_s4;
  reg signed [SQ_W-1:0] solve_sq22_s3, solve_sq22_s4, solve_sq22_s5;
  reg signed [SQ_W-1:0] solve_sq01_s3, solve_sq01_s4, solve_sq01_s5, solve_sq01_s6;
  reg signed [SQ_W-1:0] solve_sq02_s3, solve_sq02_s4, solve_sq02_s5, solve_sq02_s6, solve_sq02_s7;
  reg signed [SQ_W-1:0] solve_sq12_s3, solve_sq12_s4, solve_sq12_s5, solve_sq12_s6, solve_sq12_s7;
  reg signed [SQ_W-1:0] solve_sq12_s8;

  reg signed [PROD_W-1:0] solve_p00_s3, solve_p11_s4, solve_p22_s5, solve_p01_s6, solve_p02_s7;
  reg signed [PROD_W-1:0] solve_p12_s8;
  reg signed [COV_W-1:0] solve_cov00_s4, solve_cov00_s5, solve_cov00_s6, solve_cov00_s7;
  reg signed [COV_W-1:0] solve_cov11_s5, solve_cov11_s6, solve_cov11_s7;
  reg signed [COV_W-1:0] solve_cov22_s6, solve_cov22_s7;
  reg signed [COV_W-1:0] solve_cov01_s7, solve_cov02_s8, solve_cov12_s9;
  reg signed [SCALE_W-1:0] solve_exp0_q[7:9];
  reg signed [SCALE_W-1:0] solve_exp1_q[7:9];
  reg signed [SCALE_W-1:0] solve_exp2_q[7:9];

  // normalized covariances
  reg signed [OP_W-1:0] solve_c00_s8;
  reg signed [OP_W-1:0] solve_c01_q[8:17];
  reg signed [OP_W-1:0] solve_c02_q[9:18];
  reg signed [OP_W-1:0] solve_c11_q[8:12];
  reg signed [OP_W-1:0] solve_c22_s8, solve_c22_s9;
  reg signed [OP_W-1:0] solve_c12_q[10:13];

  // normal equations
  reg signed [EQ_W-1:0] solve_qd1_s9, solve_qd1_s10, solve_qd1_s11;
  reg signed [EQ_W-1:0] solve_qn1a_s10, solve_qn1a_s11, solve_qn1a_s12;
  reg signed [EQ_W-1:0] solve_qd2_s11, solve_qn1b_s12, solve_qn2a_s13, solve_qn2a_s14;
  reg signed [EQ_W-1:0] solve_qn2b_s14;
  reg signed [EQ_W:0] solve_det_s12, solve_det_s13;
  reg signed [EQ_W:0] solve_num1_s13, solve_num1_s14, solve_num2_s15;
  reg [EXP_W-1:0] solve_exp_s13, solve_exp_s14, solve_exp_s15;
  reg [RECIP_W-1:0] solve_recip_s14, solve_recip_s15, solve_recip_s16;
  reg signed [OP_W-1:0] solve_num1n_s15, solve_num2n_s16;
  reg signed [RAW_W-1:0] solve_p1raw_s16, solve_p2raw_s17;
  reg solve_sing_q[12:24];
  reg solve_range1_s17;
  reg solve_range_s18;

  // taps, variance and branch constants
  reg signed [PRED_W-1:0] solve_tap1_q[17:24];
  reg signed [PRED_W-1:0] solve_tap2_q[18:24];
  reg signed [PRED_W-1:0] solve_tap2_ref_s17;
  reg signed [TAPHI_W-1:0] solve_tap1hi_s17;
  reg signed [TAPHI_W-1:0] solve_tap2hi_s18;
  reg signed [SPROD_W-1:0] solve_u1_s18, solve_u1_s19, solve_u2_s19;
  reg signed [SVAL_W-1:0] solve_sa_s18, solve_sb_s18, solve_sc_s18;
  reg signed [TGT_DELTA_W-1:0] solve_sd_s18;
  reg signed [SMALL_W-1:0] solve_x1_s19;
  reg signed [SMALL_W-1:0] solve_x2_s19, solve_x2_s20;
  reg signed [SMALL_W-1:0] solve_x3_s19, solve_x3_s20, solve_x3_s21, solve_x3_s22;
  reg signed [SUM_W-1:0] solve_base_s19, solve_base_s20, solve_base_s21;
  reg signed [SUM_W-1:0] solve_var_s20;
  reg [VAR_W-1:0] solve_var_s21;
  reg signed [SPROD_W-1:0] solve_w1_s20, solve_w1_s21, solve_w2_s21, solve_w3_s23;
  reg signed [TB_W-1:0] solve_tbold0_s21, solve_tbold1_s21;
  reg [ADD_W-1:0] solve_add_old_s21, solve_add_old_s22;
  reg [WEIGHT_W-1:0] solve_weight_old_s21, solve_weight_old_s22;
  reg signed [SUM_W-1:0] solve_wsum_s22, solve_b0_s22, solve_b1_s22;
  reg [ EXP_W-1:0] solve_vexp_s22;
  reg [MANT_W-1:0] solve_vmant_s22;
  reg signed [SUM_W-1:0] solve_z0_s23, solve_z1_s23;
  reg [ADD_W-1:0] solve_add_s23, solve_add_s24;
  reg [WEIGHT_W-1:0] solve_weight_s23, solve_weight_s24;
  reg signed [TB_W-1:0] solve_tb0_s24, solve_tb1_s24;

  // Shared 16x16 multipliers, one per stage residue. The selects are one-hot
  // because of the turn pattern, which the checker asserts.
  wire [3:0] solve_b0_sel = {solve_vld[16], solve_vld[12], solve_vld[8], solve_vld[4]};
  wire [2:0] solve_b1_sel = {solve_vld[13], solve_vld[9], solve_vld[5]};
  wire [2:0] solve_b2_sel = {solve_vld[10], solve_vld[6], solve_vld[2]};
  wire [3:0] solve_b3_sel = {solve_vld[15], solve_vld[11], solve_vld[7], solve_vld[3]};
  wire [1:0] solve_sa_sel = {solve_vld[19], solve_vld[17]};
  wire [2:0] solve_sb_sel = {solve_vld[22], solve_vld[20], solve_vld[18]};

  wire signed [MUL_W-1:0] solve_recip_op_s15 = {{(MUL_W - RECIP_W) {1'b0}}, solve_recip_s15};
  wire signed [MUL_W-1:0] solve_recip_op_s16 = {{(MUL_W - RECIP_W) {1'b0}}, solve_recip_s16};

  wire signed [MUL_W-1:0] solve_b0_a = ({MUL_W{solve_b0_sel[0]}} & solve_m2_q[4]) |
      ({MUL_W{solve_b0_sel[1]}} & widen_op(
      solve_c11_q[8]
  )) | ({MUL_W{solve_b0_sel[2]}} & widen_op(
      solve_c11_q[12]
  )) | ({MUL_W{solve_b0_sel[3]}} & widen_op(
      solve_num2n_s16
  ));
  wire signed [MUL_W-1:0] solve_b0_b = ({MUL_W{solve_b0_sel[0]}} & solve_m2_q[4]) |
      ({MUL_W{solve_b0_sel[1]}} & widen_op(
      solve_c22_s8
  )) | ({MUL_W{solve_b0_sel[2]}} & widen_op(
      solve_c02_q[12]
  )) | ({MUL_W{solve_b0_sel[3]}} & solve_recip_op_s16);
  wire signed [MUL_W-1:0] solve_b1_a = ({MUL_W{solve_b1_sel[0]}} & solve_m0_q[5]) |
      ({MUL_W{solve_b1_sel[1]}} & widen_op(
      solve_c22_s9
  )) | ({MUL_W{solve_b1_sel[2]}} & widen_op(
      solve_c12_q[13]
  ));
  wire signed [MUL_W-1:0] solve_b1_b = ({MUL_W{solve_b1_sel[0]}} & solve_m1_q[5]) |
      ({MUL_W{solve_b1_sel[1]}} & widen_op(
      solve_c01_q[9]
  )) | ({MUL_W{solve_b1_sel[2]}} & widen_op(
      solve_c01_q[13]
  ));
  wire signed [MUL_W-1:0] solve_b2_a = ({MUL_W{solve_b2_sel[0]}} & solve_m0_s2) |
      ({MUL_W{solve_b2_sel[1]}} & solve_m0_q[6]) |
      ({MUL_W{solve_b2_sel[2]}} & widen_op(
      solve_c12_q[10]
  ));
  wire signed [MUL_W-1:0] solve_b2_b = ({MUL_W{solve_b2_sel[0]}} & solve_m0_s2) |
      ({MUL_W{solve_b2_sel[1]}} & solve_m2_q[6]) |
      ({MUL_W{solve_b2_sel[2]}} & widen_op(
      solve_c12_q[10]
  ));
  wire signed [MUL_W-1:0] solve_b3_a = ({MUL_W{solve_b3_sel[0]}} & solve_m1_q[3]) |
      ({MUL_W{solve_b3_sel[1]}} & solve_m1_q[7]) |
      ({MUL_W{solve_b3_sel[2]}} & widen_op(
      solve_c12_q[11]
  )) | ({MUL_W{solve_b3_sel[3]}} & widen_op(
      solve_num1n_s15
  ));
  wire signed [MUL_W-1:0] solve_b3_b = ({MUL_W{solve_b3_sel[0]}} & solve_m1_q[3]) |
      ({MUL_W{solve_b3_sel[1]}} & solve_m2_q[7]) |
      ({MUL_W{solve_b3_sel[2]}} & widen_op(
      solve_c02_q[11]
  )) | ({MUL_W{solve_b3_sel[3]}} & solve_recip_op_s15);

  wire signed [PROD_W-1:0] solve_b0_p = solve_b0_a * solve_b0_b;
  wire signed [PROD_W-1:0] solve_b1_p = solve_b1_a * solve_b1_b;
  wire signed [PROD_W-1:0] solve_b2_p = solve_b2_a * solve_b2_b;
  wire signed [PROD_W-1:0] solve_b3_p = solve_b3_a * solve_b3_b;

  // Two tap multipliers, on stages 17 and 19 and on stages 18, 20 and 22
  wire signed [SMALL_W-1:0] solve_c01_wide = {
    {(SMALL_W - OP_W) {solve_c01_q[17][OP_W-1]}}, solve_c01_q[17]
  };
  wire signed [SMALL_W-1:0] solve_c02_wide = {
    {(SMALL_W - OP_W) {solve_c02_q[18][OP_W-1]}}, solve_c02_q[18]
  };
  wire signed [TAPHI_W-1:0] solve_sa_a = ({TAPHI_W{solve_sa_sel[0]}} & solve_tap1hi_s17) |
      ({TAPHI_W{solve_sa_sel[1]}} & widen_tap(
      solve_tap1_q[19]
  ));
  wire signed [SMALL_W-1:0] solve_sa_b = ({SMALL_W{solve_sa_sel[0]}} & solve_c01_wide) |
      ({SMALL_W{solve_sa_sel[1]}} & solve_x1_s19);
  wire signed [TAPHI_W-1:0] solve_sb_a = ({TAPHI_W{solve_sb_sel[0]}} & solve_tap2hi_s18) |
      ({TAPHI_W{solve_sb_sel[1]}} & widen_tap(
      solve_tap2_q[20]
  )) | ({TAPHI_W{solve_sb_sel[2]}} & widen_tap(
      solve_tap2_q[22]
  ));
  wire signed [SMALL_W-1:0] solve_sb_b = ({SMALL_W{solve_sb_sel[0]}} & solve_c02_wide) |
      ({SMALL_W{solve_sb_sel[1]}} & solve_x2_s20) | ({SMALL_W{solve_sb_sel[2]}} & solve_x3_s22);
  wire signed [SPROD_W-1:0] solve_sa_p = solve_sa_a * solve_sa_b;
  wire signed [SPROD_W-1:0] solve_sb_p = solve_sb_a * solve_sb_b;

  // stage 6: an exponent per residual, which puts each diagonal term in 2^11 to 2^13
  wire signed [SCALE_W-1:0] solve_exp0_s6 = half_exponent(
      bit_length({{(SUM_W - COV_W) {1'b0}}, solve_cov00_s6})
  );
  wire signed [SCALE_W-1:0] solve_exp1_s6 = half_exponent(
      bit_length({{(SUM_W - COV_W) {1'b0}}, solve_cov11_s6})
  );
  wire signed [SCALE_W-1:0] solve_exp2_s6 = half_exponent(
      bit_length({{(SUM_W - COV_W) {1'b0}}, solve_cov22_s6})
  );

  // stages 11 to 13: determinant, singular test, reciprocal
  wire signed [EQ_W:0] solve_det = {solve_qd1_s11[EQ_W-1], solve_qd1_s11} -
      {solve_qd2_s11[EQ_W-1], solve_qd2_s11};
  wire signed [SUM_W-1:0] solve_det_wide = {
    {(SUM_W - EQ_W - 1) {solve_det_s13[EQ_W]}}, solve_det_s13
  };
  wire signed [PROD_W-1:0] solve_p1raw_wide = {
    {(PROD_W - RAW_W) {solve_p1raw_s16[RAW_W-1]}}, solve_p1raw_s16
  };
  wire signed [PROD_W-1:0] solve_p2raw_wide = {
    {(PROD_W - RAW_W) {solve_p2raw_s17[RAW_W-1]}}, solve_p2raw_s17
  };
  wire solve_sing = solve_det <= ($signed({solve_qd1_s11[EQ_W-1], solve_qd1_s11}) >>> 6);
  // the table takes the seven bits below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] solve_det_norm = (solve_exp_s13 >= RECIP_MSB) ?
      solve_det_wide >> (solve_exp_s13 - RECIP_MSB) : solve_det_wide << (RECIP_MSB - solve_exp_s13);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] solve_recip;

  // stage 21: variance exponent and mantissa
  wire [EXP_W-1:0] solve_var_len = bit_length({{(SUM_W - VAR_W) {1'b0}}, solve_var_s21});
  wire [EXP_W-1:0] solve_var_exp = solve_var_len - 1'b1;
  // the tables take the five bits below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAR_W-1:0] solve_var_frac = (solve_var_exp >= MANT_MSB) ?
      solve_var_s21 >> (solve_var_exp - MANT_MSB) : solve_var_s21 << (MANT_MSB - solve_var_exp);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LN_EXP_W-1:0] solve_ln_exp;
  wire [LN_MANT_W-1:0] solve_ln_mant;
  wire [WMANT_W-1:0] solve_wmant;
  // the sum is in 1/8 and drops its fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LN_SUM_W-1:0] solve_ln_sum = {1'b0, solve_ln_exp} +
      {{(LN_SUM_W - LN_MANT_W) {1'b0}}, solve_ln_mant} + LN_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LN_SUM_W-3-1:0] solve_ln_add = solve_ln_sum[LN_SUM_W-1:3];

  rft_stat_tables u_tables (
      .recip_index(solve_det_norm[6:0]),
      .ln_exp(solve_vexp_s22 - ADD_EXP),
      .ln_mant(solve_vmant_s22),
      .tbl_recip(solve_recip),
      .tbl_ln_exp(solve_ln_exp),
      .tbl_ln_mant(solve_ln_mant),
      .tbl_weight_mant(solve_wmant)
  );

  // Values used late in a job wait per track, written in stages 7 to 9 and read
  // in stages 18 to 20. The track's next job writes them 16 cycles later at
  // the earliest, in its own stage 7, after this job's last read.
  reg [TPL*KEEP_W-1:0] solve_keep;
  reg [3*ROUND_W-1:0] solve_kept_s18;
  reg signed [OP_W-1:0] solve_kept_s19;
  reg signed [SCALE_W-1:0] solve_kept_s20;
  reg signed [SCALE_W-1:0] solve_delta1_s15;
  reg signed [SCALE_W-1:0] solve_delta2_s16;
  reg [EXP_W-1:0] solve_tshift1_s16;
  reg [EXP_W-1:0] solve_tshift2_s17;
  wire [SLOT_W-1:0] solve_trk_s15 = solve_ctl[15*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s16 = solve_ctl[16*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s7 = solve_ctl[7*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s8 = solve_ctl[8*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s9 = solve_ctl[9*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s18 = solve_ctl[18*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s19 = solve_ctl[19*CTL_W+:SLOT_W];
  wire [SLOT_W-1:0] solve_trk_s20 = solve_ctl[20*CTL_W+:SLOT_W];
  // a mean never reaches 128, so the rounding sum does not overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MEAN_W-1:0] solve_m0_half = solve_m0_q[7] + 16'sd2;
  wire signed [MEAN_W-1:0] solve_m1_half = solve_m1_q[7] + 16'sd2;
  wire signed [MEAN_W-1:0] solve_m2_half = solve_m2_q[7] + 16'sd2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (solve_vld[7] && (solve_trk_s7 == trk[SLOT_W-1:0]))
        solve_keep[trk*KEEP_W+:3*ROUND_W] <= {
          solve_m2_half[MEAN_W-1:2], solve_m1_half[MEAN_W-1:2], solve_m0_half[MEAN_W-1:2]
        };
      if (solve_vld[8] && (solve_trk_s8 == trk[SLOT_W-1:0]))
        solve_keep[trk*KEEP_W+3*ROUND_W+:OP_W] <= solve_c00_s8;
      if (solve_vld[9] && (solve_trk_s9 == trk[SLOT_W-1:0]))
        solve_keep[trk*KEEP_W+3*ROUND_W+OP_W+:3*SCALE_W] <= {
          solve_exp0_q[9] - solve_exp2_q[9], solve_exp0_q[9] - solve_exp1_q[9], solve_exp0_q[9]
        };
    end
  end

  always @* begin
    solve_kept_s18   = {(3 * ROUND_W) {1'b0}};
    solve_kept_s19   = {OP_W{1'b0}};
    solve_kept_s20   = {SCALE_W{1'b0}};
    solve_delta1_s15 = {SCALE_W{1'b0}};
    solve_delta2_s16 = {SCALE_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (solve_trk_s15 == trk[SLOT_W-1:0])
        solve_delta1_s15 = solve_keep[trk*KEEP_W+3*ROUND_W+OP_W+SCALE_W+:SCALE_W];
      if (solve_trk_s16 == trk[SLOT_W-1:0])
        solve_delta2_s16 = solve_keep[trk*KEEP_W+3*ROUND_W+OP_W+2*SCALE_W+:SCALE_W];
      if (solve_trk_s18 == trk[SLOT_W-1:0]) solve_kept_s18 = solve_keep[trk*KEEP_W+:3*ROUND_W];
      if (solve_trk_s19 == trk[SLOT_W-1:0]) solve_kept_s19 = solve_keep[trk*KEEP_W+3*ROUND_W+:OP_W];
      if (solve_trk_s20 == trk[SLOT_W-1:0])
        solve_kept_s20 = solve_keep[trk*KEEP_W+3*ROUND_W+OP_W+:SCALE_W];
    end
  end

  // stages 16 and 17: taps of the residuals' own scale
  // 14 - delta lies in 0 to 28, so the sign bit drops out
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALE_W-1:0] solve_tshift1_s15 = TAP_SHIFT - solve_delta1_s15;
  wire signed [SCALE_W-1:0] solve_tshift2_s16 = TAP_SHIFT - solve_delta2_s16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TAP_WIDE_W-1:0] solve_p1_rounded = tap_rounded(solve_p1raw_s16, solve_tshift1_s16);
  wire signed [TAP_WIDE_W-1:0] solve_p2_rounded = tap_rounded(solve_p2raw_s17, solve_tshift2_s17);

  always @(posedge clk) begin
    solve_tshift1_s16 <= solve_tshift1_s15[EXP_W-1:0];
    solve_tshift2_s17 <= solve_tshift2_s16[EXP_W-1:0];
  end

  // stage 17: target terms of the context, or of the target change on a refresh
  reg signed [TGT_DELTA_W-1:0] solve_tx0, solve_tx1, solve_tx2;
  reg [TGT3_W-1:0] solve_tgt_s17;
  reg [2*TGT_DELTA_W-1:0] solve_delta_s17;

  // The change of the target is read here, not carried from the start. Target
  // commits are at least 1,024 cycles apart and a refresh ends 256 cycles after
  // its commit, so the value is the one of the job's commit.
  // A solve uses the target of its start. A commit since then is taken back
  // out, because the refresh that it starts moves this write by the same change.
  wire solve_moved_s17 = solve_flip[TARGET_STAGE] ^ track_bit(stat_commit_flip, solve_trk_s17);
  wire signed [TGT_DELTA_W-1:0] solve_back1 = solve_moved_s17 ?
      solve_delta_s17[0+:TGT_DELTA_W] : {TGT_DELTA_W{1'b0}};
  wire signed [TGT_DELTA_W-1:0] solve_back2 = solve_moved_s17 ?
      solve_delta_s17[TGT_DELTA_W+:TGT_DELTA_W] : {TGT_DELTA_W{1'b0}};

  always @* begin
    solve_tgt_s17   = {TGT3_W{1'b0}};
    solve_delta_s17 = {(2 * TGT_DELTA_W) {1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (solve_trk_s17 == trk[SLOT_W-1:0]) begin
        solve_tgt_s17   = stat_commit_target[trk*TGT3_W+:TGT3_W];
        solve_delta_s17 = stat_delta[trk*2*TGT_DELTA_W+:2*TGT_DELTA_W];
      end
    end
    if (solve_ref_s17) begin
      solve_tx0 = {TGT_DELTA_W{1'b0}};
      solve_tx1 = solve_delta_s17[0+:TGT_DELTA_W];
      solve_tx2 = solve_delta_s17[TGT_DELTA_W+:TGT_DELTA_W];
    end else begin
      solve_tx0 = {solve_tgt_s17[TGT_W-1], solve_tgt_s17[0+:TGT_W]};
      solve_tx1 = {solve_tgt_s17[2*TGT_W-1], solve_tgt_s17[TGT_W+:TGT_W]} - solve_back1;
      solve_tx2 = {solve_tgt_s17[3*TGT_W-1], solve_tgt_s17[2*TGT_W+:TGT_W]} - solve_back2;
    end
  end

  function signed [SVAL_W-1:0] signed_term;
    input bit_value;
    input signed [TGT_DELTA_W-1:0] value;
    begin
      signed_term = bit_value ? {{(SVAL_W - TGT_DELTA_W) {value[TGT_DELTA_W-1]}}, value} :
          -{{(SVAL_W - TGT_DELTA_W) {value[TGT_DELTA_W-1]}}, value};
    end
  endfunction

  wire signed [SVAL_W-1:0] solve_sa = signed_term(
      solve_ctx_s17[3], solve_tx0
  ) + signed_term(
      solve_ctx_s17[2], solve_tx1
  ) + signed_term(
      solve_ctx_s17[1], solve_tx2
  );
  wire signed [SVAL_W-1:0] solve_sb = signed_term(
      solve_ctx_s17[2], solve_tx0
  ) + signed_term(
      solve_ctx_s17[1], solve_tx1
  ) + signed_term(
      solve_ctx_s17[0], solve_tx2
  );
  wire signed [SVAL_W-1:0] solve_sc = signed_term(
      solve_ctx_s17[1], solve_tx0
  ) + signed_term(
      solve_ctx_s17[0], solve_tx1
  );

  // stage 18: regressors in 1/64
  wire signed [SMALL_W-1:0] solve_m0_wide = {
    {(SMALL_W - ROUND_W) {solve_kept_s18[ROUND_W-1]}}, solve_kept_s18[0+:ROUND_W]
  };
  wire signed [SMALL_W-1:0] solve_m1_wide = {
    {(SMALL_W - ROUND_W) {solve_kept_s18[2*ROUND_W-1]}}, solve_kept_s18[ROUND_W+:ROUND_W]
  };
  wire signed [SMALL_W-1:0] solve_m2_wide = {
    {(SMALL_W - ROUND_W) {solve_kept_s18[3*ROUND_W-1]}}, solve_kept_s18[2*ROUND_W+:ROUND_W]
  };
  wire signed [SMALL_W-1:0] solve_sa64 = {
    {(SMALL_W - SVAL_W - 6) {solve_sa_s18[SVAL_W-1]}}, solve_sa_s18, 6'd0
  };
  wire signed [SMALL_W-1:0] solve_sb64 = {
    {(SMALL_W - SVAL_W - 6) {solve_sb_s18[SVAL_W-1]}}, solve_sb_s18, 6'd0
  };
  wire signed [SMALL_W-1:0] solve_sc64 = {
    {(SMALL_W - SVAL_W - 6) {solve_sc_s18[SVAL_W-1]}}, solve_sc_s18, 6'd0
  };
  wire signed [SMALL_W-1:0] solve_sd64 = {
    {(SMALL_W - TGT_DELTA_W - 6) {solve_sd_s18[TGT_DELTA_W-1]}}, solve_sd_s18, 6'd0
  };
  wire signed [SMALL_W-1:0] solve_x0 = solve_sa64 + (solve_ref_s18 ? {SMALL_W{1'b0}} : solve_m0_wide);

  // stage 19: prediction-error variance in normalized units
  wire signed [SPROD_W:0] solve_usum = $signed(
      {solve_u1_s19[SPROD_W-1], solve_u1_s19}
  ) + $signed(
      {solve_u2_s19[SPROD_W-1], solve_u2_s19}
  ) + (1 <<< (VAR_FRAC - 1));
  wire signed [SUM_W-1:0] solve_var_n = $signed(
      {{(SUM_W - OP_W) {solve_kept_s19[OP_W-1]}}, solve_kept_s19}
  ) - $signed(
      {{(SUM_W - SPROD_W + VAR_FRAC - 1) {solve_usum[SPROD_W]}}, solve_usum[SPROD_W:VAR_FRAC]}
  );

  // stage 20: variance back to 1/256 units, at least one LSB
  wire signed [SCALE_W-1:0] solve_var_scale = solve_kept_s20 + solve_kept_s20 - VAR_SCALE;
  wire signed [SUM_W-1:0] solve_var_shifted = (solve_var_scale >= 0) ?
      solve_var_s20 <<< solve_var_scale : solve_var_s20 >>> (-solve_var_scale);
  wire solve_var_low = solve_var_shifted <= 0;

  // stage 22: weight from the exponent, in 1/256 units the weight is 2^(12-E)/f
  wire solve_var_small = solve_vexp_s22 < WEIGHT_EXP;
  wire solve_var_tiny = solve_vexp_s22 < ADD_EXP;
  wire [EXP_W-1:0] solve_wshift_full = solve_vexp_s22 - WEIGHT_EXP;
  wire [WSHIFT_W-1:0] solve_wshift = solve_var_small ? {WSHIFT_W{1'b0}} :
      (solve_wshift_full > WSHIFT_MAX) ? {WSHIFT_W{1'b1}} : solve_wshift_full[WSHIFT_W-1:0];
  wire [WMANT_W-1:0] solve_wmant_final = solve_var_small ? {WMANT_W{1'b1}} : solve_wmant;
  wire [ADD_W-1:0] solve_add_final = solve_var_tiny ? {ADD_W{1'b0}} :
      (solve_ln_add > ADD_MAX) ? {ADD_W{1'b1}} : solve_ln_add[ADD_W-1:0];

  // stage 21: refresh bases in 1/4096
  wire signed [SUM_W-1:0] solve_tbold0_wide = {
    {(SUM_W - TB_W - TB_FRAC) {solve_tbold0_s21[TB_W-1]}}, solve_tbold0_s21, {TB_FRAC{1'b0}}
  };
  wire signed [SUM_W-1:0] solve_tbold1_wide = {
    {(SUM_W - TB_W - TB_FRAC) {solve_tbold1_s21[TB_W-1]}}, solve_tbold1_s21, {TB_FRAC{1'b0}}
  };

  always @(posedge clk) begin
    // stage 0: job entry
    solve_mean0_s1 <= job_moments[F_M0+:MEAN_W];
    solve_mean1_s1 <= job_moments[F_M1+:MEAN_W];
    solve_mean2_s1 <= job_moments[F_M2+:MEAN_W];
    solve_sq00_s1 <= job_moments[F_S00+:SQ_W];
    solve_sq01_s1 <= job_moments[F_S01+:SQ_W];
    solve_sq02_s1 <= job_moments[F_S02+:SQ_W];
    solve_sq11_s1 <= job_moments[F_S11+:SQ_W];
    solve_sq12_s1 <= job_moments[F_S12+:SQ_W];
    solve_sq22_s1 <= job_moments[F_S22+:SQ_W];

    // stage 1
    solve_m0_s2 <= solve_mean0_s1;
    solve_m1_s2 <= solve_mean1_s1;
    solve_m2_s2 <= solve_mean2_s1;
    solve_sq00_s2 <= solve_sq00_s1;
    solve_sq01_s2 <= solve_sq01_s1;
    solve_sq02_s2 <= solve_sq02_s1;
    solve_sq11_s2 <= solve_sq11_s1;
    solve_sq12_s2 <= solve_sq12_s1;
    solve_sq22_s2 <= solve_sq22_s1;

    // carried values
    solve_m0_q[3] <= solve_m0_s2;
    solve_m1_q[3] <= solve_m1_s2;
    solve_m2_q[3] <= solve_m2_s2;
    for (stage = 3; stage < 7; stage = stage + 1) begin
      solve_m0_q[stage+1] <= solve_m0_q[stage];
      solve_m1_q[stage+1] <= solve_m1_q[stage];
      solve_m2_q[stage+1] <= solve_m2_q[stage];
    end
    solve_sq00_s3 <= solve_sq00_s2;
    solve_sq11_s3 <= solve_sq11_s2;
    solve_sq11_s4 <= solve_sq11_s3;
    solve_sq22_s3 <= solve_sq22_s2;
    solve_sq22_s4 <= solve_sq22_s3;
    solve_sq22_s5 <= solve_sq22_s4;
    solve_sq01_s3 <= solve_sq01_s2;
    solve_sq01_s4 <= solve_sq01_s3;
    solve_sq01_s5 <= solve_sq01_s4;
    solve_sq01_s6 <= solve_sq01_s5;
    solve_sq02_s3 <= solve_sq02_s2;
    solve_sq02_s4 <= solve_sq02_s3;
    solve_sq02_s5 <= solve_sq02_s4;
    solve_sq02_s6 <= solve_sq02_s5;
    solve_sq02_s7 <= solve_sq02_s6;
    solve_sq12_s3 <= solve_sq12_s2;
    solve_sq12_s4 <= solve_sq12_s3;
    solve_sq12_s5 <= solve_sq12_s4;
    solve_sq12_s6 <= solve_sq12_s5;
    solve_sq12_s7 <= solve_sq12_s6;
    solve_sq12_s8 <= solve_sq12_s7;

    // stages 2 to 8: covariances
    solve_p00_s3 <= solve_b2_p;
    solve_p11_s4 <= solve_b3_p;
    solve_cov00_s4 <= non_negative(covariance(solve_sq00_s3, solve_p00_s3));
    solve_p22_s5 <= solve_b0_p;
    solve_cov00_s5 <= solve_cov00_s4;
    solve_cov11_s5 <= non_negative(covariance(solve_sq11_s4, solve_p11_s4));
    solve_p01_s6 <= solve_b1_p;
    solve_cov00_s6 <= solve_cov00_s5;
    solve_cov11_s6 <= solve_cov11_s5;
    solve_cov22_s6 <= non_negative(covariance(solve_sq22_s5, solve_p22_s5));
    solve_p02_s7 <= solve_b2_p;
    solve_cov00_s7 <= solve_cov00_s6;
    solve_cov11_s7 <= solve_cov11_s6;
    solve_cov22_s7 <= solve_cov22_s6;
    solve_cov01_s7 <= covariance(solve_sq01_s6, solve_p01_s6);
    solve_exp0_q[7] <= solve_exp0_s6;
    solve_exp1_q[7] <= solve_exp1_s6;
    solve_exp2_q[7] <= solve_exp2_s6;
    for (stage = 7; stage < 9; stage = stage + 1) begin
      solve_exp0_q[stage+1] <= solve_exp0_q[stage];
      solve_exp1_q[stage+1] <= solve_exp1_q[stage];
      solve_exp2_q[stage+1] <= solve_exp2_q[stage];
    end
    solve_p12_s8 <= solve_b3_p;
    solve_cov02_s8 <= covariance(solve_sq02_s7, solve_p02_s7);
    solve_c00_s8 <= normalize_cov(solve_cov00_s7, solve_exp0_q[7] + solve_exp0_q[7]);
    solve_c11_q[8] <= normalize_cov(solve_cov11_s7, solve_exp1_q[7] + solve_exp1_q[7]);
    solve_c22_s8 <= normalize_cov(solve_cov22_s7, solve_exp2_q[7] + solve_exp2_q[7]);
    solve_c01_q[8] <= normalize_cov(solve_cov01_s7, solve_exp0_q[7] + solve_exp1_q[7]);
    solve_cov12_s9 <= covariance(solve_sq12_s8, solve_p12_s8);
    solve_c02_q[9] <= normalize_cov(solve_cov02_s8, solve_exp0_q[8] + solve_exp2_q[8]);
    solve_c22_s9 <= solve_c22_s8;
    solve_c12_q[10] <= normalize_cov(solve_cov12_s9, solve_exp1_q[9] + solve_exp2_q[9]);
    for (stage = 8; stage < 17; stage = stage + 1) solve_c01_q[stage+1] <= solve_c01_q[stage];
    for (stage = 9; stage < 18; stage = stage + 1) solve_c02_q[stage+1] <= solve_c02_q[stage];
    for (stage = 8; stage < 12; stage = stage + 1) solve_c11_q[stage+1] <= solve_c11_q[stage];
    for (stage = 10; stage < 13; stage = stage + 1) solve_c12_q[stage+1] <= solve_c12_q[stage];

    // stages 8 to 16: normal equations
    solve_qd1_s9 <= solve_b0_p[EQ_W-1:0];
    solve_qd1_s10 <= solve_qd1_s9;
    solve_qd1_s11 <= solve_qd1_s10;
    solve_qn1a_s10 <= solve_b1_p[EQ_W-1:0];
    solve_qn1a_s11 <= solve_qn1a_s10;
    solve_qn1a_s12 <= solve_qn1a_s11;
    solve_qd2_s11 <= solve_b2_p[EQ_W-1:0];
    solve_qn1b_s12 <= solve_b3_p[EQ_W-1:0];
    solve_det_s12 <= solve_det;
    solve_sing_q[12] <= solve_sing;
    for (stage = 12; stage < 24; stage = stage + 1) begin
      if (stage == 18) solve_sing_q[stage+1] <= solve_sing_q[stage] || solve_range_s18;
      else solve_sing_q[stage+1] <= solve_sing_q[stage];
    end
    solve_range1_s17 <= tap_outside(solve_p1_rounded);
    solve_range_s18 <= solve_range1_s17 || tap_outside(solve_p2_rounded);
    solve_qn2a_s13 <= solve_b0_p[EQ_W-1:0];
    solve_qn2a_s14 <= solve_qn2a_s13;
    solve_num1_s13 <= {solve_qn1a_s12[EQ_W-1], solve_qn1a_s12} -
        {solve_qn1b_s12[EQ_W-1], solve_qn1b_s12};
    solve_det_s13 <= solve_det_s12;
    solve_exp_s13 <= bit_length(
        solve_det_s12[EQ_W] ? {SUM_W{1'b0}} : {{(SUM_W - EQ_W - 1) {1'b0}}, solve_det_s12}
    );
    solve_qn2b_s14 <= solve_b1_p[EQ_W-1:0];
    solve_num1_s14 <= solve_num1_s13;
    solve_exp_s14 <= solve_exp_s13;
    solve_recip_s14 <= solve_recip;
    solve_num2_s15 <= {solve_qn2a_s14[EQ_W-1], solve_qn2a_s14} -
        {solve_qn2b_s14[EQ_W-1], solve_qn2b_s14};
    solve_num1n_s15 <= normalize_num(
        {{(SUM_W - EQ_W - 1) {solve_num1_s14[EQ_W]}}, solve_num1_s14}, solve_exp_s14
    );
    solve_exp_s15 <= solve_exp_s14;
    solve_recip_s15 <= solve_recip_s14;
    solve_p1raw_s16 <= solve_b3_p[RAW_W-1:0];
    solve_num2n_s16 <= normalize_num(
        {{(SUM_W - EQ_W - 1) {solve_num2_s15[EQ_W]}}, solve_num2_s15}, solve_exp_s15
    );
    solve_recip_s16 <= solve_recip_s15;
    solve_p2raw_s17 <= solve_b0_p[RAW_W-1:0];

    // stages 16 to 18: taps, the refresh reads the stored ones
    solve_tap1_q[17] <= solve_ref_s16 ? pstore_stat_p1 : round_tap(solve_p1_rounded);
    solve_tap2_ref_s17 <= pstore_stat_p2;
    solve_tap1hi_s17 <= round_tap_hi(solve_p1raw_wide);
    solve_tap2hi_s18 <= round_tap_hi(solve_p2raw_wide);
    solve_tap2_q[18] <= solve_ref_s17 ? solve_tap2_ref_s17 : round_tap(solve_p2_rounded);
    for (stage = 17; stage < 24; stage = stage + 1) solve_tap1_q[stage+1] <= solve_tap1_q[stage];
    for (stage = 18; stage < 24; stage = stage + 1) solve_tap2_q[stage+1] <= solve_tap2_q[stage];
    solve_u1_s18 <= solve_sa_p;
    solve_u1_s19 <= solve_u1_s18;
    solve_u2_s19 <= solve_sb_p;
    solve_sa_s18 <= solve_sa;
    solve_sb_s18 <= solve_sb;
    solve_sc_s18 <= solve_sc;
    solve_sd_s18 <= solve_tx2;

    // stages 18 to 23: variance terms and branch constants
    solve_x1_s19 <= solve_sb64 + (solve_ref_s18 ? {SMALL_W{1'b0}} : solve_m1_wide);
    solve_x2_s19 <= solve_sc64 + (solve_ref_s18 ? {SMALL_W{1'b0}} : solve_m2_wide);
    solve_x3_s19 <= solve_sd64;
    solve_base_s19 <= {{(SUM_W - SMALL_W - 6) {solve_x0[SMALL_W-1]}}, solve_x0, 6'd0};
    solve_x2_s20 <= solve_x2_s19;
    solve_x3_s20 <= solve_x3_s19;
    solve_x3_s21 <= solve_x3_s20;
    solve_x3_s22 <= solve_x3_s21;
    solve_base_s20 <= solve_base_s19;
    solve_base_s21 <= solve_base_s20;
    solve_var_s20 <= solve_var_n;
    solve_w1_s20 <= solve_sa_p;
    solve_w1_s21 <= solve_w1_s20;
    solve_w2_s21 <= solve_sb_p;
    solve_var_s21 <= solve_var_low ? {{(VAR_W - 1) {1'b0}}, 1'b1} : solve_var_shifted[VAR_W-1:0];
    solve_tbold0_s21 <= pstore_stat_tb0;
    solve_tbold1_s21 <= pstore_stat_tb1;
    solve_add_old_s21 <= pstore_stat_add;
    solve_weight_old_s21 <= pstore_stat_weight;
    solve_add_old_s22 <= solve_add_old_s21;
    solve_weight_old_s22 <= solve_weight_old_s21;
    solve_wsum_s22 <= $signed(
        {{(SUM_W - SPROD_W) {solve_w1_s21[SPROD_W-1]}}, solve_w1_s21}
    ) + $signed(
        {{(SUM_W - SPROD_W) {solve_w2_s21[SPROD_W-1]}}, solve_w2_s21}
    );
    solve_b0_s22 <= solve_base_s21 + (solve_ref_s21 ? solve_tbold0_wide : {SUM_W{1'b0}});
    solve_b1_s22 <= solve_base_s21 + (solve_ref_s21 ? solve_tbold1_wide : {SUM_W{1'b0}});
    solve_vexp_s22 <= solve_var_exp;
    solve_vmant_s22 <= solve_var_frac[MANT_W-1:0];
    solve_z0_s23 <= solve_b0_s22 - solve_wsum_s22;
    solve_z1_s23 <= solve_b1_s22 - solve_wsum_s22;
    solve_w3_s23 <= solve_sb_p;
    solve_add_s23 <= solve_ref_s22 ? solve_add_old_s22 : solve_add_final;
    solve_weight_s23 <= solve_ref_s22 ? solve_weight_old_s22 : {solve_wshift, solve_wmant_final};
    solve_tb0_s24 <= round_tb(
        solve_z0_s23 + {{(SUM_W - SPROD_W) {solve_w3_s23[SPROD_W-1]}}, solve_w3_s23}
    );
    solve_tb1_s24 <= round_tb(
        solve_z1_s23 - {{(SUM_W - SPROD_W) {solve_w3_s23[SPROD_W-1]}}, solve_w3_s23}
    );
    solve_add_s24 <= solve_add_s23;
    solve_weight_s24 <= solve_weight_s23;
  end

  // store read-back for refreshes, P1 and P2 in stage 16 and the rest in 20
  assign stat_rd_ctx = solve_vld[16] ? solve_ctx_s16 : solve_ctx_s20;

  // store write in the track's slot
  wire solve_ref_s24 = solve_ctl[LAST*CTL_W+SLOT_W+CTX_IDX_W];
  wire solve_done = solve_vld[LAST] && !killed(stat_ps_track, solve_kill_mask);

  assign stat_ps_track = solve_ctl[LAST*CTL_W+:SLOT_W];
  assign stat_ps_ctx = solve_ctl[LAST*CTL_W+SLOT_W+:CTX_IDX_W];
  assign stat_ps_we = solve_done && (solve_ref_s24 || !solve_sing_q[LAST]);
  assign stat_ps_p1 = solve_tap1_q[LAST];
  assign stat_ps_p2 = solve_tap2_q[LAST];
  assign stat_ps_add = solve_add_s24;
  assign stat_ps_weight = solve_weight_s24;
  assign stat_ps_tb0 = solve_tb0_s24;
  assign stat_ps_tb1 = solve_tb1_s24;
  assign stat_singular = solve_done && !solve_ref_s24 && solve_sing_q[LAST];
  assign stat_singular_track = stat_ps_track;

endmodule

// Statistics engine of one lane. Each decision word updates its track's target
// accumulators and the moments of its bit context in a six-stage
// read-modify-write of the moments memory, with the products formed before
// the read. The newest solvable context of each track waits in a pending
// register for the shared solver, which serves the tracks in fixed turns.
module rft_stat #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    frm_valid,
    frm_track,
    frm_bit,
    frm_y,
    frm_flags,
    frm_train,
    frm_train_bit,
    frm_hold,
    eq_track,
    lregs_trk_ctrl,
    lregs_det_target,
    lregs_stat_cfg,
    lregs_ctx_reset,
    pstore_stat_p1,
    pstore_stat_p2,
    pstore_stat_add,
    pstore_stat_weight,
    pstore_stat_tb0,
    pstore_stat_tb1,
    stat_rd_ctx,
    stat_target,
    stat_ps_we,
    stat_ps_track,
    stat_ps_ctx,
    stat_ps_p1,
    stat_ps_p2,
    stat_ps_add,
    stat_ps_weight,
    stat_ps_tb0,
    stat_ps_tb1,
    stat_event,
    stat_event_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer CTX_IDX_W = 4;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer TGT3_W = 3 * TGT_W;
  localparam integer TGT_DELTA_W = TGT_W + 1;

  // moments word and memory
  localparam integer NUM_FIELDS = 9;
  localparam integer NUM_MEANS = 3;
  localparam integer MEAN_W = 20;
  localparam integer MEAN_F = 12;
  localparam integer SQ_W = 25;
  localparam integer SQ_F = 10;
  localparam integer MOM_W = NUM_MEANS * MEAN_W + (NUM_FIELDS - NUM_MEANS) * SQ_W;

  // the solver's view of a context, means in 1/256 and second moments in 1/256
  localparam integer JOB_MEAN_W = 16;
  localparam integer JOB_SQ_W = 23;
  localparam integer JOB_W = NUM_MEANS * JOB_MEAN_W + (NUM_FIELDS - NUM_MEANS) * JOB_SQ_W;
  localparam integer NUM_WORDS = TPL * NUM_CTX;
  localparam integer ADDR_W = $clog2(NUM_WORDS);

  // update path
  localparam integer RES_W = 8;
  localparam integer SAMPLE_W = 2 * RES_W;
  localparam integer S_W = 10;
  localparam integer COUNT_W = 10;
  localparam integer SHIFT_W = 4;
  localparam integer FILL_W = 3;
  localparam [FILL_W-1:0] FILL_FULL = 3'd4;
  localparam integer HIST_BITS = 3;
  localparam [SHIFT_W-1:0] K_MIN = 4'd4;
  localparam [SHIFT_W-1:0] K_MAX = 4'd10;
  localparam signed [S_W:0] RES_MAX = 11'sd127;
  localparam signed [S_W:0] RES_MIN = -11'sd127;

  // target
  localparam integer ACC_W = 24;
  localparam integer ACC_F = 16;
  // TGT_MU is raised to at least 12 and K + 4. The context means follow a
  // commit over about 2^K updates of each context, about 2^(K + 4) words, so
  // a target that moves faster than that leaves them behind.
  localparam [SHIFT_W-1:0] MU_MIN = 4'd12;
  localparam [SHIFT_W-1:0] MU_OVER_K = 4'd4;
  localparam [SHIFT_W:0] ACC_SHIFT = 5'd16;
  localparam integer BITCNT_W = 8;
  localparam integer REFRESH_W = 5;
  localparam [REFRESH_W-1:0] REFRESH_ALL = 5'd16;
  localparam integer MIN_COUNT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire frm_valid;
  input wire [SLOT_W-1:0] frm_track;
  input wire frm_bit;
  input wire [Y_W-1:0] frm_y;
  // only FREEZE is read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FLAG_W-1:0] frm_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire frm_train;
  input wire frm_train_bit;
  input wire frm_hold;
  input wire [SLOT_W-1:0] eq_track;
  // a few fields of each image are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_det_target;
  input wire [TPL*REG_W-1:0] lregs_stat_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] lregs_ctx_reset;
  input wire [PRED_W-1:0] pstore_stat_p1;
  input wire [PRED_W-1:0] pstore_stat_p2;
  input wire [ADD_W-1:0] pstore_stat_add;
  input wire [WEIGHT_W-1:0] pstore_stat_weight;
  input wire [TB_W-1:0] pstore_stat_tb0;
  input wire [TB_W-1:0] pstore_stat_tb1;
  output wire [CTX_IDX_W-1:0] stat_rd_ctx;
  output reg [TPL*REG_W-1:0] stat_target;
  output wire stat_ps_we;
  output wire [SLOT_W-1:0] stat_ps_track;
  output wire [CTX_IDX_W-1:0] stat_ps_ctx;
  output wire [PRED_W-1:0] stat_ps_p1;
  output wire [PRED_W-1:0] stat_ps_p2;
  output wire [ADD_W-1:0] stat_ps_add;
  output wire [WEIGHT_W-1:0] stat_ps_weight;
  output wire [TB_W-1:0] stat_ps_tb0;
  output wire [TB_W-1:0] stat_ps_tb1;
  output wire [EVT_W-1:0] stat_event;
  output wire [SLOT_W-1:0] stat_event_track;

  integer trk;
  integer entry;
  genvar field;

  // One track's register image, zero for slots without a track
  function [REG_W-1:0] track_reg;
    input [TPL*REG_W-1:0] image;
    input [SLOT_W-1:0] slot;
    integer index;
    begin
      track_reg = {REG_W{1'b0}};
      for (index = 0; index < TPL; index = index + 1) begin
        if (slot == index[SLOT_W-1:0]) track_reg = image[index*REG_W+:REG_W];
      end
    end
  endfunction

  function track_bit;
    input [TPL-1:0] vector;
    input [SLOT_W-1:0] slot;
    integer index;
    begin
      track_bit = 1'b0;
      for (index = 0; index < TPL; index = index + 1) begin
        if (slot == index[SLOT_W-1:0]) track_bit = vector[index];
      end
    end
  endfunction

  function signed [S_W-1:0] bipolar_term;
    input bit_value;
    input signed [TGT_W-1:0] value;
    begin
      bipolar_term = bit_value ? {{(S_W - TGT_W) {value[TGT_W-1]}}, value} :
          -{{(S_W - TGT_W) {value[TGT_W-1]}}, value};
    end
  endfunction

  function [SHIFT_W-1:0] count_length;
    input [COUNT_W-1:0] value;
    integer position;
    begin
      count_length = {SHIFT_W{1'b0}};
      for (position = 0; position < COUNT_W; position = position + 1) begin
        if (value[position]) count_length = position[SHIFT_W-1:0] + 1'b1;
      end
    end
  endfunction

  // per-track configuration
  reg [TPL-1:0] stat_ctx_en;
  reg [TPL-1:0] stat_tgt_en;
  reg [TPL-1:0] stat_enable;
  reg [TPL-1:0] stat_hold;
  reg [TPL*SHIFT_W-1:0] stat_k;
  reg [TPL*SHIFT_W-1:0] stat_mu;
  reg [TPL*MIN_COUNT_W-1:0] stat_min_count;

  always @* begin
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      stat_ctx_en[trk] = lregs_stat_cfg[trk*REG_W+F_STAT_CTX_EN];
      stat_tgt_en[trk] = lregs_stat_cfg[trk*REG_W+F_STAT_TGT_EN];
      stat_enable[trk] = lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE];
      stat_hold[trk] = lregs_trk_ctrl[trk*REG_W+F_CTRL_ADAPT_HOLD];
      stat_k[trk*SHIFT_W+:SHIFT_W] = lregs_stat_cfg[trk*REG_W+F_STAT_K+:SHIFT_W];
      if (stat_k[trk*SHIFT_W+:SHIFT_W] < K_MIN) stat_k[trk*SHIFT_W+:SHIFT_W] = K_MIN;
      if (stat_k[trk*SHIFT_W+:SHIFT_W] > K_MAX) stat_k[trk*SHIFT_W+:SHIFT_W] = K_MAX;
      stat_mu[trk*SHIFT_W+:SHIFT_W] = lregs_stat_cfg[trk*REG_W+F_STAT_TGT_MU+:SHIFT_W];
      if (stat_mu[trk*SHIFT_W+:SHIFT_W] < MU_MIN) stat_mu[trk*SHIFT_W+:SHIFT_W] = MU_MIN;
      if (stat_mu[trk*SHIFT_W+:SHIFT_W] < stat_k[trk*SHIFT_W+:SHIFT_W] + MU_OVER_K)
        stat_mu[trk*SHIFT_W+:SHIFT_W] = stat_k[trk*SHIFT_W+:SHIFT_W] + MU_OVER_K;
      stat_min_count[trk*MIN_COUNT_W+:MIN_COUNT_W] =
          lregs_stat_cfg[trk*REG_W+F_STAT_MIN_COUNT+:MIN_COUNT_W];
    end
  end

  // committed target per track, {T2, T1, T0}
  reg [ TPL*TGT_W-1:0] stat_tgt1;
  reg [ TPL*TGT_W-1:0] stat_tgt2;
  reg [TPL*TGT3_W-1:0] stat_commit_target;

  always @* begin
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_tgt_en[trk]) begin
        stat_target[trk*REG_W+:REG_W] = {
          {(REG_W - TGT3_W) {1'b0}},
          stat_tgt2[trk*TGT_W+:TGT_W],
          stat_tgt1[trk*TGT_W+:TGT_W],
          lregs_det_target[trk*REG_W+:TGT_W]
        };
      end else begin
        stat_target[trk*REG_W+:REG_W] = lregs_det_target[trk*REG_W+:REG_W];
      end
      stat_commit_target[trk*TGT3_W+:TGT3_W] = stat_target[trk*REG_W+:TGT3_W];
    end
  end

  // ---------------------------------------------------------------- stage 0

  reg [TPL*HIST_BITS-1:0] stat_hist_bits;
  reg [TPL*2-1:0] stat_hist_frz;
  reg [TPL*FILL_W-1:0] stat_hist_fill;
  reg [TPL*2*RES_W-1:0] stat_hist_res;
  reg [TPL*BITCNT_W-1:0] stat_bitcnt;

  reg [HIST_BITS-1:0] stat_bits_p0;
  reg [1:0] stat_frz_p0;
  reg [FILL_W-1:0] stat_fill_p0;
  reg [BITCNT_W-1:0] stat_bitcnt_p0;
  // the image's upper byte is zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REG_W-1:0] stat_tgt_p0;

  always @* begin
    stat_bits_p0 = {HIST_BITS{1'b0}};
    /* verilator lint_on UNUSEDSIGNAL */
    stat_frz_p0 = 2'b00;
    stat_fill_p0 = {FILL_W{1'b0}};
    stat_bitcnt_p0 = {BITCNT_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (frm_track == trk[SLOT_W-1:0]) begin
        stat_bits_p0 = stat_hist_bits[trk*HIST_BITS+:HIST_BITS];
        stat_frz_p0 = stat_hist_frz[trk*2+:2];
        stat_fill_p0 = stat_hist_fill[trk*FILL_W+:FILL_W];
        stat_bitcnt_p0 = stat_bitcnt[trk*BITCNT_W+:BITCNT_W];
      end
    end
    stat_tgt_p0 = track_reg(stat_target, frm_track);
  end

  wire stat_bit_p0 = frm_train ? frm_train_bit : frm_bit;
  wire stat_freeze_p0 = frm_flags[FLAG_FREEZE];
  wire stat_word_p0 = frm_valid && track_bit(stat_enable, frm_track);
  wire stat_arm_p0 = frm_train && !frm_hold;
  wire stat_fill_step_p0 = stat_word_p0 && (stat_fill_p0 != FILL_FULL) &&
      ((stat_fill_p0 != {FILL_W{1'b0}}) || stat_arm_p0);
  wire stat_adapt_p0 = stat_word_p0 && (stat_fill_p0 == FILL_FULL) && !stat_freeze_p0 &&
      (stat_frz_p0 == 2'b00) && !track_bit(
      stat_hold, frm_track
  ) && !frm_hold;
  wire stat_upd_p0 = stat_adapt_p0 && track_bit(
      stat_ctx_en, frm_track
  ) && !track_bit(
      lregs_ctx_reset, frm_track
  );
  wire stat_lms_p0 = stat_adapt_p0 && track_bit(stat_tgt_en, frm_track);
  wire stat_wrap_p0 = stat_word_p0 && track_bit(
      stat_tgt_en, frm_track
  ) && (stat_bitcnt_p0 == {BITCNT_W{1'b1}});
  wire [CTX_IDX_W-1:0] stat_ctx_p0 = {
    stat_bit_p0, stat_bits_p0[0], stat_bits_p0[1], stat_bits_p0[2]
  };
  wire signed [S_W-1:0] stat_s_p0 = bipolar_term(
      stat_bit_p0, stat_tgt_p0[0+:TGT_W]
  ) + bipolar_term(
      stat_bits_p0[0], stat_tgt_p0[TGT_W+:TGT_W]
  ) + bipolar_term(
      stat_bits_p0[1], stat_tgt_p0[2*TGT_W+:TGT_W]
  );

  // history and bit counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_hist_bits <= {(TPL * HIST_BITS) {1'b0}};
      stat_hist_frz  <= {(TPL * 2) {1'b0}};
      stat_hist_fill <= {(TPL * FILL_W) {1'b0}};
      stat_bitcnt    <= {(TPL * BITCNT_W) {1'b0}};
    end else begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        if (!stat_enable[trk]) begin
          stat_hist_bits[trk*HIST_BITS+:HIST_BITS] <= {HIST_BITS{1'b0}};
          stat_hist_frz[trk*2+:2] <= 2'b00;
        end else if (stat_word_p0 && (frm_track == trk[SLOT_W-1:0])) begin
          stat_hist_bits[trk*HIST_BITS+:HIST_BITS] <= {stat_bits_p0[1:0], stat_bit_p0};
          stat_hist_frz[trk*2+:2] <= {stat_frz_p0[0], stat_freeze_p0};
        end

        // The fill count starts only at a training word that is not
        // flywheeled. Words of the lead-in, preamble and sync mark carry
        // detected bits, and contexts solved from them would bias the
        // detector before the burst.
        if (!stat_enable[trk] || lregs_ctx_reset[trk])
          stat_hist_fill[trk*FILL_W+:FILL_W] <= {FILL_W{1'b0}};
        else if (stat_fill_step_p0 && (frm_track == trk[SLOT_W-1:0]))
          stat_hist_fill[trk*FILL_W+:FILL_W] <= stat_fill_p0 + 1'b1;

        if (!stat_tgt_en[trk]) stat_bitcnt[trk*BITCNT_W+:BITCNT_W] <= {BITCNT_W{1'b0}};
        else if (stat_word_p0 && (frm_track == trk[SLOT_W-1:0]))
          stat_bitcnt[trk*BITCNT_W+:BITCNT_W] <= stat_bitcnt_p0 + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- stage 1

  reg stat_word_p1;
  reg stat_upd_p1;
  reg stat_lms_p1;
  reg stat_wrap_p1;
  reg [SLOT_W-1:0] stat_track_p1;
  reg [CTX_IDX_W-1:0] stat_ctx_p1;
  reg signed [Y_W-1:0] stat_y_p1;
  reg signed [S_W-1:0] stat_s_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_word_p1 <= 1'b0;
      stat_upd_p1 <= 1'b0;
      stat_lms_p1 <= 1'b0;
      stat_wrap_p1 <= 1'b0;
      stat_track_p1 <= {SLOT_W{1'b0}};
      stat_ctx_p1 <= {CTX_IDX_W{1'b0}};
      stat_y_p1 <= {Y_W{1'b0}};
      stat_s_p1 <= {S_W{1'b0}};
    end else begin
      stat_word_p1 <= stat_word_p0;
      stat_upd_p1 <= stat_upd_p0;
      stat_lms_p1 <= stat_lms_p0;
      stat_wrap_p1 <= stat_wrap_p0;
      stat_track_p1 <= frm_track;
      stat_ctx_p1 <= stat_ctx_p0;
      stat_y_p1 <= frm_y;
      stat_s_p1 <= stat_s_p0;
    end
  end

  wire signed [S_W:0] stat_diff_p1 = $signed(
      {{(S_W + 1 - Y_W) {stat_y_p1[Y_W-1]}}, stat_y_p1}
  ) - $signed(
      {stat_s_p1[S_W-1], stat_s_p1}
  );
  // the clipped residual fits its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [S_W:0] stat_res_wide_p1 = (stat_diff_p1 > RES_MAX) ? RES_MAX :
      (stat_diff_p1 < RES_MIN) ? RES_MIN : stat_diff_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RES_W-1:0] stat_res_p1 = stat_res_wide_p1[RES_W-1:0];
  reg [2*RES_W-1:0] stat_res_hist_p1;

  always @* begin
    stat_res_hist_p1 = {(2 * RES_W) {1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_track_p1 == trk[SLOT_W-1:0]) stat_res_hist_p1 = stat_hist_res[trk*2*RES_W+:2*RES_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stat_hist_res <= {(TPL * 2 * RES_W) {1'b0}};
    else begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        if (!stat_enable[trk]) stat_hist_res[trk*2*RES_W+:2*RES_W] <= {(2 * RES_W) {1'b0}};
        else if (stat_word_p1 && (stat_track_p1 == trk[SLOT_W-1:0]))
          stat_hist_res[trk*2*RES_W+:2*RES_W] <= {stat_res_hist_p1[0+:RES_W], stat_res_p1};
      end
    end
  end

  // ---------------------------------------------------------------- stage 2

  reg stat_upd_p2;
  reg stat_lms_p2;
  reg stat_wrap_p2;
  reg [SLOT_W-1:0] stat_track_p2;
  reg [CTX_IDX_W-1:0] stat_ctx_p2;
  reg signed [RES_W-1:0] stat_r0_p2;
  reg signed [RES_W-1:0] stat_r1_p2;
  reg signed [RES_W-1:0] stat_r2_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_upd_p2 <= 1'b0;
      stat_lms_p2 <= 1'b0;
      stat_wrap_p2 <= 1'b0;
      stat_track_p2 <= {SLOT_W{1'b0}};
      stat_ctx_p2 <= {CTX_IDX_W{1'b0}};
      stat_r0_p2 <= {RES_W{1'b0}};
      stat_r1_p2 <= {RES_W{1'b0}};
      stat_r2_p2 <= {RES_W{1'b0}};
    end else begin
      stat_upd_p2 <= stat_upd_p1 && !track_bit(lregs_ctx_reset, stat_track_p1);
      stat_lms_p2 <= stat_lms_p1;
      stat_wrap_p2 <= stat_wrap_p1;
      stat_track_p2 <= stat_track_p1;
      stat_ctx_p2 <= stat_ctx_p1;
      stat_r0_p2 <= stat_res_p1;
      stat_r1_p2 <= stat_res_hist_p1[0+:RES_W];
      stat_r2_p2 <= stat_res_hist_p1[RES_W+:RES_W];
    end
  end

  // samples of the nine fields
  wire signed [SAMPLE_W-1:0] stat_r0_wide = {{RES_W{stat_r0_p2[RES_W-1]}}, stat_r0_p2};
  wire signed [SAMPLE_W-1:0] stat_r1_wide = {{RES_W{stat_r1_p2[RES_W-1]}}, stat_r1_p2};
  wire signed [SAMPLE_W-1:0] stat_r2_wide = {{RES_W{stat_r2_p2[RES_W-1]}}, stat_r2_p2};
  wire [NUM_FIELDS*SAMPLE_W-1:0] stat_sample_p2;

  assign stat_sample_p2[0*SAMPLE_W+:SAMPLE_W] = stat_r0_wide;
  assign stat_sample_p2[1*SAMPLE_W+:SAMPLE_W] = stat_r1_wide;
  assign stat_sample_p2[2*SAMPLE_W+:SAMPLE_W] = stat_r2_wide;
  assign stat_sample_p2[3*SAMPLE_W+:SAMPLE_W] = stat_r0_p2 * stat_r0_p2;
  assign stat_sample_p2[4*SAMPLE_W+:SAMPLE_W] = stat_r0_p2 * stat_r1_p2;
  assign stat_sample_p2[5*SAMPLE_W+:SAMPLE_W] = stat_r0_p2 * stat_r2_p2;
  assign stat_sample_p2[6*SAMPLE_W+:SAMPLE_W] = stat_r1_p2 * stat_r1_p2;
  assign stat_sample_p2[7*SAMPLE_W+:SAMPLE_W] = stat_r1_p2 * stat_r2_p2;
  assign stat_sample_p2[8*SAMPLE_W+:SAMPLE_W] = stat_r2_p2 * stat_r2_p2;

  // used flag of the context and forgetting exponent of the track
  reg [TPL*NUM_CTX-1:0] stat_used;
  reg stat_used_p2;
  reg [SHIFT_W-1:0] stat_k_p2;

  always @* begin
    stat_used_p2 = 1'b0;
    stat_k_p2 = K_MIN;
    for (entry = 0; entry < TPL * NUM_CTX; entry = entry + 1) begin
      if ({stat_track_p2, stat_ctx_p2} == entry[SLOT_W+CTX_IDX_W-1:0])
        stat_used_p2 = stat_used[entry];
    end
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_track_p2 == trk[SLOT_W-1:0]) stat_k_p2 = stat_k[trk*SHIFT_W+:SHIFT_W];
    end
  end

  // With two tracks the upper slot bit is always zero and drops out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W+CTX_IDX_W-1:0] stat_entry_p2 = {stat_track_p2, stat_ctx_p2};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] stat_addr_p2 = stat_entry_p2[ADDR_W-1:0];

  // target LMS
  reg [TPL*ACC_W-1:0] stat_acc1;
  reg [TPL*ACC_W-1:0] stat_acc2;
  reg [1:0] stat_lms_bits_p1;
  reg [1:0] stat_lms_bits_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_lms_bits_p1 <= 2'b00;
      stat_lms_bits_p2 <= 2'b00;
    end else begin
      stat_lms_bits_p1 <= stat_bits_p0[1:0];
      stat_lms_bits_p2 <= stat_lms_bits_p1;
    end
  end

  function signed [ACC_W-1:0] lms_step;
    input signed [ACC_W-1:0] acc;
    input bit_value;
    input signed [RES_W-1:0] res;
    input [SHIFT_W-1:0] mu;
    reg signed [ACC_W+1:0] step;
    reg signed [ACC_W+1:0] sum;
    begin
      step = $signed({{(ACC_W + 2 - RES_W) {res[RES_W-1]}}, res}) <<< (ACC_SHIFT - {1'b0, mu});
      if (!bit_value) step = -step;
      sum = $signed({{2{acc[ACC_W-1]}}, acc}) + step;
      if (sum > $signed({2'b00, 1'b0, {(ACC_W - 1) {1'b1}}}))
        lms_step = {1'b0, {(ACC_W - 1) {1'b1}}};
      else if (sum < $signed({2'b11, 1'b1, {(ACC_W - 1) {1'b0}}}))
        lms_step = {1'b1, {(ACC_W - 1) {1'b0}}};
      else lms_step = sum[ACC_W-1:0];
    end
  endfunction

  function signed [TGT_W-1:0] acc_round;
    input signed [ACC_W-1:0] acc;
    reg signed [ACC_W:0] sum;
    begin
      sum = $signed({acc[ACC_W-1], acc}) +
          $signed({{(ACC_W - ACC_F) {1'b0}}, 1'b1, {(ACC_F - 1) {1'b0}}});
      if (sum[ACC_W] != sum[ACC_W-1]) acc_round = {1'b0, {(TGT_W - 1) {1'b1}}};
      else acc_round = sum[ACC_F+:TGT_W];
    end
  endfunction

  // ---------------------------------------------------------------- stage 3

  reg stat_upd_p3;
  reg stat_wrap_p3;
  reg [SLOT_W-1:0] stat_track_p3;
  reg [CTX_IDX_W-1:0] stat_ctx_p3;
  reg stat_used_p3;
  reg [SHIFT_W-1:0] stat_k_p3;
  wire [SHIFT_W+COUNT_W+MOM_W-1:0] stat_rd_data_p3;

  // A context that is not in use reads as empty, whatever its word holds. The
  // word also keeps bitlen of its count, which takes it out of this stage's path.
  wire [COUNT_W-1:0] stat_count_p3 = stat_used_p3 ? stat_rd_data_p3[MOM_W+:COUNT_W] :
      {COUNT_W{1'b0}};
  wire [SHIFT_W-1:0] stat_len_p3 = stat_used_p3 ? stat_rd_data_p3[MOM_W+COUNT_W+:SHIFT_W] :
      {SHIFT_W{1'b0}};
  wire [SHIFT_W-1:0] stat_shift_p3 = (stat_len_p3 < stat_k_p3) ? stat_len_p3 : stat_k_p3;

  // ---------------------------------------------------------------- stage 4

  reg stat_upd_p4;
  reg [SLOT_W-1:0] stat_track_p4;
  reg [CTX_IDX_W-1:0] stat_ctx_p4;
  reg [COUNT_W-1:0] stat_count_p4;
  reg [SHIFT_W-1:0] stat_shift_p4;

  // ---------------------------------------------------------------- stage 5

  reg stat_upd_p5;
  reg [SLOT_W-1:0] stat_track_p5;
  reg [CTX_IDX_W-1:0] stat_ctx_p5;
  reg [COUNT_W-1:0] stat_count_p5;
  wire [MOM_W-1:0] stat_mom_p5;
  wire [JOB_W-1:0] stat_job_p5;
  wire stat_write_p5 = stat_upd_p5 && !track_bit(lregs_ctx_reset, stat_track_p5);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W+CTX_IDX_W-1:0] stat_entry_p5 = {stat_track_p5, stat_ctx_p5};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] stat_addr_p5 = stat_entry_p5[ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_upd_p3   <= 1'b0;
      stat_wrap_p3  <= 1'b0;
      stat_track_p3 <= {SLOT_W{1'b0}};
      stat_ctx_p3   <= {CTX_IDX_W{1'b0}};
      stat_used_p3  <= 1'b0;
      stat_k_p3     <= K_MIN;
      stat_upd_p4   <= 1'b0;
      stat_track_p4 <= {SLOT_W{1'b0}};
      stat_ctx_p4   <= {CTX_IDX_W{1'b0}};
      stat_count_p4 <= {COUNT_W{1'b0}};
      stat_shift_p4 <= {SHIFT_W{1'b0}};
      stat_upd_p5   <= 1'b0;
      stat_track_p5 <= {SLOT_W{1'b0}};
      stat_ctx_p5   <= {CTX_IDX_W{1'b0}};
      stat_count_p5 <= {COUNT_W{1'b0}};
    end else begin
      stat_upd_p3   <= stat_upd_p2 && !track_bit(lregs_ctx_reset, stat_track_p2);
      stat_wrap_p3  <= stat_wrap_p2;
      stat_track_p3 <= stat_track_p2;
      stat_ctx_p3   <= stat_ctx_p2;
      stat_used_p3  <= stat_used_p2;
      stat_k_p3     <= stat_k_p2;
      stat_upd_p4   <= stat_upd_p3 && !track_bit(lregs_ctx_reset, stat_track_p3);
      stat_track_p4 <= stat_track_p3;
      stat_ctx_p4   <= stat_ctx_p3;
      stat_count_p4 <= stat_count_p3;
      stat_shift_p4 <= stat_shift_p3;
      stat_upd_p5   <= stat_upd_p4 && !track_bit(lregs_ctx_reset, stat_track_p4);
      stat_track_p5 <= stat_track_p4;
      stat_ctx_p5   <= stat_ctx_p4;
      stat_count_p5 <= (stat_count_p4 == {COUNT_W{1'b1}}) ? stat_count_p4 : stat_count_p4 + 1'b1;
    end
  end

  // field updates: pre-scaled sample in stage 2, difference in 3, shift and sum in 4
  generate
    for (field = 0; field < NUM_FIELDS; field = field + 1) begin : g_field
      localparam integer W = (field < NUM_MEANS) ? MEAN_W : SQ_W;
      localparam integer F = (field < NUM_MEANS) ? MEAN_F : SQ_F;
      localparam integer LSB = (field < NUM_MEANS) ? field * MEAN_W :
          NUM_MEANS * MEAN_W + (field - NUM_MEANS) * SQ_W;
      localparam integer DW = W + 2;
      localparam integer JW = (field < NUM_MEANS) ? JOB_MEAN_W : JOB_SQ_W;
      localparam integer JLSB = (field < NUM_MEANS) ? field * JOB_MEAN_W :
          NUM_MEANS * JOB_MEAN_W + (field - NUM_MEANS) * JOB_SQ_W;

      wire signed [SAMPLE_W-1:0] sample = stat_sample_p2[field*SAMPLE_W+:SAMPLE_W];
      wire signed [DW-1:0] widened = {{(DW - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
      wire signed [DW-1:0] scaled = widened <<< F;
      wire [DW-1:0] half = (stat_shift_p3 == 0) ? {DW{1'b0}} :
          {{(DW - 1) {1'b0}}, 1'b1} << (stat_shift_p3 - 1'b1);
      reg signed [DW-1:0] pre_p3;
      reg signed [DW-1:0] diff_p4;
      reg signed [W-1:0] old_p4;
      reg signed [W-1:0] new_p5;

      // An empty context loads the sample, so its word is never read.
      wire signed [W-1:0] old_p3 = stat_used_p3 ? stat_rd_data_p3[LSB+:W] : {W{1'b0}};
      wire signed [DW-1:0] diff_p3 = pre_p3 - {{2{old_p3[W-1]}}, old_p3} + $signed(half);
      wire signed [DW-1:0] step_p4 = diff_p4 >>> stat_shift_p4;
      // a new value lies between the old one and the sample
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DW-1:0] sum_p4 = {{2{old_p4[W-1]}}, old_p4} + step_p4;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        pre_p3  <= scaled;
        diff_p4 <= diff_p3;
        old_p4  <= old_p3;
        new_p5  <= sum_p4[W-1:0];
      end

      assign stat_mom_p5[LSB+:W]   = new_p5;
      assign stat_job_p5[JLSB+:JW] = new_p5[W-1-:JW];
    end
  endgenerate

  // moments and count memory, read in stage 2 and written in stage 5
  rft_ram_1r1w #(
      .DEPTH(NUM_WORDS),
      .WIDTH(SHIFT_W + COUNT_W + MOM_W)
  ) u_moments (
      .clk(clk),
      .wr_en(stat_write_p5),
      .wr_addr(stat_addr_p5),
      .wr_data({count_length(stat_count_p5), stat_count_p5, stat_mom_p5}),
      .rd_en(stat_upd_p2),
      .rd_addr(stat_addr_p2),
      .rd_data(stat_rd_data_p3)
  );

  // used flags, cleared for the whole track by a context reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stat_used <= {(TPL * NUM_CTX) {1'b0}};
    else begin
      for (entry = 0; entry < TPL * NUM_CTX; entry = entry + 1) begin
        if (lregs_ctx_reset[entry/NUM_CTX]) stat_used[entry] <= 1'b0;
        else if (stat_write_p5 && ({stat_track_p5, stat_ctx_p5} == entry[SLOT_W+CTX_IDX_W-1:0]))
          stat_used[entry] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- target

  reg [TPL*TGT_DELTA_W-1:0] stat_delta1;
  reg [TPL*TGT_DELTA_W-1:0] stat_delta2;
  reg [TPL*REFRESH_W-1:0] stat_refresh;
  reg signed [ACC_W-1:0] stat_acc1_p2;
  reg signed [ACC_W-1:0] stat_acc2_p2;
  reg [SHIFT_W-1:0] stat_mu_p2;
  reg signed [ACC_W-1:0] stat_acc1_p3;
  reg signed [ACC_W-1:0] stat_acc2_p3;
  reg signed [TGT_W-1:0] stat_old1_p3;
  reg signed [TGT_W-1:0] stat_old2_p3;

  // The track's accumulators are picked a stage early, which is safe because
  // its previous word updated them at least two cycles before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_acc1_p2 <= {ACC_W{1'b0}};
      stat_acc2_p2 <= {ACC_W{1'b0}};
      stat_mu_p2   <= MU_MIN;
    end else begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        if (stat_track_p1 == trk[SLOT_W-1:0]) begin
          stat_acc1_p2 <= stat_acc1[trk*ACC_W+:ACC_W];
          stat_acc2_p2 <= stat_acc2[trk*ACC_W+:ACC_W];
          stat_mu_p2   <= stat_mu[trk*SHIFT_W+:SHIFT_W];
        end
      end
    end
  end

  always @* begin
    stat_acc1_p3 = {ACC_W{1'b0}};
    stat_acc2_p3 = {ACC_W{1'b0}};
    stat_old1_p3 = {TGT_W{1'b0}};
    stat_old2_p3 = {TGT_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_track_p3 == trk[SLOT_W-1:0]) begin
        stat_acc1_p3 = stat_acc1[trk*ACC_W+:ACC_W];
        stat_acc2_p3 = stat_acc2[trk*ACC_W+:ACC_W];
        stat_old1_p3 = stat_tgt1[trk*TGT_W+:TGT_W];
        stat_old2_p3 = stat_tgt2[trk*TGT_W+:TGT_W];
      end
    end
  end

  wire signed [TGT_W-1:0] stat_new1_p3 = acc_round(stat_acc1_p3);
  wire signed [TGT_W-1:0] stat_new2_p3 = acc_round(stat_acc2_p3);
  wire stat_commit_p3 = stat_wrap_p3 &&
      ((stat_new1_p3 != stat_old1_p3) || (stat_new2_p3 != stat_old2_p3));

  // solver turn, the solver names the track whose pending context it may take
  wire [SLOT_W-1:0] solve_track;
  wire solve_take;
  wire solve_lock;
  wire solve_refresh_read;
  reg [TPL-1:0] stat_pend_valid;
  reg [TPL*CTX_IDX_W-1:0] stat_pend_ctx;
  reg [TPL*JOB_W-1:0] stat_pend_mom;
  reg [REFRESH_W-1:0] stat_turn_refresh;
  reg stat_turn_pend;
  reg [CTX_IDX_W-1:0] stat_turn_ctx;
  reg [JOB_W-1:0] stat_turn_mom;
  reg [TPL*2*TGT_DELTA_W-1:0] stat_delta;

  always @* begin
    stat_turn_refresh = {REFRESH_W{1'b0}};
    stat_turn_pend = 1'b0;
    stat_turn_ctx = {CTX_IDX_W{1'b0}};
    stat_turn_mom = {JOB_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (solve_track == trk[SLOT_W-1:0]) begin
        stat_turn_refresh = stat_refresh[trk*REFRESH_W+:REFRESH_W];
        stat_turn_pend = stat_pend_valid[trk];
        stat_turn_ctx = stat_pend_ctx[trk*CTX_IDX_W+:CTX_IDX_W];
        stat_turn_mom = stat_pend_mom[trk*JOB_W+:JOB_W];
      end
    end
  end

  always @* begin
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      stat_delta[trk*2*TGT_DELTA_W+:2*TGT_DELTA_W] = {
        stat_delta2[trk*TGT_DELTA_W+:TGT_DELTA_W], stat_delta1[trk*TGT_DELTA_W+:TGT_DELTA_W]
      };
    end
  end

  reg [MIN_COUNT_W-1:0] stat_min_p5;

  always @* begin
    stat_min_p5 = {MIN_COUNT_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_track_p5 == trk[SLOT_W-1:0])
        stat_min_p5 = stat_min_count[trk*MIN_COUNT_W+:MIN_COUNT_W];
    end
  end

  wire stat_pend_locked_p5 = solve_lock && (solve_track == stat_track_p5);
  wire stat_pend_set_p5 = stat_write_p5 && !stat_pend_locked_p5 &&
      (stat_count_p5 >= {{(COUNT_W - MIN_COUNT_W) {1'b0}}, stat_min_p5});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_acc1 <= {(TPL * ACC_W) {1'b0}};
      stat_acc2 <= {(TPL * ACC_W) {1'b0}};
      stat_tgt1 <= {(TPL * TGT_W) {1'b0}};
      stat_tgt2 <= {(TPL * TGT_W) {1'b0}};
      stat_delta1 <= {(TPL * TGT_DELTA_W) {1'b0}};
      stat_delta2 <= {(TPL * TGT_DELTA_W) {1'b0}};
      stat_refresh <= {(TPL * REFRESH_W) {1'b0}};
      stat_pend_valid <= {TPL{1'b0}};
    end else begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        // accumulators and committed target
        if (!stat_tgt_en[trk]) begin
          stat_acc1[trk*ACC_W+:ACC_W] <= {lregs_det_target[trk*REG_W+TGT_W+:TGT_W], {ACC_F{1'b0}}};
          stat_acc2[trk*ACC_W+:ACC_W] <= {
            lregs_det_target[trk*REG_W+2*TGT_W+:TGT_W], {ACC_F{1'b0}}
          };
          stat_tgt1[trk*TGT_W+:TGT_W] <= lregs_det_target[trk*REG_W+TGT_W+:TGT_W];
          stat_tgt2[trk*TGT_W+:TGT_W] <= lregs_det_target[trk*REG_W+2*TGT_W+:TGT_W];
          stat_delta1[trk*TGT_DELTA_W+:TGT_DELTA_W] <= {TGT_DELTA_W{1'b0}};
          stat_delta2[trk*TGT_DELTA_W+:TGT_DELTA_W] <= {TGT_DELTA_W{1'b0}};
        end else begin
          if (stat_lms_p2 && (stat_track_p2 == trk[SLOT_W-1:0])) begin
            stat_acc1[trk*ACC_W+:ACC_W] <= lms_step(
                stat_acc1_p2, stat_lms_bits_p2[0], stat_r0_p2, stat_mu_p2
            );
            stat_acc2[trk*ACC_W+:ACC_W] <= lms_step(
                stat_acc2_p2, stat_lms_bits_p2[1], stat_r0_p2, stat_mu_p2
            );
          end
          if (stat_commit_p3 && (stat_track_p3 == trk[SLOT_W-1:0])) begin
            stat_tgt1[trk*TGT_W+:TGT_W] <= stat_new1_p3;
            stat_tgt2[trk*TGT_W+:TGT_W] <= stat_new2_p3;
            stat_delta1[trk*TGT_DELTA_W+:TGT_DELTA_W] <= {stat_new1_p3[TGT_W-1], stat_new1_p3} -
                {stat_old1_p3[TGT_W-1], stat_old1_p3};
            stat_delta2[trk*TGT_DELTA_W+:TGT_DELTA_W] <= {stat_new2_p3[TGT_W-1], stat_new2_p3} -
                {stat_old2_p3[TGT_W-1], stat_old2_p3};
          end
        end

        // refresh count
        if (lregs_ctx_reset[trk] || !stat_ctx_en[trk])
          stat_refresh[trk*REFRESH_W+:REFRESH_W] <= {REFRESH_W{1'b0}};
        else if (stat_commit_p3 && (stat_track_p3 == trk[SLOT_W-1:0]))
          stat_refresh[trk*REFRESH_W+:REFRESH_W] <= REFRESH_ALL;
        else if (solve_refresh_read && (solve_track == trk[SLOT_W-1:0]))
          stat_refresh[trk*REFRESH_W+:REFRESH_W] <= stat_turn_refresh - 1'b1;

        // pending context
        if (lregs_ctx_reset[trk]) stat_pend_valid[trk] <= 1'b0;
        else if (stat_pend_set_p5 && (stat_track_p5 == trk[SLOT_W-1:0]))
          stat_pend_valid[trk] <= 1'b1;
        else if (solve_take && (solve_track == trk[SLOT_W-1:0])) stat_pend_valid[trk] <= 1'b0;
      end
    end
  end

  // pending moments, read only while their valid flag is set
  always @(posedge clk) begin
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (stat_pend_set_p5 && (stat_track_p5 == trk[SLOT_W-1:0])) begin
        stat_pend_ctx[trk*CTX_IDX_W+:CTX_IDX_W] <= stat_ctx_p5;
        stat_pend_mom[trk*JOB_W+:JOB_W] <= stat_job_p5;
      end
    end
  end

  // ---------------------------------------------------------------- solver

  wire stat_singular;
  wire [SLOT_W-1:0] stat_singular_track;

  rft_stat_solve #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .stat_ctx_en(stat_ctx_en),
      .turn_pend(stat_turn_pend),
      .turn_refresh(stat_turn_refresh),
      .turn_ctx(stat_turn_ctx),
      .turn_moments(stat_turn_mom),
      .stat_delta(stat_delta),
      .stat_commit_target(stat_commit_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .solve_track(solve_track),
      .solve_take(solve_take),
      .solve_lock(solve_lock),
      .solve_refresh_read(solve_refresh_read),
      .stat_rd_ctx(stat_rd_ctx),
      .stat_ps_we(stat_ps_we),
      .stat_ps_track(stat_ps_track),
      .stat_ps_ctx(stat_ps_ctx),
      .stat_ps_p1(stat_ps_p1),
      .stat_ps_p2(stat_ps_p2),
      .stat_ps_add(stat_ps_add),
      .stat_ps_weight(stat_ps_weight),
      .stat_ps_tb0(stat_ps_tb0),
      .stat_ps_tb1(stat_ps_tb1),
      .stat_singular(stat_singular),
      .stat_singular_track(stat_singular_track)
  );

  assign stat_event = {{(EVT_W - 1) {1'b0}}, stat_singular} << EVT_SINGULAR;
  assign stat_event_track = stat_singular_track;

endmodule

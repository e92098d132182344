// Detector parameter store: 16 contexts and 32 branch constants per track.
// The store is a ring of four entries that advances every cycle. A track's
// entry passes the write point in the cycle in which the track's slot is at
// the detector input, and register commits, engine updates, context resets
// and read-back all happen there, so a step never sees half of a write.
module rft_sova_pstore #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    eq_track,
    lregs_det_cfg,
    lregs_det_target,
    lregs_ctx_reset,
    lregs_ureg_req,
    lregs_ureg_write,
    lregs_ureg_track,
    lregs_ureg_addr,
    lregs_ureg_wdata,
    pstore_reg_ack,
    pstore_reg_rdata,
    upd_valid,
    upd_track,
    upd_ctx,
    upd_p1,
    upd_p2,
    upd_add,
    upd_weight,
    upd_tb0,
    upd_tb1,
    stat_rd_ctx,
    pstore_stat_p1,
    pstore_stat_p2,
    pstore_stat_add,
    pstore_stat_weight,
    pstore_stat_tb0,
    pstore_stat_tb1,
    pstore_pred_s0,
    pstore_tb_s1,
    pstore_weight_s2,
    pstore_add_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer CTX_IDX_W = 4;
  localparam integer BR_IDX_W = 5;
  localparam integer FIELD_IDX_W = 2;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer CTX_W = 2 * PRED_W + ADD_W + WEIGHT_W;
  localparam integer PAIR_W = 2 * TB_W;
  localparam integer PRED_PAIR_W = 2 * PRED_W;
  localparam integer FIELD_W = 8;
  localparam integer SEL_W = 7;
  localparam integer NUM_EUCLID = 8;
  localparam integer LN_W = 11;
  localparam [LN_W-1:0] LN_ROUND = 11'd4;

  // DET_CFG and DET_TARGET fields
  localparam integer F_CFG_EUCLID_WEIGHT = 4;
  localparam integer F_TGT_T0 = 0;
  localparam integer F_TGT_T1 = 8;
  localparam integer F_TGT_T2 = 16;

  // entry layout of one context
  localparam integer F_P1 = 0;
  localparam integer F_P2 = F_P1 + PRED_W;
  localparam integer F_ADD = F_P2 + PRED_W;
  localparam integer F_WEIGHT = F_ADD + ADD_W;

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] eq_track;
  // only the Euclidean weight and the target are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_det_cfg;
  input wire [TPL*REG_W-1:0] lregs_det_target;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] lregs_ctx_reset;
  input wire lregs_ureg_req;
  input wire lregs_ureg_write;
  input wire [SLOT_W-1:0] lregs_ureg_track;
  input wire [REG_OFS_W-1:0] lregs_ureg_addr;
  // only the low field of a register is stored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W-1:0] lregs_ureg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg pstore_reg_ack;
  output reg [REG_W-1:0] pstore_reg_rdata;
  input wire upd_valid;
  input wire [SLOT_W-1:0] upd_track;
  input wire [CTX_IDX_W-1:0] upd_ctx;
  input wire [PRED_W-1:0] upd_p1;
  input wire [PRED_W-1:0] upd_p2;
  input wire [ADD_W-1:0] upd_add;
  input wire [WEIGHT_W-1:0] upd_weight;
  input wire [TB_W-1:0] upd_tb0;
  input wire [TB_W-1:0] upd_tb1;
  input wire [CTX_IDX_W-1:0] stat_rd_ctx;
  output wire [PRED_W-1:0] pstore_stat_p1;
  output wire [PRED_W-1:0] pstore_stat_p2;
  output wire [ADD_W-1:0] pstore_stat_add;
  output wire [WEIGHT_W-1:0] pstore_stat_weight;
  output wire [TB_W-1:0] pstore_stat_tb0;
  output wire [TB_W-1:0] pstore_stat_tb1;
  output wire [NUM_CTX*PRED_PAIR_W-1:0] pstore_pred_s0;
  output wire [NUM_BRANCH*TB_W-1:0] pstore_tb_s1;
  output wire [NUM_CTX*WEIGHT_W-1:0] pstore_weight_s2;
  output wire [NUM_CTX*ADD_W-1:0] pstore_add_s3;

  integer trk;
  genvar ctx;
  genvar pat;

  // request decode
  wire pstore_hit_stage = (lregs_ureg_addr >= R_DET_STAGE_P1) && (lregs_ureg_addr <= R_DET_STAGE_TB1);
  wire pstore_hit_commit = (lregs_ureg_addr == R_DET_COMMIT);
  wire pstore_hit_ctx = (lregs_ureg_addr[11:8] == R_DET_CTX_BASE[11:8]);
  wire pstore_hit_tb = (lregs_ureg_addr[11:7] == R_DET_TB_BASE[11:7]);
  wire pstore_req = lregs_ureg_req && (pstore_hit_stage || pstore_hit_commit || pstore_hit_ctx ||
      pstore_hit_tb);
  wire pstore_req_deferred = lregs_ureg_write ? pstore_hit_commit : (pstore_hit_ctx || pstore_hit_tb);

  // stage registers per track
  reg [TPL*CTX_W-1:0] pstore_stage_ctx;
  reg [TPL*PAIR_W-1:0] pstore_stage_tb;
  reg [CTX_W-1:0] pstore_stage_ctx_req;
  reg [PAIR_W-1:0] pstore_stage_tb_req;
  reg [CTX_W-1:0] pstore_stage_ctx_pend;
  reg [PAIR_W-1:0] pstore_stage_tb_pend;
  reg [REG_W-1:0] pstore_stage_rdata;

  // pending commit or read-back
  reg pstore_pend_commit;
  reg pstore_pend_read;
  reg [SLOT_W-1:0] pstore_pend_track;
  reg [CTX_IDX_W-1:0] pstore_pend_ctx;
  reg [SEL_W-1:0] pstore_pend_sel;

  always @* begin
    pstore_stage_ctx_req  = {CTX_W{1'b0}};
    pstore_stage_tb_req   = {PAIR_W{1'b0}};
    pstore_stage_ctx_pend = {CTX_W{1'b0}};
    pstore_stage_tb_pend  = {PAIR_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (lregs_ureg_track == trk[SLOT_W-1:0]) begin
        pstore_stage_ctx_req = pstore_stage_ctx[trk*CTX_W+:CTX_W];
        pstore_stage_tb_req  = pstore_stage_tb[trk*PAIR_W+:PAIR_W];
      end
      if (pstore_pend_track == trk[SLOT_W-1:0]) begin
        pstore_stage_ctx_pend = pstore_stage_ctx[trk*CTX_W+:CTX_W];
        pstore_stage_tb_pend  = pstore_stage_tb[trk*PAIR_W+:PAIR_W];
      end
    end
  end

  always @* begin
    case (lregs_ureg_addr)
      R_DET_STAGE_P1:
      pstore_stage_rdata = {{(REG_W - PRED_W) {1'b0}}, pstore_stage_ctx_req[F_P1+:PRED_W]};
      R_DET_STAGE_P2:
      pstore_stage_rdata = {{(REG_W - PRED_W) {1'b0}}, pstore_stage_ctx_req[F_P2+:PRED_W]};
      R_DET_STAGE_ADD:
      pstore_stage_rdata = {{(REG_W - ADD_W) {1'b0}}, pstore_stage_ctx_req[F_ADD+:ADD_W]};
      R_DET_STAGE_WEIGHT:
      pstore_stage_rdata = {{(REG_W - WEIGHT_W) {1'b0}}, pstore_stage_ctx_req[F_WEIGHT+:WEIGHT_W]};
      R_DET_STAGE_TB0: pstore_stage_rdata = {{(REG_W - TB_W) {1'b0}}, pstore_stage_tb_req[0+:TB_W]};
      R_DET_STAGE_TB1:
      pstore_stage_rdata = {{(REG_W - TB_W) {1'b0}}, pstore_stage_tb_req[TB_W+:TB_W]};
      default: pstore_stage_rdata = {REG_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pstore_stage_ctx <= {(TPL * CTX_W) {1'b0}};
      pstore_stage_tb  <= {(TPL * PAIR_W) {1'b0}};
    end else if (pstore_req && lregs_ureg_write && pstore_hit_stage) begin
      for (trk = 0; trk < TPL; trk = trk + 1) begin
        if (lregs_ureg_track == trk[SLOT_W-1:0]) begin
          case (lregs_ureg_addr)
            R_DET_STAGE_P1:
            pstore_stage_ctx[trk*CTX_W+F_P1+:PRED_W] <= lregs_ureg_wdata[PRED_W-1:0];
            R_DET_STAGE_P2:
            pstore_stage_ctx[trk*CTX_W+F_P2+:PRED_W] <= lregs_ureg_wdata[PRED_W-1:0];
            R_DET_STAGE_ADD:
            pstore_stage_ctx[trk*CTX_W+F_ADD+:ADD_W] <= lregs_ureg_wdata[ADD_W-1:0];
            R_DET_STAGE_WEIGHT:
            pstore_stage_ctx[trk*CTX_W+F_WEIGHT+:WEIGHT_W] <= lregs_ureg_wdata[WEIGHT_W-1:0];
            R_DET_STAGE_TB0: pstore_stage_tb[trk*PAIR_W+:TB_W] <= lregs_ureg_wdata[TB_W-1:0];
            R_DET_STAGE_TB1: pstore_stage_tb[trk*PAIR_W+TB_W+:TB_W] <= lregs_ureg_wdata[TB_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // write point, engine updates go ahead of a pending commit
  wire pstore_upd_hit = upd_valid && (upd_track == eq_track);
  wire pstore_commit_hit = pstore_pend_commit && (pstore_pend_track == eq_track) && !pstore_upd_hit;
  wire pstore_read_hit = pstore_pend_read && (pstore_pend_track == eq_track);
  wire pstore_wr_en = pstore_upd_hit || pstore_commit_hit;
  wire [CTX_IDX_W-1:0] pstore_wr_ctx = pstore_upd_hit ? upd_ctx : pstore_pend_ctx;
  wire [     CTX_W-1:0] pstore_wr_ctx_data = pstore_upd_hit ? {upd_weight, upd_add, upd_p2, upd_p1} :
      pstore_stage_ctx_pend;
  wire [PAIR_W-1:0] pstore_wr_tb_data = pstore_upd_hit ? {upd_tb1, upd_tb0} : pstore_stage_tb_pend;

  // context resets wait for the track's entry at the write point
  reg [TPL-1:0] pstore_reset_pend;
  reg [TPL-1:0] pstore_slot_hot;
  reg [WEIGHT_W-1:0] pstore_euclid_weight;
  reg [3*TGT_W-1:0] pstore_target;
  wire pstore_reset_hit = |(pstore_reset_pend & pstore_slot_hot);

  always @* begin
    pstore_slot_hot = {TPL{1'b0}};
    pstore_euclid_weight = {WEIGHT_W{1'b0}};
    pstore_target = {(3 * TGT_W) {1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (eq_track == trk[SLOT_W-1:0]) begin
        pstore_slot_hot[trk] = 1'b1;
        pstore_euclid_weight = lregs_det_cfg[trk*REG_W+F_CFG_EUCLID_WEIGHT+:WEIGHT_W];
        pstore_target = lregs_det_target[trk*REG_W+:3*TGT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pstore_reset_pend <= {TPL{1'b0}};
    else pstore_reset_pend <= (pstore_reset_pend & ~pstore_slot_hot) | lregs_ctx_reset;
  end

  // Euclidean branch constants of the three newest bits. Patterns with
  // a_k = -1 are the negated mirror of those with a_k = +1, so only four
  // sums are formed.
  wire signed [TB_W-1:0] pstore_t0 = {
    {(TB_W - TGT_W) {pstore_target[F_TGT_T0+TGT_W-1]}}, pstore_target[F_TGT_T0+:TGT_W]
  };
  wire signed [TB_W-1:0] pstore_t1 = {
    {(TB_W - TGT_W) {pstore_target[F_TGT_T1+TGT_W-1]}}, pstore_target[F_TGT_T1+:TGT_W]
  };
  wire signed [TB_W-1:0] pstore_t2 = {
    {(TB_W - TGT_W) {pstore_target[F_TGT_T2+TGT_W-1]}}, pstore_target[F_TGT_T2+:TGT_W]
  };
  wire signed [TB_W-1:0] pstore_t12_sum = pstore_t1 + pstore_t2;
  wire signed [TB_W-1:0] pstore_t12_diff = pstore_t1 - pstore_t2;
  // Additive term of the Euclidean weight, 16 ln(16 sigma^2) for sigma^2 =
  // 16 2^S / M, so that reset contexts sit on the scale of solved ones.
  reg [LN_W-1:0] pstore_ln_shift;
  reg [LN_W-1:0] pstore_ln_mant;

  always @* begin
    case (pstore_euclid_weight[WMANT_W+:WSHIFT_W])
      4'd0: pstore_ln_shift = 11'd710;
      4'd1: pstore_ln_shift = 11'd799;
      4'd2: pstore_ln_shift = 11'd887;
      4'd3: pstore_ln_shift = 11'd976;
      4'd4: pstore_ln_shift = 11'd1065;
      4'd5: pstore_ln_shift = 11'd1153;
      4'd6: pstore_ln_shift = 11'd1242;
      4'd7: pstore_ln_shift = 11'd1331;
      4'd8: pstore_ln_shift = 11'd1420;
      4'd9: pstore_ln_shift = 11'd1508;
      4'd10: pstore_ln_shift = 11'd1597;
      4'd11: pstore_ln_shift = 11'd1686;
      4'd12: pstore_ln_shift = 11'd1774;
      4'd13: pstore_ln_shift = 11'd1863;
      4'd14: pstore_ln_shift = 11'd1952;
      4'd15: pstore_ln_shift = 11'd2041;
      default: pstore_ln_shift = 11'd0;
    endcase
    case (pstore_euclid_weight[0+:WMANT_W])
      4'd1: pstore_ln_mant = 11'd0;
      4'd2: pstore_ln_mant = 11'd89;
      4'd3: pstore_ln_mant = 11'd141;
      4'd4: pstore_ln_mant = 11'd177;
      4'd5: pstore_ln_mant = 11'd206;
      4'd6: pstore_ln_mant = 11'd229;
      4'd7: pstore_ln_mant = 11'd249;
      4'd8: pstore_ln_mant = 11'd266;
      4'd9: pstore_ln_mant = 11'd281;
      4'd10: pstore_ln_mant = 11'd295;
      4'd11: pstore_ln_mant = 11'd307;
      4'd12: pstore_ln_mant = 11'd318;
      4'd13: pstore_ln_mant = 11'd328;
      4'd14: pstore_ln_mant = 11'd338;
      4'd15: pstore_ln_mant = 11'd347;
      default: pstore_ln_mant = 11'd0;
    endcase
  end

  // The sum lies in 367 to 2045, so neither limit of the definition is
  // reached, and its three fraction bits drop out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LN_W-1:0] pstore_ln_sum = pstore_ln_shift - pstore_ln_mant + LN_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADD_W-1:0] pstore_euclid_add = (pstore_euclid_weight[0+:WMANT_W] == {WMANT_W{1'b0}}) ?
      {ADD_W{1'b0}} : pstore_ln_sum[LN_W-1:3];

  wire [NUM_EUCLID*TB_W-1:0] pstore_euclid_tb;
  wire [CTX_W-1:0] pstore_euclid_ctx = {
    pstore_euclid_weight, pstore_euclid_add, {(2 * PRED_W) {1'b0}}
  };

  assign pstore_euclid_tb[7*TB_W+:TB_W] = pstore_t0 + pstore_t12_sum;
  assign pstore_euclid_tb[6*TB_W+:TB_W] = pstore_t0 + pstore_t12_diff;
  assign pstore_euclid_tb[5*TB_W+:TB_W] = pstore_t0 - pstore_t12_diff;
  assign pstore_euclid_tb[4*TB_W+:TB_W] = pstore_t0 - pstore_t12_sum;

  generate
    for (pat = 0; pat < NUM_EUCLID / 2; pat = pat + 1) begin : g_mirror
      assign pstore_euclid_tb[pat*TB_W+:TB_W] = -pstore_euclid_tb[(NUM_EUCLID-1-pat)*TB_W+:TB_W];
    end
  endgenerate

  // store ring, q0 is read by s0, q1 by s1, q2 by s2 and q3 by s3
  reg  [ NUM_CTX*CTX_W-1:0] pstore_ctx_q0;
  reg  [ NUM_CTX*CTX_W-1:0] pstore_ctx_q1;
  reg  [ NUM_CTX*CTX_W-1:0] pstore_ctx_q2;
  reg  [ NUM_CTX*CTX_W-1:0] pstore_ctx_q3;
  reg  [NUM_CTX*PAIR_W-1:0] pstore_tb_q0;
  reg  [NUM_CTX*PAIR_W-1:0] pstore_tb_q1;
  reg  [NUM_CTX*PAIR_W-1:0] pstore_tb_q2;
  reg  [NUM_CTX*PAIR_W-1:0] pstore_tb_q3;
  wire [ NUM_CTX*CTX_W-1:0] pstore_ctx_next;
  wire [NUM_CTX*PAIR_W-1:0] pstore_tb_next;

  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_ctx
      localparam integer PAT = ctx / 2;

      // A context reset is applied after a commit or engine write that meets
      // it at the write point, so it overwrites them.
      wire write = pstore_wr_en && (pstore_wr_ctx == ctx[CTX_IDX_W-1:0]);
      wire [TB_W-1:0] euclid_tb = pstore_euclid_tb[PAT*TB_W+:TB_W];

      assign pstore_ctx_next[ctx*CTX_W+:CTX_W] = pstore_reset_hit ? pstore_euclid_ctx :
          write ? pstore_wr_ctx_data : pstore_ctx_q3[ctx*CTX_W+:CTX_W];
      assign pstore_tb_next[ctx*PAIR_W+:PAIR_W] = pstore_reset_hit ? {euclid_tb, euclid_tb} :
          write ? pstore_wr_tb_data : pstore_tb_q3[ctx*PAIR_W+:PAIR_W];
      assign pstore_pred_s0[ctx*PRED_PAIR_W+:PRED_PAIR_W] = pstore_ctx_q0[ctx*CTX_W+F_P1+:PRED_PAIR_W];
      assign pstore_weight_s2[ctx*WEIGHT_W+:WEIGHT_W] = pstore_ctx_q2[ctx*CTX_W+F_WEIGHT+:WEIGHT_W];
      assign pstore_add_s3[ctx*ADD_W+:ADD_W] = pstore_ctx_q3[ctx*CTX_W+F_ADD+:ADD_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pstore_ctx_q0 <= {(NUM_CTX * CTX_W) {1'b0}};
      pstore_ctx_q1 <= {(NUM_CTX * CTX_W) {1'b0}};
      pstore_ctx_q2 <= {(NUM_CTX * CTX_W) {1'b0}};
      pstore_ctx_q3 <= {(NUM_CTX * CTX_W) {1'b0}};
      pstore_tb_q0  <= {(NUM_CTX * PAIR_W) {1'b0}};
      pstore_tb_q1  <= {(NUM_CTX * PAIR_W) {1'b0}};
      pstore_tb_q2  <= {(NUM_CTX * PAIR_W) {1'b0}};
      pstore_tb_q3  <= {(NUM_CTX * PAIR_W) {1'b0}};
    end else begin
      pstore_ctx_q0 <= pstore_ctx_next;
      pstore_ctx_q1 <= pstore_ctx_q0;
      pstore_ctx_q2 <= pstore_ctx_q1;
      pstore_ctx_q3 <= pstore_ctx_q2;
      pstore_tb_q0  <= pstore_tb_next;
      pstore_tb_q1  <= pstore_tb_q0;
      pstore_tb_q2  <= pstore_tb_q1;
      pstore_tb_q3  <= pstore_tb_q2;
    end
  end

  assign pstore_tb_s1 = pstore_tb_q1;

  // engine read-back of the entry at the write point
  wire [ CTX_W-1:0] pstore_stat_ctx = pstore_ctx_q3[stat_rd_ctx*CTX_W+:CTX_W];
  wire [PAIR_W-1:0] pstore_stat_pair = pstore_tb_q3[stat_rd_ctx*PAIR_W+:PAIR_W];

  assign pstore_stat_p1 = pstore_stat_ctx[F_P1+:PRED_W];
  assign pstore_stat_p2 = pstore_stat_ctx[F_P2+:PRED_W];
  assign pstore_stat_add = pstore_stat_ctx[F_ADD+:ADD_W];
  assign pstore_stat_weight = pstore_stat_ctx[F_WEIGHT+:WEIGHT_W];
  assign pstore_stat_tb0 = pstore_stat_pair[0+:TB_W];
  assign pstore_stat_tb1 = pstore_stat_pair[TB_W+:TB_W];

  // read-back of the entry leaving the write point
  wire [CTX_IDX_W-1:0] pstore_rd_ctx = pstore_pend_sel[FIELD_IDX_W+:CTX_IDX_W];
  wire [FIELD_IDX_W-1:0] pstore_rd_field = pstore_pend_sel[FIELD_IDX_W-1:0];
  wire [BR_IDX_W-1:0] pstore_rd_br = pstore_pend_sel[BR_IDX_W-1:0];
  wire pstore_rd_is_ctx = pstore_pend_sel[SEL_W-1];
  wire [FIELD_W-1:0] pstore_rd_ctx_field = pstore_ctx_next[pstore_rd_ctx*CTX_W+pstore_rd_field*FIELD_W+:FIELD_W];
  wire [TB_W-1:0] pstore_rd_tb = pstore_tb_next[pstore_rd_br*TB_W+:TB_W];
  wire [REG_W-1:0] pstore_rd_data = pstore_rd_is_ctx ? {{(REG_W - FIELD_W) {1'b0}}, pstore_rd_ctx_field} :
      {{(REG_W - TB_W) {1'b0}}, pstore_rd_tb};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pstore_pend_commit <= 1'b0;
      pstore_pend_read   <= 1'b0;
      pstore_pend_track  <= {SLOT_W{1'b0}};
      pstore_pend_ctx    <= {CTX_IDX_W{1'b0}};
      pstore_pend_sel    <= {SEL_W{1'b0}};
    end else begin
      if (pstore_req && pstore_req_deferred) begin
        pstore_pend_commit <= lregs_ureg_write;
        pstore_pend_read   <= !lregs_ureg_write;
        pstore_pend_track  <= lregs_ureg_track;
        pstore_pend_ctx    <= lregs_ureg_wdata[CTX_IDX_W-1:0];
        pstore_pend_sel    <= lregs_ureg_addr[2+:SEL_W];
      end else begin
        if (pstore_commit_hit) pstore_pend_commit <= 1'b0;
        if (pstore_read_hit) pstore_pend_read <= 1'b0;
      end
    end
  end

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pstore_reg_ack   <= 1'b0;
      pstore_reg_rdata <= {REG_W{1'b0}};
    end else begin
      pstore_reg_ack <= (pstore_req && !pstore_req_deferred) || pstore_commit_hit || pstore_read_hit;
      if (pstore_req && !pstore_req_deferred)
        pstore_reg_rdata <= lregs_ureg_write ? {REG_W{1'b0}} : pstore_stage_rdata;
      else if (pstore_read_hit) pstore_reg_rdata <= pstore_rd_data;
      else pstore_reg_rdata <= {REG_W{1'b0}};
    end
  end

endmodule

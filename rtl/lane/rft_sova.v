// Soft-output detector of one lane: branch metrics, parameter store, ACS ring
// and the survivor, traceback and retiming back half.
module rft_sova #(
    parameter integer TRACKS_PER_LANE = 4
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
    lregs_ctx_reset,
    lregs_ureg_req,
    lregs_ureg_write,
    lregs_ureg_track,
    lregs_ureg_addr,
    lregs_ureg_wdata,
    sova_reg_ack,
    sova_reg_rdata,
    stat_ps_we,
    stat_ps_track,
    stat_ps_ctx,
    stat_ps_p1,
    stat_ps_p2,
    stat_ps_add,
    stat_ps_weight,
    stat_ps_tb0,
    stat_ps_tb1,
    stat_rd_ctx,
    pstore_stat_p1,
    pstore_stat_p2,
    pstore_stat_add,
    pstore_stat_weight,
    pstore_stat_tb0,
    pstore_stat_tb1,
    sova_valid,
    sova_track,
    sova_bit,
    sova_rel,
    sova_y,
    sova_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer CTX_IDX_W = 4;
  localparam integer BM_W = 12;
  localparam integer PRED_PAIR_W = 2 * PRED_W;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer DSHIFT_W = 4;
  localparam integer STATE_W = 4;

  // The detector input is 13 cycles behind the front end's output (gain 1,
  // timing recovery 8, equalizer 4), and the branch metrics take 5 more.
  // These fix the slot that every stage holds in reset.
  localparam integer IN_STAGE = 13;
  localparam integer BMU_LATENCY = 5;

  input wire clk;
  input wire rst_n;
  input wire eq_valid;
  input wire [SLOT_W-1:0] eq_track;
  input wire [Y_W-1:0] eq_y;
  input wire [FLAG_W-1:0] eq_flags;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_det_cfg;
  input wire [TPL*REG_W-1:0] lregs_det_target;
  input wire [TPL-1:0] lregs_ctx_reset;
  input wire lregs_ureg_req;
  input wire lregs_ureg_write;
  input wire [SLOT_W-1:0] lregs_ureg_track;
  input wire [REG_OFS_W-1:0] lregs_ureg_addr;
  input wire [REG_W-1:0] lregs_ureg_wdata;
  output wire sova_reg_ack;
  output wire [REG_W-1:0] sova_reg_rdata;
  input wire stat_ps_we;
  input wire [SLOT_W-1:0] stat_ps_track;
  input wire [CTX_IDX_W-1:0] stat_ps_ctx;
  input wire [PRED_W-1:0] stat_ps_p1;
  input wire [PRED_W-1:0] stat_ps_p2;
  input wire [ADD_W-1:0] stat_ps_add;
  input wire [WEIGHT_W-1:0] stat_ps_weight;
  input wire [TB_W-1:0] stat_ps_tb0;
  input wire [TB_W-1:0] stat_ps_tb1;
  input wire [CTX_IDX_W-1:0] stat_rd_ctx;
  output wire [PRED_W-1:0] pstore_stat_p1;
  output wire [PRED_W-1:0] pstore_stat_p2;
  output wire [ADD_W-1:0] pstore_stat_add;
  output wire [WEIGHT_W-1:0] pstore_stat_weight;
  output wire [TB_W-1:0] pstore_stat_tb0;
  output wire [TB_W-1:0] pstore_stat_tb1;
  output wire sova_valid;
  output wire [SLOT_W-1:0] sova_track;
  output wire sova_bit;
  output wire [REL_W-1:0] sova_rel;
  output wire [Y_W-1:0] sova_y;
  output wire [FLAG_W-1:0] sova_flags;

  // store taps
  wire [NUM_CTX*PRED_PAIR_W-1:0] pstore_pred_s0;
  wire [    NUM_BRANCH*TB_W-1:0] pstore_tb_s1;
  wire [   NUM_CTX*WEIGHT_W-1:0] pstore_weight_s2;
  wire [      NUM_CTX*ADD_W-1:0] pstore_add_s3;

  // branch metrics
  wire                           bmu_valid;
  wire [             SLOT_W-1:0] bmu_track;
  wire [    NUM_BRANCH*BM_W-1:0] bmu_metric;
  wire [                Y_W-1:0] bmu_y;
  wire [             FLAG_W-1:0] bmu_flags;
  wire                           bmu_restart;
  wire [           DSHIFT_W-1:0] bmu_delta_shift;

  // finished steps
  wire                           acs_valid;
  wire [             SLOT_W-1:0] acs_track;
  wire [            NUM_CTX-1:0] acs_dec;
  wire [      NUM_CTX*REL_W-1:0] acs_delta;
  wire [                Y_W-1:0] acs_y;
  wire [             FLAG_W-1:0] acs_flags;
  wire [            STATE_W-1:0] acs_best;
  wire                           acs_restart;

  rft_sova_bmu #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .IN_STAGE(IN_STAGE)
  ) u_bmu (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(lregs_det_target),
      .pstore_pred_s0(pstore_pred_s0),
      .pstore_tb_s1(pstore_tb_s1),
      .pstore_weight_s2(pstore_weight_s2),
      .pstore_add_s3(pstore_add_s3),
      .bmu_valid(bmu_valid),
      .bmu_track(bmu_track),
      .bmu_metric(bmu_metric),
      .bmu_y(bmu_y),
      .bmu_flags(bmu_flags),
      .bmu_restart(bmu_restart),
      .bmu_delta_shift(bmu_delta_shift)
  );

  rft_sova_pstore #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_pstore (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(lregs_det_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .pstore_reg_ack(sova_reg_ack),
      .pstore_reg_rdata(sova_reg_rdata),
      .upd_valid(stat_ps_we),
      .upd_track(stat_ps_track),
      .upd_ctx(stat_ps_ctx),
      .upd_p1(stat_ps_p1),
      .upd_p2(stat_ps_p2),
      .upd_add(stat_ps_add),
      .upd_weight(stat_ps_weight),
      .upd_tb0(stat_ps_tb0),
      .upd_tb1(stat_ps_tb1),
      .stat_rd_ctx(stat_rd_ctx),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .pstore_pred_s0(pstore_pred_s0),
      .pstore_tb_s1(pstore_tb_s1),
      .pstore_weight_s2(pstore_weight_s2),
      .pstore_add_s3(pstore_add_s3)
  );

  rft_sova_acs #(
      .IN_STAGE(IN_STAGE + BMU_LATENCY)
  ) u_acs (
      .clk(clk),
      .rst_n(rst_n),
      .bmu_valid(bmu_valid),
      .bmu_track(bmu_track),
      .bmu_metric(bmu_metric),
      .bmu_y(bmu_y),
      .bmu_flags(bmu_flags),
      .bmu_restart(bmu_restart),
      .bmu_delta_shift(bmu_delta_shift),
      .acs_valid(acs_valid),
      .acs_track(acs_track),
      .acs_dec(acs_dec),
      .acs_delta(acs_delta),
      .acs_y(acs_y),
      .acs_flags(acs_flags),
      .acs_best(acs_best),
      .acs_restart(acs_restart)
  );

  rft_sova_back #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_back (
      .clk(clk),
      .rst_n(rst_n),
      .acs_valid(acs_valid),
      .acs_track(acs_track),
      .acs_dec(acs_dec),
      .acs_delta(acs_delta),
      .acs_y(acs_y),
      .acs_flags(acs_flags),
      .acs_best(acs_best),
      .acs_restart(acs_restart),
      .sova_valid(sova_valid),
      .sova_track(sova_track),
      .sova_bit(sova_bit),
      .sova_rel(sova_rel),
      .sova_y(sova_y),
      .sova_flags(sova_flags)
  );

endmodule

// Soft-output detector of one lane: branch metrics, parameter store, ACS ring
// and the survivor, traceback and retiming back half.
module rft_sova #(
    parameter integer TRACKS_PER_LANE = 4
) (
    input wire clk,
    input wire rst_n,

    // equalized samples
    input wire       eq_valid,
    input wire [1:0] eq_track,
    input wire [7:0] eq_y,
    input wire [3:0] eq_flags,

    // per-track registers
    input wire [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_det_cfg,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_det_target,
    input wire [   TRACKS_PER_LANE-1:0] lregs_ctx_reset,

    // unit register bus
    input  wire        lregs_ureg_req,
    input  wire        lregs_ureg_write,
    input  wire [ 1:0] lregs_ureg_track,
    input  wire [11:0] lregs_ureg_addr,
    input  wire [31:0] lregs_ureg_wdata,
    output wire        sova_reg_ack,
    output wire [31:0] sova_reg_rdata,

    // decisions
    output wire       sova_valid,
    output wire [1:0] sova_track,
    output wire       sova_bit,
    output wire [3:0] sova_rel,
    output wire [7:0] sova_y,
    output wire [3:0] sova_flags
);

  `include "rft_defs.vh"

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

  // The statistics engine is not built yet, so its write port is idle.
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
      .upd_valid(1'b0),
      .upd_track({SLOT_W{1'b0}}),
      .upd_ctx({STATE_W{1'b0}}),
      .upd_p1({PRED_W{1'b0}}),
      .upd_p2({PRED_W{1'b0}}),
      .upd_add({ADD_W{1'b0}}),
      .upd_weight({(WMANT_W + WSHIFT_W) {1'b0}}),
      .upd_tb0({TB_W{1'b0}}),
      .upd_tb1({TB_W{1'b0}}),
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

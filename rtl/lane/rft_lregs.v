// Lane register block. A request from rft_ctrl is decoded in its first cycle:
// track registers answer in the next cycle, while the equalizer's and the
// detector's ranges are passed on the unit register bus and answered when the
// unit acknowledges. One request is outstanding at a time.
module rft_lregs #(
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    input wire clk,
    input wire rst_n,

    // request from the register port
    input  wire        lreg_req,
    input  wire        lreg_write,
    input  wire [ 1:0] lreg_track,
    input  wire [11:0] lreg_addr,
    input  wire [31:0] lreg_wdata,
    output reg         lreg_ack,
    output reg  [31:0] lreg_rdata,
    output reg         lreg_err,
    output reg         lreg_irq,

    // unit register bus
    output reg         lregs_ureg_req,
    output reg         lregs_ureg_write,
    output reg  [ 1:0] lregs_ureg_track,
    output reg  [11:0] lregs_ureg_addr,
    output reg  [31:0] lregs_ureg_wdata,
    input  wire        eq_reg_ack,
    input  wire [31:0] eq_reg_rdata,
    input  wire        sova_reg_ack,
    input  wire [31:0] sova_reg_rdata,

    // register images
    output wire [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_bit_period,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_start_phase,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_fe_dc,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_fe_asym,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_fe_ta,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_fe_dropout,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_agc_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_agc_loop,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_itr_loop,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_itr_slip,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_eq_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_det_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_det_target,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_sync_pattern,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_sync_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_resync_pattern,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_resync_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_sector_cfg,
    output wire [TRACKS_PER_LANE*32-1:0] lregs_sector_cfg2,
    output wire [   TRACKS_PER_LANE-1:0] lregs_enable,

    // command pulses
    output wire [   TRACKS_PER_LANE-1:0] lregs_phase_load,
    output wire [   TRACKS_PER_LANE-1:0] lregs_phase_step_valid,
    output wire [TRACKS_PER_LANE*16-1:0] lregs_phase_step,
    output wire [   TRACKS_PER_LANE-1:0] lregs_sector_arm,
    output wire [   TRACKS_PER_LANE-1:0] lregs_ctx_reset,

    // events and status
    input wire [                  15:0] fe_event,
    input wire [                   1:0] fe_event_track,
    input wire [   TRACKS_PER_LANE-1:0] fe_ta_active,
    input wire [   TRACKS_PER_LANE-1:0] fe_dropout_active,
    input wire [                  15:0] itr_event,
    input wire [                   1:0] itr_event_track,
    input wire [                  15:0] frm_event,
    input wire [                   1:0] frm_event_track,
    input wire [TRACKS_PER_LANE*32-1:0] frm_status,
    input wire [                  15:0] out_event,
    input wire [                   1:0] out_event_track
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer EQ_SPAN = 4 * (FIR_TAPS - 1);
  localparam integer DET_CTX_SPAN = 4 * (4 * NUM_CTX - 1);
  localparam integer DET_TB_SPAN = 4 * (NUM_BRANCH - 1);
  localparam [11:0] EQ_LAST = R_FIR_COEF_BASE + EQ_SPAN[11:0];
  localparam [11:0] DET_CTX_LAST = R_DET_CTX_BASE + DET_CTX_SPAN[11:0];
  localparam [11:0] DET_TB_LAST = R_DET_TB_BASE + DET_TB_SPAN[11:0];
  localparam [SLOT_W:0] TPL_COUNT = TPL[SLOT_W:0];
  localparam [31:0] FRM_STATUS_MASK = 32'h0FFF_001E;
  localparam integer ST_ENABLED = 0;
  localparam integer ST_TA_ACTIVE = 5;
  localparam integer ST_DROPOUT_ACTIVE = 6;

  // unit that owns an offset
  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_TRACK = 2'd1;
  localparam [1:0] OWNER_EQ = 2'd2;
  localparam [1:0] OWNER_SOVA = 2'd3;

  wire [            TPL-1:0] lregs_hit;
  wire [      TPL*REG_W-1:0] lregs_rdata_trk;
  wire [            TPL-1:0] lregs_refused;
  wire [            TPL-1:0] lregs_irq_trk;
  wire [                1:0] lregs_owner_s0;
  wire                       lregs_aligned_s0;
  wire                       lregs_track_ok_s0;
  wire                       lregs_eq_range_s0;
  wire                       lregs_sova_range_s0;
  wire                       lregs_local_hit_s0;
  wire                       lregs_local_refused_s0;
  wire [          REG_W-1:0] lregs_local_rdata_s0;
  reg  [      FRAME_LEN-1:0] lregs_hit_all;
  reg  [      FRAME_LEN-1:0] lregs_refused_all;
  reg  [FRAME_LEN*REG_W-1:0] lregs_rdata_all;
  reg                        lregs_wait_eq;
  reg                        lregs_wait_sova;

  // decode of the request in its first cycle
  assign lregs_aligned_s0 = (lreg_addr[1:0] == 2'b00);
  assign lregs_track_ok_s0 = ({1'b0, lreg_track} < TPL_COUNT);
  assign lregs_eq_range_s0 = (lreg_addr >= R_FIR_COEF_BASE) && (lreg_addr <= EQ_LAST);
  assign lregs_sova_range_s0 = ((lreg_addr >= R_DET_STAGE_P1) && (lreg_addr <= R_DET_COMMIT)) ||
      ((lreg_addr >= R_DET_CTX_BASE) && (lreg_addr <= DET_CTX_LAST)) ||
      ((lreg_addr >= R_DET_TB_BASE) && (lreg_addr <= DET_TB_LAST));
  assign lregs_local_hit_s0 = lregs_hit_all[lreg_track];
  assign lregs_local_refused_s0 = lregs_refused_all[lreg_track];
  assign lregs_local_rdata_s0 = lregs_rdata_all[lreg_track*REG_W+:REG_W];

  // widen the per-track answers to all four slots
  always @(*) begin
    lregs_hit_all = {FRAME_LEN{1'b0}};
    lregs_refused_all = {FRAME_LEN{1'b0}};
    lregs_rdata_all = {(FRAME_LEN * REG_W) {1'b0}};
    lregs_hit_all[TPL-1:0] = lregs_hit;
    lregs_refused_all[TPL-1:0] = lregs_refused;
    lregs_rdata_all[TPL*REG_W-1:0] = lregs_rdata_trk;
  end
  assign lregs_owner_s0 = (!lregs_aligned_s0 || !lregs_track_ok_s0) ? OWNER_NONE :
      lregs_eq_range_s0 ? OWNER_EQ : lregs_sova_range_s0 ? OWNER_SOVA :
      lregs_local_hit_s0 ? OWNER_TRACK : OWNER_NONE;

  // unit register bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lregs_ureg_req <= 1'b0;
      lregs_ureg_write <= 1'b0;
      lregs_ureg_track <= 2'd0;
      lregs_ureg_addr <= 12'd0;
      lregs_ureg_wdata <= 32'd0;
      lregs_wait_eq <= 1'b0;
      lregs_wait_sova <= 1'b0;
    end else begin
      lregs_ureg_req <= lreg_req && ((lregs_owner_s0 == OWNER_EQ) || (lregs_owner_s0 == OWNER_SOVA));
      if (lreg_req) begin
        lregs_ureg_write <= lreg_write;
        lregs_ureg_track <= lreg_track;
        lregs_ureg_addr  <= lreg_addr;
        lregs_ureg_wdata <= lreg_wdata;
      end
      if (lreg_req && (lregs_owner_s0 == OWNER_EQ)) lregs_wait_eq <= 1'b1;
      else if (eq_reg_ack) lregs_wait_eq <= 1'b0;
      if (lreg_req && (lregs_owner_s0 == OWNER_SOVA)) lregs_wait_sova <= 1'b1;
      else if (sova_reg_ack) lregs_wait_sova <= 1'b0;
    end
  end

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lreg_ack   <= 1'b0;
      lreg_rdata <= 32'd0;
      lreg_err   <= 1'b0;
    end else begin
      lreg_ack <= 1'b0;
      lreg_err <= 1'b0;
      if (lreg_req && (lregs_owner_s0 == OWNER_TRACK)) begin
        lreg_ack   <= 1'b1;
        lreg_err   <= lreg_write && lregs_local_refused_s0;
        lreg_rdata <= lreg_write ? 32'd0 : lregs_local_rdata_s0;
      end else if (lreg_req && (lregs_owner_s0 == OWNER_NONE)) begin
        lreg_ack   <= 1'b1;
        lreg_err   <= 1'b1;
        lreg_rdata <= 32'd0;
      end else if (lregs_wait_eq && eq_reg_ack) begin
        lreg_ack   <= 1'b1;
        lreg_rdata <= lregs_ureg_write ? 32'd0 : eq_reg_rdata;
      end else if (lregs_wait_sova && sova_reg_ack) begin
        lreg_ack   <= 1'b1;
        lreg_rdata <= lregs_ureg_write ? 32'd0 : sova_reg_rdata;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lreg_irq <= 1'b0;
    else lreg_irq <= |lregs_irq_trk;
  end

  genvar trk;
  generate
    for (trk = 0; trk < TPL; trk = trk + 1) begin : g_track
      wire trk_sel = lregs_track_ok_s0 && (lreg_track == trk[SLOT_W-1:0]);
      wire [15:0] trk_event = (fe_event & {16{fe_event_track == trk[SLOT_W-1:0]}}) |
          (itr_event & {16{itr_event_track == trk[SLOT_W-1:0]}}) |
          (frm_event & {16{frm_event_track == trk[SLOT_W-1:0]}}) |
          (out_event & {16{out_event_track == trk[SLOT_W-1:0]}});
      wire [31:0] trk_status = (frm_status[trk*REG_W+:REG_W] & FRM_STATUS_MASK) |
          ({31'd0, lregs_enable[trk]} << ST_ENABLED) |
          ({31'd0, fe_ta_active[trk]} << ST_TA_ACTIVE) |
          ({31'd0, fe_dropout_active[trk]} << ST_DROPOUT_ACTIVE);

      rft_lregs_track u_track (
          .clk(clk),
          .rst_n(rst_n),
          .trk_wr_en(lreg_req && lreg_write && trk_sel && lregs_aligned_s0),
          .trk_addr(lreg_addr),
          .trk_wdata(lreg_wdata),
          .trk_rdata(lregs_rdata_trk[trk*REG_W+:REG_W]),
          .trk_addr_hit(lregs_hit[trk]),
          .trk_wr_refused(lregs_refused[trk]),
          .trk_ctrl(lregs_trk_ctrl[trk*REG_W+:REG_W]),
          .trk_bit_period(lregs_bit_period[trk*REG_W+:REG_W]),
          .trk_start_phase(lregs_start_phase[trk*REG_W+:REG_W]),
          .trk_fe_dc(lregs_fe_dc[trk*REG_W+:REG_W]),
          .trk_fe_asym(lregs_fe_asym[trk*REG_W+:REG_W]),
          .trk_fe_ta(lregs_fe_ta[trk*REG_W+:REG_W]),
          .trk_fe_dropout(lregs_fe_dropout[trk*REG_W+:REG_W]),
          .trk_agc_cfg(lregs_agc_cfg[trk*REG_W+:REG_W]),
          .trk_agc_loop(lregs_agc_loop[trk*REG_W+:REG_W]),
          .trk_itr_loop(lregs_itr_loop[trk*REG_W+:REG_W]),
          .trk_itr_slip(lregs_itr_slip[trk*REG_W+:REG_W]),
          .trk_eq_cfg(lregs_eq_cfg[trk*REG_W+:REG_W]),
          .trk_det_cfg(lregs_det_cfg[trk*REG_W+:REG_W]),
          .trk_det_target(lregs_det_target[trk*REG_W+:REG_W]),
          .trk_sync_pattern(lregs_sync_pattern[trk*REG_W+:REG_W]),
          .trk_sync_cfg(lregs_sync_cfg[trk*REG_W+:REG_W]),
          .trk_resync_pattern(lregs_resync_pattern[trk*REG_W+:REG_W]),
          .trk_resync_cfg(lregs_resync_cfg[trk*REG_W+:REG_W]),
          .trk_sector_cfg(lregs_sector_cfg[trk*REG_W+:REG_W]),
          .trk_sector_cfg2(lregs_sector_cfg2[trk*REG_W+:REG_W]),
          .trk_phase_load(lregs_phase_load[trk]),
          .trk_phase_step_valid(lregs_phase_step_valid[trk]),
          .trk_phase_step(lregs_phase_step[trk*PHASE_W+:PHASE_W]),
          .trk_sector_arm(lregs_sector_arm[trk]),
          .trk_ctx_reset(lregs_ctx_reset[trk]),
          .trk_event(trk_event),
          .trk_status_in(trk_status),
          .trk_irq(lregs_irq_trk[trk])
      );

      assign lregs_enable[trk] = lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE];
    end
  endgenerate

endmodule

// Lane register block. A request from rft_ctrl is decoded in its first cycle
// into one-hot selects that every track and the counter ring share: track
// registers answer in the next cycle, a counter when its track passes the
// head of the counter ring, and the equalizer's and the detector's ranges are
// passed on the unit register bus and answered when the unit acknowledges.
// One request is outstanding at a time.
module rft_lregs #(
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    lreg_req,
    lreg_write,
    lreg_track,
    lreg_addr,
    lreg_wdata,
    lreg_ack,
    lreg_rdata,
    lreg_err,
    lreg_irq,
    lregs_ureg_req,
    lregs_ureg_write,
    lregs_ureg_track,
    lregs_ureg_addr,
    lregs_ureg_wdata,
    eq_reg_ack,
    eq_reg_rdata,
    sova_reg_ack,
    sova_reg_rdata,
    lregs_trk_ctrl,
    lregs_bit_period,
    lregs_start_phase,
    lregs_fe_dc,
    lregs_fe_asym,
    lregs_fe_ta,
    lregs_fe_dropout,
    lregs_agc_cfg,
    lregs_agc_loop,
    lregs_itr_loop,
    lregs_itr_slip,
    lregs_eq_cfg,
    lregs_det_cfg,
    lregs_det_target,
    lregs_stat_cfg,
    lregs_sync_pattern,
    lregs_sync_cfg,
    lregs_resync_pattern,
    lregs_resync_cfg,
    lregs_sector_cfg,
    lregs_sector_cfg2,
    lregs_pre_cfg,
    lregs_pre_search,
    lregs_wr_cfg,
    lregs_wr_period,
    lregs_enable,
    lregs_phase_load,
    lregs_phase_step_valid,
    lregs_phase_step,
    lregs_sector_arm,
    lregs_ctx_reset,
    fe_event,
    fe_event_track,
    fe_ta_active,
    fe_dropout_active,
    itr_event,
    itr_event_track,
    frm_event,
    frm_event_track,
    frm_status,
    out_event,
    out_event_track,
    ppp_event,
    ppp_event_track,
    stat_event,
    stat_event_track,
    wfmt_event,
    wfmt_event_track,
    pqual_acq,
    pqual_lock,
    pqual_tone_miss,
    itr_freq_state,
    agc_gain_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = APB_DATA_W;
  localparam integer EQ_SPAN = 4 * (FIR_TAPS - 1);
  localparam integer DET_CTX_SPAN = 4 * (4 * NUM_CTX - 1);
  localparam integer DET_TB_SPAN = 4 * (NUM_BRANCH - 1);
  localparam [REG_OFS_W-1:0] EQ_LAST = R_FIR_COEF_BASE + EQ_SPAN[REG_OFS_W-1:0];
  localparam [REG_OFS_W-1:0] DET_CTX_LAST = R_DET_CTX_BASE + DET_CTX_SPAN[REG_OFS_W-1:0];
  localparam [REG_OFS_W-1:0] DET_TB_LAST = R_DET_TB_BASE + DET_TB_SPAN[REG_OFS_W-1:0];
  localparam [SLOT_W:0] TPL_COUNT = TPL[SLOT_W:0];
  localparam [REG_W-1:0] FRM_STATUS_MASK = 32'h0FFF_001E;
  localparam integer ST_ENABLED = 0;
  localparam integer ST_TA_ACTIVE = 5;
  localparam integer ST_DROPOUT_ACTIVE = 6;
  localparam integer COUNT_INDEX_LSB = 2;
  localparam integer COUNT_INDEX_W = 4;
  localparam integer COUNT_BLOCK_LSB = COUNT_INDEX_LSB + COUNT_INDEX_W;
  localparam [PERIOD_W-1:0] PERIOD_MIN = 24'h2028F6;
  localparam [PERIOD_W-1:0] PERIOD_MAX = 24'hA00000;
  localparam [REG_W-1:0] GAIN_STATE_BITS = 32'h00FF_03FF;

  // unit that owns an offset
  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_TRACK = 2'd1;
  localparam [1:0] OWNER_EQ = 2'd2;
  localparam [1:0] OWNER_SOVA = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire lreg_req;
  input wire lreg_write;
  input wire [SLOT_W-1:0] lreg_track;
  input wire [REG_OFS_W-1:0] lreg_addr;
  input wire [REG_W-1:0] lreg_wdata;
  output reg lreg_ack;
  output reg [REG_W-1:0] lreg_rdata;
  output reg lreg_err;
  output reg lreg_irq;
  output reg lregs_ureg_req;
  output reg lregs_ureg_write;
  output reg [SLOT_W-1:0] lregs_ureg_track;
  output reg [REG_OFS_W-1:0] lregs_ureg_addr;
  output reg [REG_W-1:0] lregs_ureg_wdata;
  input wire eq_reg_ack;
  input wire [REG_W-1:0] eq_reg_rdata;
  input wire sova_reg_ack;
  input wire [REG_W-1:0] sova_reg_rdata;
  output wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  output wire [TPL*REG_W-1:0] lregs_bit_period;
  output wire [TPL*REG_W-1:0] lregs_start_phase;
  output wire [TPL*REG_W-1:0] lregs_fe_dc;
  output wire [TPL*REG_W-1:0] lregs_fe_asym;
  output wire [TPL*REG_W-1:0] lregs_fe_ta;
  output wire [TPL*REG_W-1:0] lregs_fe_dropout;
  output wire [TPL*REG_W-1:0] lregs_agc_cfg;
  output wire [TPL*REG_W-1:0] lregs_agc_loop;
  output wire [TPL*REG_W-1:0] lregs_itr_loop;
  output wire [TPL*REG_W-1:0] lregs_itr_slip;
  output wire [TPL*REG_W-1:0] lregs_eq_cfg;
  output wire [TPL*REG_W-1:0] lregs_det_cfg;
  output wire [TPL*REG_W-1:0] lregs_det_target;
  output wire [TPL*REG_W-1:0] lregs_stat_cfg;
  output wire [TPL*REG_W-1:0] lregs_sync_pattern;
  output wire [TPL*REG_W-1:0] lregs_sync_cfg;
  output wire [TPL*REG_W-1:0] lregs_resync_pattern;
  output wire [TPL*REG_W-1:0] lregs_resync_cfg;
  output wire [TPL*REG_W-1:0] lregs_sector_cfg;
  output wire [TPL*REG_W-1:0] lregs_sector_cfg2;
  output wire [TPL*REG_W-1:0] lregs_pre_cfg;
  output wire [TPL*REG_W-1:0] lregs_pre_search;
  output wire [TPL*REG_W-1:0] lregs_wr_cfg;
  output wire [TPL*REG_W-1:0] lregs_wr_period;
  output wire [TPL-1:0] lregs_enable;
  output wire [TPL-1:0] lregs_phase_load;
  output wire [TPL-1:0] lregs_phase_step_valid;
  output wire [TPL*PHASE_W-1:0] lregs_phase_step;
  output wire [TPL-1:0] lregs_sector_arm;
  output wire [TPL-1:0] lregs_ctx_reset;
  input wire [EVT_W-1:0] fe_event;
  input wire [SLOT_W-1:0] fe_event_track;
  input wire [TPL-1:0] fe_ta_active;
  input wire [TPL-1:0] fe_dropout_active;
  input wire [EVT_W-1:0] itr_event;
  input wire [SLOT_W-1:0] itr_event_track;
  input wire [EVT_W-1:0] frm_event;
  input wire [SLOT_W-1:0] frm_event_track;
  input wire [TPL*REG_W-1:0] frm_status;
  input wire [EVT_W-1:0] out_event;
  input wire [SLOT_W-1:0] out_event_track;
  input wire [EVT_W-1:0] ppp_event;
  input wire [SLOT_W-1:0] ppp_event_track;
  input wire [EVT_W-1:0] stat_event;
  input wire [SLOT_W-1:0] stat_event_track;
  input wire [EVT_W-1:0] wfmt_event;
  input wire [SLOT_W-1:0] wfmt_event_track;
  input wire [TPL-1:0] pqual_acq;
  input wire [TPL-1:0] pqual_lock;
  input wire [TPL-1:0] pqual_tone_miss;
  input wire [TPL*PERIOD_W-1:0] itr_freq_state;
  input wire [TPL*REG_W-1:0] agc_gain_state;

  wire    [TPL*REG_W-1:0] lregs_rdata_trk;
  wire    [TPL*EVT_W-1:0] lregs_trk_event;
  wire    [TRK_CNT_W-1:0] lregs_count_rdata;
  wire    [      TPL-1:0] lregs_irq_trk;
  reg     [  NUM_SEL-1:0] lregs_sel_s0;
  reg     [    REG_W-1:0] lregs_local_rdata_s0;
  reg     [  PHASE_W-1:0] lregs_phase_step_q;
  wire    [          1:0] lregs_owner_s0;
  wire                    lregs_aligned_s0;
  wire                    lregs_track_ok_s0;
  wire                    lregs_eq_range_s0;
  wire                    lregs_sova_range_s0;
  wire                    lregs_local_hit_s0;
  wire                    lregs_period_legal_s0;
  wire                    lregs_refused_s0;
  wire                    lregs_write_s0;
  reg                     lregs_wait_eq;
  reg                     lregs_wait_sova;
  reg                     lregs_wait_count;
  wire                    lregs_count_read_s0;
  wire                    lregs_count_ack;
  integer                 trk_index;

  // shared decode of the request in its first cycle
  always @(*) begin
    lregs_sel_s0 = {NUM_SEL{1'b0}};
    lregs_sel_s0[SEL_CTRL] = (lreg_addr == R_TRK_CTRL);
    lregs_sel_s0[SEL_BIT_PERIOD] = (lreg_addr == R_TRK_BIT_PERIOD);
    lregs_sel_s0[SEL_START_PHASE] = (lreg_addr == R_TRK_START_PHASE);
    lregs_sel_s0[SEL_PHASE_STEP] = (lreg_addr == R_TRK_PHASE_STEP);
    lregs_sel_s0[SEL_STATUS] = (lreg_addr == R_TRK_STATUS);
    lregs_sel_s0[SEL_IRQ_STATUS] = (lreg_addr == R_TRK_IRQ_STATUS);
    lregs_sel_s0[SEL_IRQ_ENABLE] = (lreg_addr == R_TRK_IRQ_ENABLE);
    lregs_sel_s0[SEL_FE_DC] = (lreg_addr == R_FE_DC);
    lregs_sel_s0[SEL_FE_ASYM] = (lreg_addr == R_FE_ASYM);
    lregs_sel_s0[SEL_FE_TA] = (lreg_addr == R_FE_TA);
    lregs_sel_s0[SEL_FE_DROPOUT] = (lreg_addr == R_FE_DROPOUT);
    lregs_sel_s0[SEL_AGC_CFG] = (lreg_addr == R_AGC_CFG);
    lregs_sel_s0[SEL_AGC_LOOP] = (lreg_addr == R_AGC_LOOP);
    lregs_sel_s0[SEL_ITR_LOOP] = (lreg_addr == R_ITR_LOOP);
    lregs_sel_s0[SEL_ITR_SLIP] = (lreg_addr == R_ITR_SLIP);
    lregs_sel_s0[SEL_EQ_CFG] = (lreg_addr == R_EQ_CFG);
    lregs_sel_s0[SEL_DET_CFG] = (lreg_addr == R_DET_CFG);
    lregs_sel_s0[SEL_DET_TARGET] = (lreg_addr == R_DET_TARGET);
    lregs_sel_s0[SEL_STAT_CFG] = (lreg_addr == R_STAT_CFG);
    lregs_sel_s0[SEL_SYNC_PATTERN] = (lreg_addr == R_SYNC_PATTERN);
    lregs_sel_s0[SEL_SYNC_CFG] = (lreg_addr == R_SYNC_CFG);
    lregs_sel_s0[SEL_RESYNC_PATTERN] = (lreg_addr == R_RESYNC_PATTERN);
    lregs_sel_s0[SEL_RESYNC_CFG] = (lreg_addr == R_RESYNC_CFG);
    lregs_sel_s0[SEL_SECTOR_CFG] = (lreg_addr == R_SECTOR_CFG);
    lregs_sel_s0[SEL_SECTOR_CFG2] = (lreg_addr == R_SECTOR_CFG2);
    lregs_sel_s0[SEL_PRE_CFG] = (lreg_addr == R_PRE_CFG);
    lregs_sel_s0[SEL_WR_CFG] = (lreg_addr == R_WR_CFG);
    lregs_sel_s0[SEL_WR_PERIOD] = (lreg_addr == R_WR_PERIOD);
    lregs_sel_s0[SEL_LOOP_FREQ] = (lreg_addr == R_TRK_LOOP_FREQ);
    lregs_sel_s0[SEL_LOOP_GAIN] = (lreg_addr == R_TRK_LOOP_GAIN);
    lregs_sel_s0[SEL_PRE_SEARCH] = (lreg_addr == R_PRE_SEARCH);
    lregs_sel_s0[SEL_COUNT] = (lreg_addr[REG_OFS_W-1:COUNT_BLOCK_LSB] ==
                               R_COUNT_BASE[REG_OFS_W-1:COUNT_BLOCK_LSB]);
  end

  assign lregs_aligned_s0 = (lreg_addr[1:0] == 2'b00);
  assign lregs_track_ok_s0 = ({1'b0, lreg_track} < TPL_COUNT);
  assign lregs_eq_range_s0 = (lreg_addr >= R_FIR_COEF_BASE) && (lreg_addr <= EQ_LAST);
  assign lregs_sova_range_s0 = ((lreg_addr >= R_DET_STAGE_P1) && (lreg_addr <= R_DET_COMMIT)) ||
      ((lreg_addr >= R_DET_CTX_BASE) && (lreg_addr <= DET_CTX_LAST)) ||
      ((lreg_addr >= R_DET_TB_BASE) && (lreg_addr <= DET_TB_LAST));
  assign lregs_local_hit_s0 = |lregs_sel_s0;
  assign lregs_period_legal_s0 = (lreg_wdata[PERIOD_W-1:0] >= PERIOD_MIN) &&
      (lreg_wdata[PERIOD_W-1:0] <= PERIOD_MAX) && (lreg_wdata[REG_W-1:PERIOD_W] == 0);
  assign lregs_refused_s0 = lreg_write && lregs_sel_s0[SEL_BIT_PERIOD] && !lregs_period_legal_s0;
  assign lregs_owner_s0 = (!lregs_aligned_s0 || !lregs_track_ok_s0) ? OWNER_NONE :
      lregs_eq_range_s0 ? OWNER_EQ : lregs_sova_range_s0 ? OWNER_SOVA :
      lregs_local_hit_s0 ? OWNER_TRACK : OWNER_NONE;
  assign lregs_count_read_s0 = lreg_req && !lreg_write && (lregs_owner_s0 == OWNER_TRACK) &&
      lregs_sel_s0[SEL_COUNT];
  assign lregs_write_s0 = lreg_req && lreg_write && (lregs_owner_s0 == OWNER_TRACK) &&
      !lregs_refused_s0;

  // read data of the addressed track, the others give zero
  always @(*) begin
    lregs_local_rdata_s0 = {REG_W{1'b0}};
    for (trk_index = 0; trk_index < TPL; trk_index = trk_index + 1)
    lregs_local_rdata_s0 = lregs_local_rdata_s0 | lregs_rdata_trk[trk_index*REG_W+:REG_W];
  end

  // unit register bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lregs_ureg_req <= 1'b0;
      lregs_ureg_write <= 1'b0;
      lregs_ureg_track <= {SLOT_W{1'b0}};
      lregs_ureg_addr <= {REG_OFS_W{1'b0}};
      lregs_ureg_wdata <= {REG_W{1'b0}};
      lregs_wait_eq <= 1'b0;
      lregs_wait_sova <= 1'b0;
      lregs_wait_count <= 1'b0;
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
      if (lregs_count_read_s0) lregs_wait_count <= 1'b1;
      else if (lregs_count_ack) lregs_wait_count <= 1'b0;
    end
  end

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lreg_ack   <= 1'b0;
      lreg_rdata <= {REG_W{1'b0}};
      lreg_err   <= 1'b0;
    end else begin
      lreg_ack <= 1'b0;
      lreg_err <= 1'b0;
      if (lreg_req && (lregs_owner_s0 == OWNER_TRACK) && !lregs_count_read_s0) begin
        lreg_ack   <= 1'b1;
        lreg_err   <= lregs_refused_s0;
        lreg_rdata <= lreg_write ? {REG_W{1'b0}} : lregs_local_rdata_s0;
      end else if (lreg_req && (lregs_owner_s0 == OWNER_NONE)) begin
        lreg_ack   <= 1'b1;
        lreg_err   <= 1'b1;
        lreg_rdata <= {REG_W{1'b0}};
      end else if (lregs_wait_eq && eq_reg_ack) begin
        lreg_ack   <= 1'b1;
        lreg_rdata <= lregs_ureg_write ? {REG_W{1'b0}} : eq_reg_rdata;
      end else if (lregs_wait_count && lregs_count_ack) begin
        lreg_ack   <= 1'b1;
        lreg_rdata <= {{(REG_W - TRK_CNT_W) {1'b0}}, lregs_count_rdata};
      end else if (lregs_wait_sova && sova_reg_ack) begin
        lreg_ack   <= 1'b1;
        lreg_rdata <= lregs_ureg_write ? {REG_W{1'b0}} : sova_reg_rdata;
      end
    end
  end

  // One phase step register serves every track, because a step acts only
  // with its track's one-cycle valid pulse.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lregs_phase_step_q <= {PHASE_W{1'b0}};
    else if (lregs_write_s0 && lregs_sel_s0[SEL_PHASE_STEP])
      lregs_phase_step_q <= lreg_wdata[PHASE_W-1:0];
  end

  assign lregs_phase_step = {TPL{lregs_phase_step_q}};

  // event counters of every track
  rft_lregs_count #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_event(lregs_trk_event),
      .cnt_clear(lregs_write_s0 && lregs_sel_s0[SEL_COUNT]),
      .cnt_clear_track(lreg_track),
      .cnt_clear_code(lreg_addr[COUNT_INDEX_LSB+:COUNT_INDEX_W]),
      .cnt_rd_req(lregs_count_read_s0),
      .cnt_rd_track(lreg_track),
      .cnt_rd_code(lreg_addr[COUNT_INDEX_LSB+:COUNT_INDEX_W]),
      .cnt_rd_ack(lregs_count_ack),
      .cnt_rdata(lregs_count_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lreg_irq <= 1'b0;
    else lreg_irq <= |lregs_irq_trk;
  end

  genvar trk;
  generate
    for (trk = 0; trk < TPL; trk = trk + 1) begin : g_track
      wire trk_sel = (lreg_track == trk[SLOT_W-1:0]);
      wire [NUM_SEL-1:0] trk_rd_sel = lregs_sel_s0 & {NUM_SEL{trk_sel}};
      wire [EVT_W-1:0] trk_event = (fe_event & {EVT_W{fe_event_track == trk[SLOT_W-1:0]}}) |
          (itr_event & {EVT_W{itr_event_track == trk[SLOT_W-1:0]}}) |
          (frm_event & {EVT_W{frm_event_track == trk[SLOT_W-1:0]}}) |
          (out_event & {EVT_W{out_event_track == trk[SLOT_W-1:0]}}) |
          (ppp_event & {EVT_W{ppp_event_track == trk[SLOT_W-1:0]}}) |
          (stat_event & {EVT_W{stat_event_track == trk[SLOT_W-1:0]}}) |
          (wfmt_event & {EVT_W{wfmt_event_track == trk[SLOT_W-1:0]}});
      wire [REG_W-1:0] trk_status = (frm_status[trk*REG_W+:REG_W] & FRM_STATUS_MASK) |
          ({{(REG_W - 1) {1'b0}}, lregs_enable[trk]} << ST_ENABLED) |
          ({{(REG_W - 1) {1'b0}}, fe_ta_active[trk]} << ST_TA_ACTIVE) |
          ({{(REG_W - 1) {1'b0}}, fe_dropout_active[trk]} << ST_DROPOUT_ACTIVE) |
          ({{(REG_W - 1) {1'b0}}, pqual_acq[trk]} << F_STATUS_ACQUIRING) |
          ({{(REG_W - 1) {1'b0}}, pqual_lock[trk]} << F_STATUS_LOCKED) |
          ({{(REG_W - 1) {1'b0}}, pqual_tone_miss[trk]} << F_STATUS_TONE_MISS);

      rft_lregs_track u_track (
          .clk(clk),
          .rst_n(rst_n),
          .trk_wr_en(lregs_write_s0 && trk_sel),
          .trk_wr_sel(lregs_sel_s0),
          .trk_rd_sel(trk_rd_sel),
          .trk_wdata(lreg_wdata),
          .trk_rdata(lregs_rdata_trk[trk*REG_W+:REG_W]),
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
          .trk_stat_cfg(lregs_stat_cfg[trk*REG_W+:REG_W]),
          .trk_sync_pattern(lregs_sync_pattern[trk*REG_W+:REG_W]),
          .trk_sync_cfg(lregs_sync_cfg[trk*REG_W+:REG_W]),
          .trk_resync_pattern(lregs_resync_pattern[trk*REG_W+:REG_W]),
          .trk_resync_cfg(lregs_resync_cfg[trk*REG_W+:REG_W]),
          .trk_sector_cfg(lregs_sector_cfg[trk*REG_W+:REG_W]),
          .trk_sector_cfg2(lregs_sector_cfg2[trk*REG_W+:REG_W]),
          .trk_pre_cfg(lregs_pre_cfg[trk*REG_W+:REG_W]),
          .trk_pre_search(lregs_pre_search[trk*REG_W+:REG_W]),
          .trk_wr_cfg(lregs_wr_cfg[trk*REG_W+:REG_W]),
          .trk_wr_period(lregs_wr_period[trk*REG_W+:REG_W]),
          .trk_phase_load(lregs_phase_load[trk]),
          .trk_phase_step_valid(lregs_phase_step_valid[trk]),
          .trk_sector_arm(lregs_sector_arm[trk]),
          .trk_ctx_reset(lregs_ctx_reset[trk]),
          .trk_event(trk_event),
          .trk_status_in(trk_status),
          .trk_loop_freq(itr_freq_state[trk*PERIOD_W+:PERIOD_W]),
          .trk_loop_gain(agc_gain_state[trk*REG_W+:REG_W] & GAIN_STATE_BITS),
          .trk_irq(lregs_irq_trk[trk])
      );

      assign lregs_enable[trk] = lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE];
      assign lregs_trk_event[trk*EVT_W+:EVT_W] = trk_event;
    end
  endgenerate

endmodule

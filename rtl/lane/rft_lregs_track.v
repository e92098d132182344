// Registers and interrupt status of one track. The register
// selects are decoded once in rft_lregs and shared by every track, so a track
// holds only its storage, its counters and an AND-OR read path that is zero
// unless the track is read.
module rft_lregs_track (
    clk,
    rst_n,
    trk_wr_en,
    trk_wr_sel,
    trk_rd_sel,
    trk_wdata,
    trk_rdata,
    trk_ctrl,
    trk_bit_period,
    trk_start_phase,
    trk_fe_dc,
    trk_fe_asym,
    trk_fe_ta,
    trk_fe_dropout,
    trk_agc_cfg,
    trk_agc_loop,
    trk_itr_loop,
    trk_itr_slip,
    trk_eq_cfg,
    trk_det_cfg,
    trk_det_target,
    trk_stat_cfg,
    trk_sync_pattern,
    trk_sync_cfg,
    trk_resync_pattern,
    trk_resync_cfg,
    trk_sector_cfg,
    trk_sector_cfg2,
    trk_pre_cfg,
    trk_pre_search,
    trk_wr_cfg,
    trk_wr_period,
    trk_phase_load,
    trk_phase_step_valid,
    trk_sector_arm,
    trk_ctx_reset,
    trk_event,
    trk_status_in,
    trk_loop_freq,
    trk_loop_gain,
    trk_irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REG_W = APB_DATA_W;
  localparam integer CTRL_BITS = 5;
  localparam integer FE_DC_W = 16;
  localparam integer FE_ASYM_W = 10;
  localparam integer FE_DET_W = 20;
  localparam integer DET_CFG_W = 12;
  localparam integer MISS_W = 4;
  // The units read ENABLE each in its own slot, and the equalizer filters the
  // words in flight whatever ENABLE is, so a word can travel 21 cycles
  // between two reads (front end stage 1 to the detector input). ENABLE is
  // applied low for at least ENABLE_LOW_MIN cycles, so that every such word
  // meets the low phase at its next read and is dropped.
  localparam integer ENABLE_LOW_MIN = 32;
  localparam integer LOW_COUNT_W = 6;
  localparam [LOW_COUNT_W-1:0] LOW_COUNT_LOAD = ENABLE_LOW_MIN[LOW_COUNT_W-1:0];
  localparam integer TRAIN_W = 12;
  localparam integer GAIN_VGA_LSB = 16;
  localparam integer SECTOR_TRAIN_LSB = 16;
  localparam [PERIOD_W-1:0] PERIOD_RESET = 24'h400000;

  // reset values of the unit registers
  localparam [FE_DC_W-1:0] FE_DC_RESET = 16'h6A00;
  localparam [FE_DET_W-1:0] FE_TA_RESET = 20'h4_2030;
  localparam [FE_DET_W-1:0] FE_DROPOUT_RESET = 20'h4_2008;
  localparam [FGAIN_W-1:0] FINE_GAIN_RESET = 10'h100;
  localparam [VGA_W-1:0] VGA_RESET = 8'h80;
  localparam [DET_CFG_W-1:0] DET_CFG_RESET = 12'h580;
  localparam [TGT_W-1:0] TARGET_T0_RESET = 8'h20;
  localparam [REG_W-1:0] MARK_CFG_RESET = 32'h20;
  localparam [MISS_W-1:0] MISS_LIMIT_RESET = 4'h4;

  // implemented bits of the mark search registers: LEN, TOL, M and WINDOW
  localparam [REG_W-1:0] SYNC_CFG_BITS = 32'hFFF0_3F3F;
  localparam [REG_W-1:0] RESYNC_CFG_BITS = 32'hFFFF_3F3F;

  input wire clk;
  input wire rst_n;
  input wire trk_wr_en;
  input wire [NUM_SEL-1:0] trk_wr_sel;
  input wire [NUM_SEL-1:0] trk_rd_sel;
  input wire [REG_W-1:0] trk_wdata;
  output reg [REG_W-1:0] trk_rdata;
  output wire [REG_W-1:0] trk_ctrl;
  output wire [REG_W-1:0] trk_bit_period;
  output wire [REG_W-1:0] trk_start_phase;
  output wire [REG_W-1:0] trk_fe_dc;
  output wire [REG_W-1:0] trk_fe_asym;
  output wire [REG_W-1:0] trk_fe_ta;
  output wire [REG_W-1:0] trk_fe_dropout;
  output wire [REG_W-1:0] trk_agc_cfg;
  output wire [REG_W-1:0] trk_agc_loop;
  output wire [REG_W-1:0] trk_itr_loop;
  output wire [REG_W-1:0] trk_itr_slip;
  output wire [REG_W-1:0] trk_eq_cfg;
  output wire [REG_W-1:0] trk_det_cfg;
  output wire [REG_W-1:0] trk_det_target;
  output wire [REG_W-1:0] trk_stat_cfg;
  output wire [REG_W-1:0] trk_sync_pattern;
  output wire [REG_W-1:0] trk_sync_cfg;
  output wire [REG_W-1:0] trk_resync_pattern;
  output wire [REG_W-1:0] trk_resync_cfg;
  output wire [REG_W-1:0] trk_sector_cfg;
  output wire [REG_W-1:0] trk_sector_cfg2;
  output wire [REG_W-1:0] trk_pre_cfg;
  output wire [REG_W-1:0] trk_pre_search;
  output wire [REG_W-1:0] trk_wr_cfg;
  output wire [REG_W-1:0] trk_wr_period;
  output reg trk_phase_load;
  output reg trk_phase_step_valid;
  output reg trk_sector_arm;
  output reg trk_ctx_reset;
  input wire [EVT_W-1:0] trk_event;
  input wire [REG_W-1:0] trk_status_in;
  input wire [PERIOD_W-1:0] trk_loop_freq;
  input wire [REG_W-1:0] trk_loop_gain;
  output wire trk_irq;

  reg  [  CTRL_BITS-1:0] trk_ctrl_q;
  reg  [LOW_COUNT_W-1:0] trk_low_left;
  wire                   trk_enable_applied;
  reg  [   PERIOD_W-1:0] trk_bit_period_q;
  reg  [    PHASE_W-1:0] trk_start_phase_q;
  reg  [    FE_DC_W-1:0] trk_fe_dc_q;
  reg  [  FE_ASYM_W-1:0] trk_fe_asym_q;
  reg  [   FE_DET_W-1:0] trk_fe_ta_q;
  reg  [   FE_DET_W-1:0] trk_fe_dropout_q;
  reg  [    FGAIN_W-1:0] trk_fine_gain_q;
  reg  [      VGA_W-1:0] trk_vga_q;
  reg  [  DET_CFG_W-1:0] trk_det_cfg_q;
  reg  [    3*TGT_W-1:0] trk_det_target_q;
  reg  [      REG_W-1:0] trk_sync_pattern_q;
  reg  [      REG_W-1:0] trk_sync_cfg_q;
  reg  [      REG_W-1:0] trk_resync_pattern_q;
  reg  [      REG_W-1:0] trk_resync_cfg_q;
  reg  [      ROW_W-1:0] trk_codewords_q;
  reg  [    TRAIN_W-1:0] trk_train_len_q;
  reg  [     MISS_W-1:0] trk_miss_limit_q;
  reg  [      EVT_W-1:0] trk_irq_status_q;
  reg  [      EVT_W-1:0] trk_irq_enable_q;

  // masked storage, bits outside the mask are constant zero
  reg  [      REG_W-1:0] trk_agc_loop_q;
  reg  [      REG_W-1:0] trk_itr_loop_q;
  reg  [      REG_W-1:0] trk_itr_slip_q;
  reg  [      REG_W-1:0] trk_eq_cfg_q;
  reg  [      REG_W-1:0] trk_stat_cfg_q;
  reg  [      REG_W-1:0] trk_pre_cfg_q;
  reg  [      REG_W-1:0] trk_pre_search_q;
  reg  [      REG_W-1:0] trk_wr_cfg_q;
  reg  [      REG_W-1:0] trk_wr_period_q;

  wire [    NUM_SEL-1:0] trk_wr;
  wire [      EVT_W-1:0] trk_w1c;

  // write strobes
  assign trk_wr  = trk_wr_sel & {NUM_SEL{trk_wr_en}};
  assign trk_w1c = trk_wr[SEL_IRQ_STATUS] ? trk_wdata[EVT_W-1:0] : {EVT_W{1'b0}};

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ctrl_q <= {CTRL_BITS{1'b0}};
      trk_bit_period_q <= PERIOD_RESET;
      trk_start_phase_q <= {PHASE_W{1'b0}};
      trk_fe_dc_q <= FE_DC_RESET;
      trk_fe_asym_q <= {FE_ASYM_W{1'b0}};
      trk_fe_ta_q <= FE_TA_RESET;
      trk_fe_dropout_q <= FE_DROPOUT_RESET;
      trk_fine_gain_q <= FINE_GAIN_RESET;
      trk_vga_q <= VGA_RESET;
      trk_det_cfg_q <= DET_CFG_RESET;
      trk_det_target_q <= {{(2 * TGT_W) {1'b0}}, TARGET_T0_RESET};
      trk_sync_pattern_q <= {REG_W{1'b0}};
      trk_sync_cfg_q <= MARK_CFG_RESET;
      trk_resync_pattern_q <= {REG_W{1'b0}};
      trk_resync_cfg_q <= MARK_CFG_RESET;
      trk_codewords_q <= {ROW_W{1'b0}};
      trk_train_len_q <= {TRAIN_W{1'b0}};
      trk_miss_limit_q <= MISS_LIMIT_RESET;
      trk_irq_enable_q <= {EVT_W{1'b0}};
    end else begin
      if (trk_wr[SEL_CTRL]) trk_ctrl_q <= trk_wdata[CTRL_BITS-1:0];
      if (trk_wr[SEL_BIT_PERIOD]) trk_bit_period_q <= trk_wdata[PERIOD_W-1:0];
      if (trk_wr[SEL_START_PHASE]) trk_start_phase_q <= trk_wdata[PHASE_W-1:0];
      if (trk_wr[SEL_IRQ_ENABLE]) trk_irq_enable_q <= trk_wdata[EVT_W-1:0];
      if (trk_wr[SEL_FE_DC]) trk_fe_dc_q <= trk_wdata[FE_DC_W-1:0];
      if (trk_wr[SEL_FE_ASYM]) trk_fe_asym_q <= trk_wdata[FE_ASYM_W-1:0];
      if (trk_wr[SEL_FE_TA]) trk_fe_ta_q <= trk_wdata[FE_DET_W-1:0];
      if (trk_wr[SEL_FE_DROPOUT]) trk_fe_dropout_q <= trk_wdata[FE_DET_W-1:0];
      if (trk_wr[SEL_AGC_CFG]) begin
        trk_fine_gain_q <= trk_wdata[FGAIN_W-1:0];
        trk_vga_q <= trk_wdata[GAIN_VGA_LSB+:VGA_W];
      end
      if (trk_wr[SEL_DET_CFG]) trk_det_cfg_q <= trk_wdata[DET_CFG_W-1:0];
      if (trk_wr[SEL_DET_TARGET]) trk_det_target_q <= trk_wdata[3*TGT_W-1:0];
      if (trk_wr[SEL_SYNC_PATTERN]) trk_sync_pattern_q <= trk_wdata;
      if (trk_wr[SEL_SYNC_CFG]) trk_sync_cfg_q <= trk_wdata & SYNC_CFG_BITS;
      if (trk_wr[SEL_RESYNC_PATTERN]) trk_resync_pattern_q <= trk_wdata;
      if (trk_wr[SEL_RESYNC_CFG]) trk_resync_cfg_q <= trk_wdata & RESYNC_CFG_BITS;
      if (trk_wr[SEL_SECTOR_CFG]) begin
        trk_codewords_q <= trk_wdata[ROW_W-1:0];
        trk_train_len_q <= trk_wdata[SECTOR_TRAIN_LSB+:TRAIN_W];
      end
      if (trk_wr[SEL_SECTOR_CFG2]) trk_miss_limit_q <= trk_wdata[MISS_W-1:0];
    end
  end

  // loop, statistics, preamble and write registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_agc_loop_q  <= RESET_AGC_LOOP & MASK_AGC_LOOP;
      trk_itr_loop_q  <= RESET_ITR_LOOP & MASK_ITR_LOOP;
      trk_itr_slip_q  <= RESET_ITR_SLIP & MASK_ITR_SLIP;
      trk_eq_cfg_q    <= RESET_EQ_CFG & MASK_EQ_CFG;
      trk_stat_cfg_q  <= RESET_STAT_CFG & MASK_STAT_CFG;
      trk_pre_cfg_q   <= RESET_PRE_CFG & MASK_PRE_CFG;
      trk_pre_search_q <= RESET_PRE_SEARCH & MASK_PRE_SEARCH;
      trk_wr_cfg_q    <= RESET_WR_CFG & MASK_WR_CFG;
      trk_wr_period_q <= RESET_WR_PERIOD & MASK_WR_PERIOD;
    end else begin
      if (trk_wr[SEL_AGC_LOOP]) trk_agc_loop_q <= trk_wdata & MASK_AGC_LOOP;
      if (trk_wr[SEL_ITR_LOOP]) trk_itr_loop_q <= trk_wdata & MASK_ITR_LOOP;
      if (trk_wr[SEL_ITR_SLIP]) trk_itr_slip_q <= trk_wdata & MASK_ITR_SLIP;
      if (trk_wr[SEL_EQ_CFG]) trk_eq_cfg_q <= trk_wdata & MASK_EQ_CFG;
      if (trk_wr[SEL_STAT_CFG]) trk_stat_cfg_q <= trk_wdata & MASK_STAT_CFG;
      if (trk_wr[SEL_PRE_CFG]) trk_pre_cfg_q <= trk_wdata & MASK_PRE_CFG;
      if (trk_wr[SEL_PRE_SEARCH]) trk_pre_search_q <= trk_wdata & MASK_PRE_SEARCH;
      if (trk_wr[SEL_WR_CFG]) trk_wr_cfg_q <= trk_wdata & MASK_WR_CFG;
      if (trk_wr[SEL_WR_PERIOD]) trk_wr_period_q <= trk_wdata & MASK_WR_PERIOD;
    end
  end

  // command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_phase_load <= 1'b0;
      trk_sector_arm <= 1'b0;
      trk_ctx_reset <= 1'b0;
      trk_phase_step_valid <= 1'b0;
    end else begin
      trk_phase_load <= trk_wr[SEL_CTRL] && trk_wdata[F_CTRL_PHASE_LOAD];
      trk_sector_arm <= trk_wr[SEL_CTRL] && trk_wdata[F_CTRL_SECTOR_ARM];
      trk_ctx_reset <= trk_wr[SEL_CTRL] && trk_wdata[F_CTRL_CTX_RESET];
      trk_phase_step_valid <= trk_wr[SEL_PHASE_STEP];
    end
  end

  // Interrupt status: an event in the same cycle as its W1C write keeps the
  // bit set, so no event is lost to a clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_irq_status_q <= {EVT_W{1'b0}};
    end else begin
      trk_irq_status_q <= (trk_irq_status_q & ~trk_w1c) | trk_event;
    end
  end

  assign trk_irq = |(trk_irq_status_q & trk_irq_enable_q);

  // read path, zero unless this track is read
  always @(*) begin
    trk_rdata = {REG_W{1'b0}};
    if (trk_rd_sel[SEL_CTRL]) trk_rdata[CTRL_BITS-1:0] = trk_rdata[CTRL_BITS-1:0] | trk_ctrl_q;
    if (trk_rd_sel[SEL_BIT_PERIOD]) trk_rdata = trk_rdata | trk_bit_period;
    if (trk_rd_sel[SEL_START_PHASE]) trk_rdata = trk_rdata | trk_start_phase;
    if (trk_rd_sel[SEL_STATUS]) trk_rdata = trk_rdata | trk_status_in;
    if (trk_rd_sel[SEL_IRQ_STATUS]) trk_rdata[EVT_W-1:0] = trk_rdata[EVT_W-1:0] | trk_irq_status_q;
    if (trk_rd_sel[SEL_IRQ_ENABLE]) trk_rdata[EVT_W-1:0] = trk_rdata[EVT_W-1:0] | trk_irq_enable_q;
    if (trk_rd_sel[SEL_FE_DC]) trk_rdata = trk_rdata | trk_fe_dc;
    if (trk_rd_sel[SEL_FE_ASYM]) trk_rdata = trk_rdata | trk_fe_asym;
    if (trk_rd_sel[SEL_FE_TA]) trk_rdata = trk_rdata | trk_fe_ta;
    if (trk_rd_sel[SEL_FE_DROPOUT]) trk_rdata = trk_rdata | trk_fe_dropout;
    if (trk_rd_sel[SEL_AGC_CFG]) trk_rdata = trk_rdata | trk_agc_cfg;
    if (trk_rd_sel[SEL_AGC_LOOP]) trk_rdata = trk_rdata | trk_agc_loop;
    if (trk_rd_sel[SEL_ITR_LOOP]) trk_rdata = trk_rdata | trk_itr_loop;
    if (trk_rd_sel[SEL_ITR_SLIP]) trk_rdata = trk_rdata | trk_itr_slip;
    if (trk_rd_sel[SEL_EQ_CFG]) trk_rdata = trk_rdata | trk_eq_cfg;
    if (trk_rd_sel[SEL_DET_CFG]) trk_rdata = trk_rdata | trk_det_cfg;
    if (trk_rd_sel[SEL_DET_TARGET]) trk_rdata = trk_rdata | trk_det_target;
    if (trk_rd_sel[SEL_STAT_CFG]) trk_rdata = trk_rdata | trk_stat_cfg;
    if (trk_rd_sel[SEL_SYNC_PATTERN]) trk_rdata = trk_rdata | trk_sync_pattern;
    if (trk_rd_sel[SEL_SYNC_CFG]) trk_rdata = trk_rdata | trk_sync_cfg;
    if (trk_rd_sel[SEL_RESYNC_PATTERN]) trk_rdata = trk_rdata | trk_resync_pattern;
    if (trk_rd_sel[SEL_RESYNC_CFG]) trk_rdata = trk_rdata | trk_resync_cfg;
    if (trk_rd_sel[SEL_SECTOR_CFG]) trk_rdata = trk_rdata | trk_sector_cfg;
    if (trk_rd_sel[SEL_SECTOR_CFG2]) trk_rdata = trk_rdata | trk_sector_cfg2;
    if (trk_rd_sel[SEL_PRE_CFG]) trk_rdata = trk_rdata | trk_pre_cfg;
    if (trk_rd_sel[SEL_PRE_SEARCH]) trk_rdata = trk_rdata | trk_pre_search;
    if (trk_rd_sel[SEL_WR_CFG]) trk_rdata = trk_rdata | trk_wr_cfg;
    if (trk_rd_sel[SEL_WR_PERIOD]) trk_rdata = trk_rdata | trk_wr_period;
    if (trk_rd_sel[SEL_LOOP_FREQ])
      trk_rdata[PERIOD_W-1:0] = trk_rdata[PERIOD_W-1:0] | trk_loop_freq;
    if (trk_rd_sel[SEL_LOOP_GAIN]) trk_rdata = trk_rdata | trk_loop_gain;
  end

  // Minimum low phase of the applied ENABLE. A write that clears a running
  // track's ENABLE loads the count, which runs down from the next cycle, and
  // a written ENABLE applies only once it is zero.
  assign trk_enable_applied = trk_ctrl_q[F_CTRL_ENABLE] && (trk_low_left == {LOW_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_low_left <= {LOW_COUNT_W{1'b0}};
    end else if (trk_wr[SEL_CTRL] && !trk_wdata[F_CTRL_ENABLE] && trk_enable_applied) begin
      trk_low_left <= LOW_COUNT_LOAD;
    end else if (trk_low_left != {LOW_COUNT_W{1'b0}}) begin
      trk_low_left <= trk_low_left - 1'b1;
    end
  end

  // register images
  assign trk_ctrl = {
    {(REG_W - CTRL_BITS) {1'b0}}, trk_ctrl_q[CTRL_BITS-1:F_CTRL_ENABLE+1], trk_enable_applied
  };
  assign trk_bit_period = {{(REG_W - PERIOD_W) {1'b0}}, trk_bit_period_q};
  assign trk_start_phase = {{(REG_W - PHASE_W) {1'b0}}, trk_start_phase_q};
  assign trk_fe_dc = {{(REG_W - FE_DC_W) {1'b0}}, trk_fe_dc_q};
  assign trk_fe_asym = {{(REG_W - FE_ASYM_W) {1'b0}}, trk_fe_asym_q};
  assign trk_fe_ta = {{(REG_W - FE_DET_W) {1'b0}}, trk_fe_ta_q};
  assign trk_fe_dropout = {{(REG_W - FE_DET_W) {1'b0}}, trk_fe_dropout_q};
  assign trk_agc_cfg = {
    {(REG_W - GAIN_VGA_LSB - VGA_W) {1'b0}},
    trk_vga_q,
    {(GAIN_VGA_LSB - FGAIN_W) {1'b0}},
    trk_fine_gain_q
  };
  assign trk_agc_loop = trk_agc_loop_q;
  assign trk_itr_loop = trk_itr_loop_q;
  assign trk_itr_slip = trk_itr_slip_q;
  assign trk_eq_cfg = trk_eq_cfg_q;
  assign trk_det_cfg = {{(REG_W - DET_CFG_W) {1'b0}}, trk_det_cfg_q};
  assign trk_det_target = {{(REG_W - 3 * TGT_W) {1'b0}}, trk_det_target_q};
  assign trk_stat_cfg = trk_stat_cfg_q;
  assign trk_sync_pattern = trk_sync_pattern_q;
  assign trk_sync_cfg = trk_sync_cfg_q;
  assign trk_resync_pattern = trk_resync_pattern_q;
  assign trk_resync_cfg = trk_resync_cfg_q;
  assign trk_sector_cfg = {
    {(REG_W - SECTOR_TRAIN_LSB - TRAIN_W) {1'b0}},
    trk_train_len_q,
    {(SECTOR_TRAIN_LSB - ROW_W) {1'b0}},
    trk_codewords_q
  };
  assign trk_sector_cfg2 = {{(REG_W - MISS_W) {1'b0}}, trk_miss_limit_q};
  assign trk_pre_cfg = trk_pre_cfg_q;
  assign trk_pre_search = trk_pre_search_q;
  assign trk_wr_cfg = trk_wr_cfg_q;
  assign trk_wr_period = trk_wr_period_q;

endmodule

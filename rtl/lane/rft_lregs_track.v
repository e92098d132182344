// Registers, event counters and interrupt status of one track. Writes and
// read decode come from rft_lregs, which registers the read data.
module rft_lregs_track (
    input wire clk,
    input wire rst_n,

    // access
    input  wire        trk_wr_en,
    input  wire [11:0] trk_addr,
    input  wire [31:0] trk_wdata,
    output reg  [31:0] trk_rdata,
    output reg         trk_addr_hit,
    output wire        trk_wr_refused,

    // register images
    output wire [31:0] trk_ctrl,
    output wire [31:0] trk_bit_period,
    output wire [31:0] trk_start_phase,
    output wire [31:0] trk_fe_dc,
    output wire [31:0] trk_fe_asym,
    output wire [31:0] trk_fe_ta,
    output wire [31:0] trk_fe_dropout,
    output wire [31:0] trk_agc_cfg,
    output wire [31:0] trk_agc_loop,
    output wire [31:0] trk_itr_loop,
    output wire [31:0] trk_itr_slip,
    output wire [31:0] trk_eq_cfg,
    output wire [31:0] trk_det_cfg,
    output wire [31:0] trk_det_target,
    output wire [31:0] trk_sync_pattern,
    output wire [31:0] trk_sync_cfg,
    output wire [31:0] trk_resync_pattern,
    output wire [31:0] trk_resync_cfg,
    output wire [31:0] trk_sector_cfg,
    output wire [31:0] trk_sector_cfg2,

    // command pulses
    output reg        trk_phase_load,
    output reg        trk_phase_step_valid,
    output reg [15:0] trk_phase_step,
    output reg        trk_sector_arm,
    output reg        trk_ctx_reset,

    // events and status
    input  wire [15:0] trk_event,
    input  wire [31:0] trk_status_in,
    output reg         trk_irq
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer CTRL_BITS = 5;
  localparam [PERIOD_W-1:0] PERIOD_MIN = 24'h2028F6;
  localparam [PERIOD_W-1:0] PERIOD_MAX = 24'hA00000;
  localparam [PERIOD_W-1:0] PERIOD_RESET = 24'h400000;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // resets of the unit registers
  localparam [15:0] FE_DC_RESET = 16'h6A00;
  localparam [19:0] FE_TA_RESET = 20'h4_2030;
  localparam [19:0] FE_DROPOUT_RESET = 20'h4_2008;
  localparam [9:0] FINE_GAIN_RESET = 10'h100;
  localparam [VGA_W-1:0] VGA_RESET = 8'h80;
  localparam [11:0] DET_CFG_RESET = 12'h382;
  localparam [TGT_W-1:0] TARGET_T0_RESET = 8'h20;
  localparam [31:0] MARK_CFG_RESET = 32'h20;
  localparam [3:0] MISS_LIMIT_RESET = 4'h4;

  // implemented bits of the mark search registers: LEN, TOL, M and WINDOW
  localparam [31:0] SYNC_CFG_BITS = 32'hFFF0_3F3F;
  localparam [31:0] RESYNC_CFG_BITS = 32'hFFFF_3F3F;

  reg  [  CTRL_BITS-1:0] trk_ctrl_q;
  reg  [   PERIOD_W-1:0] trk_bit_period_q;
  reg  [    PHASE_W-1:0] trk_start_phase_q;
  reg  [           15:0] trk_fe_dc_q;
  reg  [            9:0] trk_fe_asym_q;
  reg  [           19:0] trk_fe_ta_q;
  reg  [           19:0] trk_fe_dropout_q;
  reg  [            9:0] trk_fine_gain_q;
  reg  [      VGA_W-1:0] trk_vga_q;
  reg  [           11:0] trk_det_cfg_q;
  reg  [    3*TGT_W-1:0] trk_det_target_q;
  reg  [           31:0] trk_sync_pattern_q;
  reg  [           31:0] trk_sync_cfg_q;
  reg  [           31:0] trk_resync_pattern_q;
  reg  [           31:0] trk_resync_cfg_q;
  reg  [      ROW_W-1:0] trk_codewords_q;
  reg  [           11:0] trk_train_len_q;
  reg  [            3:0] trk_miss_limit_q;
  reg  [      EVT_W-1:0] trk_irq_status_q;
  reg  [      EVT_W-1:0] trk_irq_enable_q;
  wire [EVT_W*CNT_W-1:0] trk_count;

  wire                   trk_period_legal;
  wire                   trk_count_sel;
  wire [            3:0] trk_count_index;
  wire [      EVT_W-1:0] trk_w1c;

  // write decode
  assign trk_period_legal = (trk_wdata[PERIOD_W-1:0] >= PERIOD_MIN) &&
      (trk_wdata[PERIOD_W-1:0] <= PERIOD_MAX) && (trk_wdata[31:PERIOD_W] == 0);
  assign trk_wr_refused = trk_wr_en && (trk_addr == R_TRK_BIT_PERIOD) && !trk_period_legal;
  assign trk_count_sel = (trk_addr[11:6] == R_COUNT_BASE[11:6]);
  assign trk_count_index = trk_addr[5:2];
  assign trk_w1c = (trk_wr_en && (trk_addr == R_TRK_IRQ_STATUS)) ? trk_wdata[EVT_W-1:0] : {EVT_W{1'b0}};

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ctrl_q <= {CTRL_BITS{1'b0}};
      trk_bit_period_q <= PERIOD_RESET;
      trk_start_phase_q <= {PHASE_W{1'b0}};
      trk_fe_dc_q <= FE_DC_RESET;
      trk_fe_asym_q <= 10'd0;
      trk_fe_ta_q <= FE_TA_RESET;
      trk_fe_dropout_q <= FE_DROPOUT_RESET;
      trk_fine_gain_q <= FINE_GAIN_RESET;
      trk_vga_q <= VGA_RESET;
      trk_det_cfg_q <= DET_CFG_RESET;
      trk_det_target_q <= {{(2 * TGT_W) {1'b0}}, TARGET_T0_RESET};
      trk_sync_pattern_q <= 32'd0;
      trk_sync_cfg_q <= MARK_CFG_RESET;
      trk_resync_pattern_q <= 32'd0;
      trk_resync_cfg_q <= MARK_CFG_RESET;
      trk_codewords_q <= {ROW_W{1'b0}};
      trk_train_len_q <= 12'd0;
      trk_miss_limit_q <= MISS_LIMIT_RESET;
      trk_irq_enable_q <= {EVT_W{1'b0}};
    end else if (trk_wr_en) begin
      case (trk_addr)
        R_TRK_CTRL: trk_ctrl_q <= trk_wdata[CTRL_BITS-1:0];
        R_TRK_BIT_PERIOD: if (trk_period_legal) trk_bit_period_q <= trk_wdata[PERIOD_W-1:0];
        R_TRK_START_PHASE: trk_start_phase_q <= trk_wdata[PHASE_W-1:0];
        R_TRK_IRQ_ENABLE: trk_irq_enable_q <= trk_wdata[EVT_W-1:0];
        R_FE_DC: trk_fe_dc_q <= trk_wdata[15:0];
        R_FE_ASYM: trk_fe_asym_q <= trk_wdata[9:0];
        R_FE_TA: trk_fe_ta_q <= trk_wdata[19:0];
        R_FE_DROPOUT: trk_fe_dropout_q <= trk_wdata[19:0];
        R_AGC_CFG: begin
          trk_fine_gain_q <= trk_wdata[9:0];
          trk_vga_q <= trk_wdata[23:16];
        end
        R_DET_CFG: trk_det_cfg_q <= trk_wdata[11:0];
        R_DET_TARGET: trk_det_target_q <= trk_wdata[3*TGT_W-1:0];
        R_SYNC_PATTERN: trk_sync_pattern_q <= trk_wdata;
        R_SYNC_CFG: trk_sync_cfg_q <= trk_wdata & SYNC_CFG_BITS;
        R_RESYNC_PATTERN: trk_resync_pattern_q <= trk_wdata;
        R_RESYNC_CFG: trk_resync_cfg_q <= trk_wdata & RESYNC_CFG_BITS;
        R_SECTOR_CFG: begin
          trk_codewords_q <= trk_wdata[ROW_W-1:0];
          trk_train_len_q <= trk_wdata[27:16];
        end
        R_SECTOR_CFG2: trk_miss_limit_q <= trk_wdata[3:0];
        default: ;
      endcase
    end
  end

  // command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_phase_load <= 1'b0;
      trk_sector_arm <= 1'b0;
      trk_ctx_reset <= 1'b0;
      trk_phase_step_valid <= 1'b0;
      trk_phase_step <= {PHASE_W{1'b0}};
    end else begin
      trk_phase_load <= trk_wr_en && (trk_addr == R_TRK_CTRL) && trk_wdata[F_CTRL_PHASE_LOAD];
      trk_sector_arm <= trk_wr_en && (trk_addr == R_TRK_CTRL) && trk_wdata[F_CTRL_SECTOR_ARM];
      trk_ctx_reset <= trk_wr_en && (trk_addr == R_TRK_CTRL) && trk_wdata[F_CTRL_CTX_RESET];
      trk_phase_step_valid <= trk_wr_en && (trk_addr == R_TRK_PHASE_STEP);
      if (trk_wr_en && (trk_addr == R_TRK_PHASE_STEP)) trk_phase_step <= trk_wdata[PHASE_W-1:0];
    end
  end

  // Interrupt status: an event in the same cycle as its W1C write keeps the
  // bit set, so no event is lost to a clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_irq_status_q <= {EVT_W{1'b0}};
      trk_irq <= 1'b0;
    end else begin
      trk_irq_status_q <= (trk_irq_status_q & ~trk_w1c) | trk_event;
      trk_irq <= |(trk_irq_status_q & trk_irq_enable_q);
    end
  end

  // event counters, cleared by any write; an event in the clearing cycle counts
  genvar evt;
  generate
    for (evt = 0; evt < EVT_W; evt = evt + 1) begin : g_count
      wire             cnt_clear = trk_wr_en && trk_count_sel && (trk_count_index == evt);
      reg  [CNT_W-1:0] cnt_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= {CNT_W{1'b0}};
        end else if (cnt_clear) begin
          cnt_q <= {{(CNT_W - 1) {1'b0}}, trk_event[evt]};
        end else if (trk_event[evt] && (cnt_q != CNT_MAX)) begin
          cnt_q <= cnt_q + 1'b1;
        end
      end

      assign trk_count[evt*CNT_W+:CNT_W] = cnt_q;
    end
  endgenerate

  // read decode
  always @(*) begin
    trk_rdata = 32'd0;
    trk_addr_hit = 1'b1;
    if (trk_count_sel) begin
      trk_rdata[CNT_W-1:0] = trk_count[trk_count_index*CNT_W+:CNT_W];
    end else begin
      case (trk_addr)
        R_TRK_CTRL: trk_rdata[CTRL_BITS-1:0] = trk_ctrl_q;
        R_TRK_BIT_PERIOD: trk_rdata[PERIOD_W-1:0] = trk_bit_period_q;
        R_TRK_START_PHASE: trk_rdata[PHASE_W-1:0] = trk_start_phase_q;
        R_TRK_PHASE_STEP: trk_rdata = 32'd0;
        R_TRK_STATUS: trk_rdata = trk_status_in;
        R_TRK_IRQ_STATUS: trk_rdata[EVT_W-1:0] = trk_irq_status_q;
        R_TRK_IRQ_ENABLE: trk_rdata[EVT_W-1:0] = trk_irq_enable_q;
        R_FE_DC: trk_rdata[15:0] = trk_fe_dc_q;
        R_FE_ASYM: trk_rdata[9:0] = trk_fe_asym_q;
        R_FE_TA: trk_rdata[19:0] = trk_fe_ta_q;
        R_FE_DROPOUT: trk_rdata[19:0] = trk_fe_dropout_q;
        R_AGC_CFG: trk_rdata = trk_agc_cfg;
        R_AGC_LOOP: trk_rdata = 32'd0;
        R_ITR_LOOP: trk_rdata = 32'd0;
        R_ITR_SLIP: trk_rdata = 32'd0;
        R_EQ_CFG: trk_rdata = 32'd0;
        R_DET_CFG: trk_rdata[11:0] = trk_det_cfg_q;
        R_DET_TARGET: trk_rdata[3*TGT_W-1:0] = trk_det_target_q;
        R_STAT_CFG: trk_rdata = 32'd0;
        R_SYNC_PATTERN: trk_rdata = trk_sync_pattern_q;
        R_SYNC_CFG: trk_rdata = trk_sync_cfg_q;
        R_RESYNC_PATTERN: trk_rdata = trk_resync_pattern_q;
        R_RESYNC_CFG: trk_rdata = trk_resync_cfg_q;
        R_SECTOR_CFG: trk_rdata = trk_sector_cfg;
        R_SECTOR_CFG2: trk_rdata[3:0] = trk_miss_limit_q;
        R_PRE_CFG: trk_rdata = 32'd0;
        R_WR_CFG: trk_rdata = 32'd0;
        R_WR_PERIOD: trk_rdata = 32'd0;
        default: trk_addr_hit = 1'b0;
      endcase
    end
  end

  // register images
  assign trk_ctrl = {{(32 - CTRL_BITS) {1'b0}}, trk_ctrl_q};
  assign trk_bit_period = {{(32 - PERIOD_W) {1'b0}}, trk_bit_period_q};
  assign trk_start_phase = {{(32 - PHASE_W) {1'b0}}, trk_start_phase_q};
  assign trk_fe_dc = {16'd0, trk_fe_dc_q};
  assign trk_fe_asym = {22'd0, trk_fe_asym_q};
  assign trk_fe_ta = {12'd0, trk_fe_ta_q};
  assign trk_fe_dropout = {12'd0, trk_fe_dropout_q};
  assign trk_agc_cfg = {8'd0, trk_vga_q, 6'd0, trk_fine_gain_q};
  assign trk_agc_loop = 32'd0;
  assign trk_itr_loop = 32'd0;
  assign trk_itr_slip = 32'd0;
  assign trk_eq_cfg = 32'd0;
  assign trk_det_cfg = {20'd0, trk_det_cfg_q};
  assign trk_det_target = {{(32 - 3 * TGT_W) {1'b0}}, trk_det_target_q};
  assign trk_sync_pattern = trk_sync_pattern_q;
  assign trk_sync_cfg = trk_sync_cfg_q;
  assign trk_resync_pattern = trk_resync_pattern_q;
  assign trk_resync_cfg = trk_resync_cfg_q;
  assign trk_sector_cfg = {4'd0, trk_train_len_q, 4'd0, trk_codewords_q};
  assign trk_sector_cfg2 = {28'd0, trk_miss_limit_q};

endmodule

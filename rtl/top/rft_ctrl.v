// APB3 completer, global registers and the interrupt output. A transfer is
// captured in its setup phase and passed to one lane or to the servo
// registers, or served here for the global block. The response is
// registered, so pready rises two cycles after the setup phase for the global
// block, three for a track or servo register, and later for a detector or
// equalizer memory that waits for its port. An access phase found while idle
// belongs to a transfer held through a block reset, and it is taken like a
// setup phase.
module rft_ctrl #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr,
    ctrl_lreg_req,
    ctrl_lreg_write,
    ctrl_lreg_track,
    ctrl_lreg_addr,
    ctrl_lreg_wdata,
    lane_lreg_ack,
    lane_lreg_rdata,
    lane_lreg_err,
    lane_lreg_irq,
    ctrl_sreg_req,
    servo_sreg_ack,
    servo_sreg_rdata,
    servo_sreg_err,
    servo_irq,
    ctrl_out_cfg,
    out_overflow,
    ctrl_ppp_cfg,
    ctrl_ppp_event_list,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = NUM_LANES;
  localparam integer REG_W = APB_DATA_W;
  localparam integer MAX_LANES = 8;
  localparam integer PPP_EVENT_REG_W = 17;
  localparam integer PPP_INDEX_LSB = 2;
  localparam integer PPP_INDEX_W = 3;
  localparam integer PPP_BLOCK_LSB = PPP_INDEX_LSB + PPP_INDEX_W;
  localparam [7:0] SKEW_LIMIT_RESET = 8'd64;
  localparam integer CONFIG_TPL_LSB = 4;
  localparam integer SUMMARY_W = SUMMARY_SERVO + 1;
  localparam integer CONFIG_TAPS_LSB = 8;
  localparam [ADDR_BLOCK_W-1:0] GLOBAL_BLOCK = BLOCK_GLOBAL[ADDR_BLOCK_W-1:0];
  localparam [ADDR_BLOCK_W-1:0] SERVO_BLOCK = BLOCK_SERVO[ADDR_BLOCK_W-1:0];
  localparam [SLOT_W:0] TPL_COUNT = TRACKS_PER_LANE[SLOT_W:0];

  // transfer state
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  output reg [APB_DATA_W-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output reg [NUM_LANES-1:0] ctrl_lreg_req;
  output reg ctrl_lreg_write;
  output reg [SLOT_W-1:0] ctrl_lreg_track;
  output reg [REG_OFS_W-1:0] ctrl_lreg_addr;
  output reg [REG_W-1:0] ctrl_lreg_wdata;
  input wire [NUM_LANES-1:0] lane_lreg_ack;
  input wire [NUM_LANES*REG_W-1:0] lane_lreg_rdata;
  input wire [NUM_LANES-1:0] lane_lreg_err;
  input wire [NUM_LANES-1:0] lane_lreg_irq;
  output reg ctrl_sreg_req;
  input wire servo_sreg_ack;
  input wire [REG_W-1:0] servo_sreg_rdata;
  input wire servo_sreg_err;
  input wire servo_irq;
  output wire [REG_W-1:0] ctrl_out_cfg;
  input wire out_overflow;
  output wire [REG_W-1:0] ctrl_ppp_cfg;
  output wire [NUM_PPP_EVENTS*REG_W-1:0] ctrl_ppp_event_list;
  output reg irq;

  reg     [                1:0] ctrl_state;
  reg     [      REG_OFS_W-1:0] ctrl_offset_s1;
  reg                           ctrl_write_s1;
  reg     [PPP_EVENT_REG_W-1:0] ctrl_wdata_s1;
  reg                           ctrl_global_s1;

  // global registers
  reg     [   SKEW_LIMIT_W-1:0] ctrl_skew_limit;
  reg                           ctrl_irq_status;
  reg                           ctrl_irq_enable;
  reg     [          CNT_W-1:0] ctrl_overflow_count;
  reg     [          REG_W-1:0] ctrl_ppp_cfg_q;
  reg     [          REG_W-1:0] ctrl_ppp_event_q    [0:NUM_PPP_EVENTS-1];

  wire                          ctrl_setup;
  wire    [   ADDR_BLOCK_W-1:0] ctrl_block;
  wire    [         SLOT_W-1:0] ctrl_track;
  wire                          ctrl_lane_hit;
  wire                          ctrl_lane_ok;
  wire                          ctrl_servo_ok;
  wire                          ctrl_global_ok;
  wire                          ctrl_global_wr;
  wire                          ctrl_ppp_event_sel;
  reg     [          REG_W-1:0] ctrl_global_rdata;
  reg                           ctrl_global_hit;
  wire                          ctrl_unit_ack;
  reg     [          REG_W-1:0] ctrl_unit_rdata;
  wire                          ctrl_unit_err;
  wire    [      SUMMARY_W-1:0] ctrl_summary;
  reg     [             NL-1:0] ctrl_lane_sel;
  reg     [      MAX_LANES-1:0] ctrl_lane_irq_all;
  wire    [    PPP_INDEX_W-1:0] ctrl_ppp_index;
  integer                       lane;
  integer                       source;
  integer                       evt;

  // Request decode, a setup phase or an access phase not yet answered. pready
  // is high in the last access cycle of the transfer that it answers, which
  // must not be taken again.
  assign ctrl_setup = psel && (!penable || !pready) && (ctrl_state == ST_IDLE);
  assign ctrl_block = paddr[ADDR_BLOCK_LSB+:ADDR_BLOCK_W];
  assign ctrl_track = paddr[ADDR_TRACK_LSB+:SLOT_W];
  assign ctrl_global_ok = (ctrl_block == GLOBAL_BLOCK) && (ctrl_track == 2'd0) &&
      (paddr[1:0] == 2'b00);

  // A block number at or above NUM_LANES matches no lane select and is
  // refused here, so no lane sees it and the answer carries zero read data.
  always @(*) begin
    for (lane = 0; lane < NL; lane = lane + 1)
    ctrl_lane_sel[lane] = (ctrl_block == lane[ADDR_BLOCK_W-1:0]);
  end

  assign ctrl_lane_hit = |ctrl_lane_sel;
  assign ctrl_lane_ok  = ctrl_lane_hit && ({1'b0, ctrl_track} < TPL_COUNT) && (paddr[1:0] == 2'b00);

  // The servo block takes the head in the track field and shares the lane
  // bus fields, which a lane reads only with its own request.
  assign ctrl_servo_ok = (ctrl_block == SERVO_BLOCK) && (paddr[1:0] == 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state <= ST_IDLE;
      ctrl_offset_s1 <= {REG_OFS_W{1'b0}};
      ctrl_write_s1 <= 1'b0;
      ctrl_wdata_s1 <= {PPP_EVENT_REG_W{1'b0}};
      ctrl_global_s1 <= 1'b0;
      ctrl_lreg_req <= {NL{1'b0}};
      ctrl_sreg_req <= 1'b0;
      ctrl_lreg_write <= 1'b0;
      ctrl_lreg_track <= {SLOT_W{1'b0}};
      ctrl_lreg_addr <= {REG_OFS_W{1'b0}};
      ctrl_lreg_wdata <= {REG_W{1'b0}};
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= {REG_W{1'b0}};
    end else begin
      ctrl_lreg_req <= {NL{1'b0}};
      ctrl_sreg_req <= 1'b0;
      pready <= 1'b0;
      pslverr <= 1'b0;
      case (ctrl_state)
        ST_IDLE: begin
          if (ctrl_setup) begin
            ctrl_offset_s1 <= paddr[REG_OFS_W-1:0];
            ctrl_write_s1  <= pwrite;
            ctrl_wdata_s1  <= pwdata[PPP_EVENT_REG_W-1:0];
            ctrl_global_s1 <= ctrl_global_ok;
            if (ctrl_lane_ok || ctrl_servo_ok) begin
              ctrl_lreg_req <= ctrl_lane_ok ? ctrl_lane_sel : {NL{1'b0}};
              ctrl_sreg_req <= ctrl_servo_ok;
              ctrl_lreg_write <= pwrite;
              ctrl_lreg_track <= ctrl_track;
              ctrl_lreg_addr <= paddr[REG_OFS_W-1:0];
              ctrl_lreg_wdata <= pwdata;
              ctrl_state <= ST_WAIT;
            end else begin
              ctrl_state <= ST_DONE;
            end
          end
        end
        ST_WAIT: begin
          if (ctrl_unit_ack) begin
            pready <= 1'b1;
            pslverr <= ctrl_unit_err;
            prdata <= ctrl_write_s1 ? {REG_W{1'b0}} : ctrl_unit_rdata;
            ctrl_state <= ST_IDLE;
          end
        end
        ST_DONE: begin
          pready <= 1'b1;
          pslverr <= !(ctrl_global_s1 && ctrl_global_hit);
          prdata <= (ctrl_write_s1 || !ctrl_global_s1) ? {REG_W{1'b0}} : ctrl_global_rdata;
          ctrl_state <= ST_IDLE;
        end
        default: ctrl_state <= ST_IDLE;
      endcase
    end
  end

  // lane or servo response, one unit answers at a time and its ack selects
  // its data
  assign ctrl_unit_ack = |lane_lreg_ack || servo_sreg_ack;
  assign ctrl_unit_err = |(lane_lreg_err & lane_lreg_ack) || (servo_sreg_err && servo_sreg_ack);

  always @(*) begin
    ctrl_unit_rdata = servo_sreg_rdata & {REG_W{servo_sreg_ack}};
    for (source = 0; source < NL; source = source + 1)
    ctrl_unit_rdata = ctrl_unit_rdata |
        (lane_lreg_rdata[source*REG_W+:REG_W] & {REG_W{lane_lreg_ack[source]}});
  end

  // global registers, written in the cycle after the setup phase
  assign ctrl_global_wr = (ctrl_state == ST_DONE) && ctrl_global_s1 && ctrl_write_s1 &&
      ctrl_global_hit;
  assign ctrl_ppp_event_sel = (ctrl_offset_s1[REG_OFS_W-1:PPP_BLOCK_LSB] ==
                               R_GLB_PPP_EVENT_BASE[REG_OFS_W-1:PPP_BLOCK_LSB]);
  assign ctrl_ppp_index = ctrl_offset_s1[PPP_INDEX_LSB+:PPP_INDEX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_skew_limit <= SKEW_LIMIT_RESET;
      ctrl_irq_enable <= 1'b0;
      ctrl_ppp_cfg_q  <= {REG_W{1'b0}};
    end else if (ctrl_global_wr) begin
      case (ctrl_offset_s1)
        R_GLB_OUT_CFG: ctrl_skew_limit <= ctrl_wdata_s1[SKEW_LIMIT_W-1:0];
        R_GLB_IRQ_ENABLE: ctrl_irq_enable <= ctrl_wdata_s1[0];
        R_GLB_PPP_CFG:
        ctrl_ppp_cfg_q <= {{(REG_W - PPP_EVENT_REG_W) {1'b0}}, ctrl_wdata_s1} & MASK_GLB_PPP_CFG;
        default: ;
      endcase
    end
  end

  // post-processor event list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (evt = 0; evt < NUM_PPP_EVENTS; evt = evt + 1) ctrl_ppp_event_q[evt] <= {REG_W{1'b0}};
    end else begin
      for (evt = 0; evt < NUM_PPP_EVENTS; evt = evt + 1) begin
        if (ctrl_global_wr && ctrl_ppp_event_sel && (ctrl_ppp_index == evt[PPP_INDEX_W-1:0])) begin
          ctrl_ppp_event_q[evt] <= {{(REG_W - PPP_EVENT_REG_W) {1'b0}}, ctrl_wdata_s1} &
              MASK_GLB_PPP_EVENT;
        end
      end
    end
  end

  // A row discard in the cycle of a clear wins, so the status bit stays set
  // and the counter restarts at one, as for the track events.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_irq_status <= 1'b0;
      ctrl_overflow_count <= {CNT_W{1'b0}};
    end else begin
      ctrl_irq_status <= (ctrl_irq_status && !(ctrl_global_wr &&
          (ctrl_offset_s1 == R_GLB_IRQ_STATUS) && ctrl_wdata_s1[0])) || out_overflow;
      if (ctrl_global_wr && (ctrl_offset_s1 == R_GLB_OVERFLOW_COUNT)) begin
        ctrl_overflow_count <= {{(CNT_W - 1) {1'b0}}, out_overflow};
      end else if (out_overflow && (ctrl_overflow_count != {CNT_W{1'b1}})) begin
        ctrl_overflow_count <= ctrl_overflow_count + 1'b1;
      end
    end
  end

  always @(*) begin
    ctrl_lane_irq_all = {MAX_LANES{1'b0}};
    ctrl_lane_irq_all[NL-1:0] = lane_lreg_irq;
  end

  assign ctrl_summary = {servo_irq, ctrl_irq_status && ctrl_irq_enable, ctrl_lane_irq_all};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq <= 1'b0;
    else irq <= |ctrl_summary;
  end

  // global read decode
  always @(*) begin
    ctrl_global_rdata = {REG_W{1'b0}};
    ctrl_global_hit   = 1'b1;
    case (ctrl_offset_s1)
      R_GLB_ID: ctrl_global_rdata = RDC_ID_VALUE;
      R_GLB_CONFIG: begin
        ctrl_global_rdata[CONFIG_TPL_LSB-1:0] = NUM_LANES[CONFIG_TPL_LSB-1:0];
        ctrl_global_rdata[CONFIG_TAPS_LSB-1:CONFIG_TPL_LSB] =
            TRACKS_PER_LANE[CONFIG_TAPS_LSB-CONFIG_TPL_LSB-1:0];
        ctrl_global_rdata[CONFIG_TAPS_LSB+:5] = FIR_TAPS[4:0];
        ctrl_global_rdata[F_CONFIG_SERVO] = 1'b1;
      end
      R_GLB_OUT_CFG: ctrl_global_rdata[SKEW_LIMIT_W-1:0] = ctrl_skew_limit;
      R_GLB_IRQ_SUMMARY: ctrl_global_rdata[SUMMARY_SERVO:0] = ctrl_summary;
      R_GLB_IRQ_STATUS: ctrl_global_rdata[0] = ctrl_irq_status;
      R_GLB_IRQ_ENABLE: ctrl_global_rdata[0] = ctrl_irq_enable;
      R_GLB_OVERFLOW_COUNT: ctrl_global_rdata[CNT_W-1:0] = ctrl_overflow_count;
      R_GLB_PPP_CFG: ctrl_global_rdata = ctrl_ppp_cfg_q;
      default: begin
        ctrl_global_hit   = ctrl_ppp_event_sel;
        ctrl_global_rdata = ctrl_ppp_event_sel ? ctrl_ppp_event_q[ctrl_ppp_index] : {REG_W{1'b0}};
      end
    endcase
  end

  assign ctrl_out_cfg = {{(REG_W - SKEW_LIMIT_W) {1'b0}}, ctrl_skew_limit};
  assign ctrl_ppp_cfg = ctrl_ppp_cfg_q;

  genvar list;
  generate
    for (list = 0; list < NUM_PPP_EVENTS; list = list + 1) begin : g_ppp_event
      assign ctrl_ppp_event_list[list*REG_W+:REG_W] = ctrl_ppp_event_q[list];
    end
  endgenerate

endmodule

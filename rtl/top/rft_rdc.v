// Read channel block: NUM_LANES lanes, the output scheduler, the servo
// demodulator and the register port
module rft_rdc #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    adc_sample,
    adc_frame,
    afe_valid,
    afe_track,
    afe_vga,
    afe_offset,
    wr_tdata,
    wr_tvalid,
    wr_tready,
    wr_tlast,
    wb_strobe,
    wb_track,
    wb_nrz,
    wb_precomp,
    wb_gate,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    m_axis_tuser,
    servo_sample,
    servo_frame,
    m_servo_tdata,
    m_servo_tvalid,
    m_servo_tready,
    m_servo_tlast,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = NUM_LANES;
  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam integer REG_W = APB_DATA_W;
  localparam integer BYTE_W = 8;
  localparam integer PPP_LIST_W = NUM_PPP_EVENTS * REG_W;

  input wire clk;
  input wire rst_n;
  input wire [NL*ADC_W-1:0] adc_sample;
  input wire [NL-1:0] adc_frame;
  output wire [NL-1:0] afe_valid;
  output wire [NL*SLOT_W-1:0] afe_track;
  output wire [NL*VGA_W-1:0] afe_vga;
  output wire [NL*OFS_W-1:0] afe_offset;
  input wire [NT*BYTE_W-1:0] wr_tdata;
  input wire [NT-1:0] wr_tvalid;
  output wire [NT-1:0] wr_tready;
  input wire [NT-1:0] wr_tlast;
  output wire [NL-1:0] wb_strobe;
  output wire [NL*SLOT_W-1:0] wb_track;
  output wire [NL-1:0] wb_nrz;
  output wire [NL*PRECOMP_W-1:0] wb_precomp;
  output wire [NT-1:0] wb_gate;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire [AXIS_W-1:0] m_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire m_axis_tlast;
  output wire [TUSER_W-1:0] m_axis_tuser;
  input wire [SRV_ADC_W-1:0] servo_sample;
  input wire servo_frame;
  output wire [SRV_REC_W-1:0] m_servo_tdata;
  output wire m_servo_tvalid;
  input wire m_servo_tready;
  output wire m_servo_tlast;
  output wire irq;

  wire                  sys_rst_n;

  // lane register bus
  wire [        NL-1:0] ctrl_lreg_req;
  wire                  ctrl_lreg_write;
  wire [           1:0] ctrl_lreg_track;
  wire [          11:0] ctrl_lreg_addr;
  wire [          31:0] ctrl_lreg_wdata;
  wire [        NL-1:0] lane_lreg_ack;
  wire [     NL*32-1:0] lane_lreg_rdata;
  wire [        NL-1:0] lane_lreg_err;
  wire [        NL-1:0] lane_lreg_irq;
  wire [          31:0] ctrl_out_cfg;
  wire [          31:0] ctrl_ppp_cfg;
  wire [PPP_LIST_W-1:0] ctrl_ppp_event_list;
  wire                  out_overflow;

  // servo register bus
  wire                  ctrl_sreg_req;
  wire                  servo_sreg_ack;
  wire [          31:0] servo_sreg_rdata;
  wire                  servo_sreg_err;
  wire                  servo_irq;

  // segment interface
  wire [        NL-1:0] out_seg_rd_req;
  wire [      NL*2-1:0] out_seg_rd_track;
  wire [      NL*3-1:0] out_seg_rd_beat;
  wire [     NL*64-1:0] lane_seg_rd_data;
  wire [        NL-1:0] out_seg_pop;
  wire [      NL*2-1:0] out_seg_pop_track;
  wire [      NT*3-1:0] lane_seg_count;
  wire [     NT*12-1:0] lane_seg_head_row;
  wire [      NT*9-1:0] lane_seg_head_meta;
  wire [     NT*18-1:0] lane_frm_pos;
  wire [        NT-1:0] lane_frm_pos_found;
  wire [        NT-1:0] lane_frm_active;
  wire [        NT-1:0] lane_enable;
  wire [     NL*16-1:0] out_event;
  wire [      NL*2-1:0] out_event_track;

  rft_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(sys_rst_n)
  );

  rft_ctrl #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .FIR_TAPS(FIR_TAPS)
  ) u_ctrl (
      .clk(clk),
      .rst_n(sys_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ctrl_lreg_req(ctrl_lreg_req),
      .ctrl_lreg_write(ctrl_lreg_write),
      .ctrl_lreg_track(ctrl_lreg_track),
      .ctrl_lreg_addr(ctrl_lreg_addr),
      .ctrl_lreg_wdata(ctrl_lreg_wdata),
      .lane_lreg_ack(lane_lreg_ack),
      .lane_lreg_rdata(lane_lreg_rdata),
      .lane_lreg_err(lane_lreg_err),
      .lane_lreg_irq(lane_lreg_irq),
      .ctrl_sreg_req(ctrl_sreg_req),
      .servo_sreg_ack(servo_sreg_ack),
      .servo_sreg_rdata(servo_sreg_rdata),
      .servo_sreg_err(servo_sreg_err),
      .servo_irq(servo_irq),
      .ctrl_out_cfg(ctrl_out_cfg),
      .out_overflow(out_overflow),
      .ctrl_ppp_cfg(ctrl_ppp_cfg),
      .ctrl_ppp_event_list(ctrl_ppp_event_list),
      .irq(irq)
  );

  genvar lane;

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      rft_lane #(
          .TRACKS_PER_LANE(TRACKS_PER_LANE),
          .FIR_TAPS(FIR_TAPS)
      ) u_lane (
          .clk(clk),
          .rst_n(sys_rst_n),
          .adc_sample(adc_sample[lane*8+:8]),
          .adc_frame(adc_frame[lane]),
          .afe_valid(afe_valid[lane]),
          .afe_track(afe_track[lane*2+:2]),
          .afe_vga(afe_vga[lane*8+:8]),
          .afe_offset(afe_offset[lane*8+:8]),
          .wr_tdata(wr_tdata[lane*TPL*BYTE_W+:TPL*BYTE_W]),
          .wr_tvalid(wr_tvalid[lane*TPL+:TPL]),
          .wr_tready(wr_tready[lane*TPL+:TPL]),
          .wr_tlast(wr_tlast[lane*TPL+:TPL]),
          .wb_strobe(wb_strobe[lane]),
          .wb_track(wb_track[lane*SLOT_W+:SLOT_W]),
          .wb_nrz(wb_nrz[lane]),
          .wb_precomp(wb_precomp[lane*PRECOMP_W+:PRECOMP_W]),
          .wb_gate(wb_gate[lane*TPL+:TPL]),
          .ppp_cfg(ctrl_ppp_cfg),
          .ppp_event_list(ctrl_ppp_event_list),
          .lreg_req(ctrl_lreg_req[lane]),
          .lreg_write(ctrl_lreg_write),
          .lreg_track(ctrl_lreg_track),
          .lreg_addr(ctrl_lreg_addr),
          .lreg_wdata(ctrl_lreg_wdata),
          .lreg_ack(lane_lreg_ack[lane]),
          .lreg_rdata(lane_lreg_rdata[lane*32+:32]),
          .lreg_err(lane_lreg_err[lane]),
          .lreg_irq(lane_lreg_irq[lane]),
          .seg_rd_req(out_seg_rd_req[lane]),
          .seg_rd_track(out_seg_rd_track[lane*2+:2]),
          .seg_rd_beat(out_seg_rd_beat[lane*3+:3]),
          .seg_rd_data(lane_seg_rd_data[lane*64+:64]),
          .seg_pop(out_seg_pop[lane]),
          .seg_pop_track(out_seg_pop_track[lane*2+:2]),
          .seg_count(lane_seg_count[lane*TPL*3+:TPL*3]),
          .seg_head_row(lane_seg_head_row[lane*TPL*12+:TPL*12]),
          .seg_head_meta(lane_seg_head_meta[lane*TPL*9+:TPL*9]),
          .frm_pos(lane_frm_pos[lane*TPL*18+:TPL*18]),
          .frm_pos_found(lane_frm_pos_found[lane*TPL+:TPL]),
          .frm_active(lane_frm_active[lane*TPL+:TPL]),
          .lregs_enable(lane_enable[lane*TPL+:TPL]),
          .out_event(out_event[lane*16+:16]),
          .out_event_track(out_event_track[lane*2+:2])
      );
    end
  endgenerate

  rft_out #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_out (
      .clk(clk),
      .rst_n(sys_rst_n),
      .ctrl_out_cfg(ctrl_out_cfg),
      .seg_rd_req(out_seg_rd_req),
      .seg_rd_track(out_seg_rd_track),
      .seg_rd_beat(out_seg_rd_beat),
      .seg_rd_data(lane_seg_rd_data),
      .seg_pop(out_seg_pop),
      .seg_pop_track(out_seg_pop_track),
      .seg_count(lane_seg_count),
      .seg_head_row(lane_seg_head_row),
      .seg_head_meta(lane_seg_head_meta),
      .frm_pos(lane_frm_pos),
      .frm_pos_found(lane_frm_pos_found),
      .frm_active(lane_frm_active),
      .lregs_enable(lane_enable),
      .out_event(out_event),
      .out_event_track(out_event_track),
      .out_overflow(out_overflow),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

  rft_servo u_servo (
      .clk(clk),
      .rst_n(sys_rst_n),
      .servo_sample(servo_sample),
      .servo_frame(servo_frame),
      .sreg_req(ctrl_sreg_req),
      .sreg_write(ctrl_lreg_write),
      .sreg_head(ctrl_lreg_track),
      .sreg_addr(ctrl_lreg_addr),
      .sreg_wdata(ctrl_lreg_wdata),
      .sreg_ack(servo_sreg_ack),
      .sreg_rdata(servo_sreg_rdata),
      .sreg_err(servo_sreg_err),
      .srv_irq(servo_irq),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tlast(m_servo_tlast)
  );

endmodule

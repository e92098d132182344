// Stand-in for rft_rdc in gate-level runs: the synthesized netlist of one
// lane with the servo demodulator (renamed rft_rdc_gates), and a check that
// every control output is known from the first clock edge after reset on
module rft_rdc #(
    parameter integer NUM_LANES = 1,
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

  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"

  localparam integer NL = NUM_LANES;
  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam integer BYTE_W = 8;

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

  // the netlist is built for one size only
  initial begin
    if (NUM_LANES != 1 || TRACKS_PER_LANE != 4 || FIR_TAPS != 10) begin
      $fatal(1, "the gate-level netlist has 1 lane of 4 tracks and 10 taps, not %0d/%0d/%0d",
             NUM_LANES, TRACKS_PER_LANE, FIR_TAPS);
    end
  end

  rft_rdc_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_frame(adc_frame),
      .afe_valid(afe_valid),
      .afe_track(afe_track),
      .afe_vga(afe_vga),
      .afe_offset(afe_offset),
      .wr_tdata(wr_tdata),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tlast(wr_tlast),
      .wb_strobe(wb_strobe),
      .wb_track(wb_track),
      .wb_nrz(wb_nrz),
      .wb_precomp(wb_precomp),
      .wb_gate(wb_gate),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .servo_sample(servo_sample),
      .servo_frame(servo_frame),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tlast(m_servo_tlast),
      .irq(irq)
  );

  // control outputs known out of reset
  wire [NL+NT+NL+NT+7-1:0] control_outputs = {
    afe_valid,
    wr_tready,
    wb_strobe,
    wb_gate,
    pready,
    pslverr,
    m_axis_tvalid,
    m_axis_tlast,
    m_servo_tvalid,
    m_servo_tlast,
    irq
  };
  bit reset_seen;
  bit released;
  int unsigned known_cycles;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    released <= reset_seen && rst_n;
    if (released) begin
      known_cycles <= known_cycles + 1;
      if ($isunknown(control_outputs)) begin
        $error("control output unknown after reset: %b", control_outputs);
      end
    end
  end

  final begin
    if (known_cycles == 0) $error("the run never left reset, so no control output was checked");
    else $display("GATE-LEVEL: control outputs known in all %0d cycles after reset", known_cycles);
  end

endmodule

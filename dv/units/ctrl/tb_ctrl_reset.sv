// APB transfers held through a block reset. A requester starts a transfer,
// rst_n falls in its setup or access phase for 1 to 6 cycles and rises at a
// random point of the cycle, and the requester holds the transfer as APB
// requires. The transfer must be answered after the release and served on
// the registers as they are after reset, and the port must then serve a
// read-back. Two stub lanes and a stub servo block answer their requests in
// the next cycle from a register file that the block reset clears.
`timescale 1ns / 1ps

module tb_ctrl_reset;

  localparam int NUM_LANES = 2;
  localparam int TPL = 4;
  localparam int REG_W = 32;
  localparam int CASES = 60;
  localparam int ANSWER_LIMIT = 40;
  localparam real PERIOD = 3.0;
  localparam real DRIVE = PERIOD * 0.1;
  localparam logic [3:0] BLOCK_GLOBAL = 4'd8;
  localparam logic [3:0] BLOCK_SERVO = 4'd9;
  localparam logic [11:0] R_GLB_OUT_CFG = 12'h008;
  localparam logic [31:0] SKEW_LIMIT_RESET = 32'd64;
  localparam logic [31:0] SKEW_LIMIT_MASK = 32'hFF;
  localparam logic [15:0] SERVO_TAG = 16'h5E00;

  logic                       clk;
  logic                       rst_n;
  logic                       sys_rst_n;
  logic [               17:0] paddr;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [               31:0] pwdata;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic [      NUM_LANES-1:0] ctrl_lreg_req;
  logic                       ctrl_lreg_write;
  logic [                1:0] ctrl_lreg_track;
  logic [               11:0] ctrl_lreg_addr;
  logic [               31:0] ctrl_lreg_wdata;
  logic [      NUM_LANES-1:0] lane_lreg_ack;
  logic [NUM_LANES*REG_W-1:0] lane_lreg_rdata;
  logic [      NUM_LANES-1:0] lane_lreg_err;
  logic [      NUM_LANES-1:0] lane_lreg_irq;
  logic                       ctrl_sreg_req;
  logic                       servo_sreg_ack;
  logic [               31:0] servo_sreg_rdata;
  logic                       servo_sreg_err;
  logic                       servo_irq;
  logic [               31:0] ctrl_out_cfg;
  logic                       out_overflow;
  logic [               31:0] ctrl_ppp_cfg;
  logic [           8*32-1:0] ctrl_ppp_event_list;
  logic                       irq;

  rft_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(sys_rst_n)
  );

  rft_ctrl #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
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

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // stub lanes: one register file of 16 words per track, cleared by the
  // block reset
  logic [31:0] lane_regs[NUM_LANES][TPL][16];

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      lane_lreg_ack   <= '0;
      lane_lreg_rdata <= '0;
      for (int l = 0; l < NUM_LANES; l++)
      for (int t = 0; t < TPL; t++) for (int r = 0; r < 16; r++) lane_regs[l][t][r] <= '0;
    end else begin
      lane_lreg_ack   <= ctrl_lreg_req;
      lane_lreg_rdata <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (ctrl_lreg_req[l] && ctrl_lreg_write)
          lane_regs[l][ctrl_lreg_track][ctrl_lreg_addr[5:2]] <= ctrl_lreg_wdata;
        if (ctrl_lreg_req[l] && !ctrl_lreg_write)
          lane_lreg_rdata[l*REG_W+:REG_W] <= lane_regs[l][ctrl_lreg_track][ctrl_lreg_addr[5:2]];
      end
    end
  end

  // stub servo block: reads return a tag and the offset
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      servo_sreg_ack   <= 1'b0;
      servo_sreg_rdata <= '0;
    end else begin
      servo_sreg_ack   <= ctrl_sreg_req;
      servo_sreg_rdata <= {SERVO_TAG, 4'd0, ctrl_lreg_addr};
    end
  end

  assign lane_lreg_err = '0;
  assign lane_lreg_irq = '0;
  assign servo_sreg_err = 1'b0;
  assign servo_irq = 1'b0;
  assign out_overflow = 1'b0;

  int seed;
  int errors = 0;
  int answered_after_release = 0;

  // one transfer; with reset_phase 0 or 1, rst_n falls in the setup or the
  // access phase and is held low for reset_cycles
  task automatic transfer(input logic [17:0] addr, input bit write, input logic [31:0] wdata,
                          input int reset_phase, input int reset_cycles, input real release_at,
                          output logic [31:0] rdata, output bit error);
    int waited;
    bit released;
    @(posedge clk);
    #(DRIVE);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = wdata;
    if (reset_phase == 0) begin
      #(PERIOD * 0.3);
      rst_n = 1'b0;
    end
    @(posedge clk);
    #(DRIVE);
    penable = 1'b1;
    if (reset_phase == 1) begin
      #(PERIOD * 0.3);
      rst_n = 1'b0;
    end
    released = reset_phase < 0;
    waited   = 0;
    while (1) begin
      if (!released) begin
        repeat (reset_cycles) @(posedge clk);
        #(PERIOD * release_at);
        rst_n = 1'b1;
        released = 1'b1;
      end
      @(posedge clk);
      if (pready) break;
      waited++;
      if (waited > ANSWER_LIMIT) begin
        $error("transfer at 0x%05h not answered %0d cycles after the release", addr, ANSWER_LIMIT);
        errors++;
        break;
      end
    end
    if (reset_phase >= 0 && pready) answered_after_release++;
    rdata = prdata;
    error = pslverr;
    #(DRIVE);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [17:0] lane_addr(int lane, int track, int register);
    return {4'(lane), 2'(track), 12'(register * 4)};
  endfunction

  initial begin
    logic [17:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    logic [31:0] want;
    bit error;
    bit write;
    int target;
    int phase;
    int cycles;
    int lane;
    int track;
    int register;
    real release_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    repeat (4) @(posedge clk);
    #(PERIOD * 0.5);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int c = 0; c < CASES; c++) begin
      target = $urandom(seed + c) % 3;
      write = 1'($urandom % 2);
      phase = $urandom % 2;
      cycles = 1 + $urandom % 6;
      release_at = 0.05 + 0.9 * ($urandom % 1000) / 1000.0;
      wdata = $urandom;
      lane = $urandom % NUM_LANES;
      track = $urandom % TPL;
      register = $urandom % 16;
      if (target == 2) write = 1'b0;
      case (target)
        0: addr = {BLOCK_GLOBAL, 2'd0, R_GLB_OUT_CFG};
        1: addr = lane_addr(lane, track, register);
        default: addr = {BLOCK_SERVO, 2'(track), 12'(register * 4)};
      endcase

      // the held transfer, served after the reset
      transfer(addr, write, wdata, phase, cycles, release_at, rdata, error);
      case (target)
        0: want = SKEW_LIMIT_RESET;
        1: want = '0;
        default: want = {SERVO_TAG, 4'd0, 12'(register * 4)};
      endcase
      if (write) want = '0;
      if (error || rdata !== want) begin
        $error(
            "case %0d: held %s of 0x%05h answered with error %0d and data 0x%08h, expected 0x%08h",
            c, write ? "write" : "read", addr, error, rdata, want);
        errors++;
      end

      // a read-back shows the held write applied after the reset
      transfer(addr, 1'b0, '0, -1, 0, 0.0, rdata, error);
      case (target)
        0: want = write ? wdata & SKEW_LIMIT_MASK : SKEW_LIMIT_RESET;
        1: want = write ? wdata : '0;
        default: want = {SERVO_TAG, 4'd0, 12'(register * 4)};
      endcase
      if (error || rdata !== want) begin
        $error("case %0d: read-back of 0x%05h gave error %0d and data 0x%08h, expected 0x%08h", c,
               addr, error, rdata, want);
        errors++;
      end
    end

    $display("%0d of %0d held transfers answered after the release", answered_after_release, CASES);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

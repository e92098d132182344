// APB3 requester. It is a class because Verilator inlines every task of a
// module at each call, and the register accesses of the tests made the
// testbench too large to build in reasonable time as module tasks.

class rft_tb_apb;
  virtual rft_tb_apb_if bus;
  real                  drive_delay;
  int                   max_wait;
  int                   fd_regs;
  longint               setup_cycle;
  int                   last_wait;
  longint               checks;
  int                   errors;

  function new(virtual rft_tb_apb_if port, real delay);
    bus         = port;
    drive_delay = delay;
    max_wait    = 64;
    fd_regs     = 0;
    setup_cycle = 0;
    last_wait   = 0;
    checks      = 0;
    errors      = 0;
    release_bus();
  endfunction

  function void release_bus();
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = '0;
    bus.pwdata  = '0;
  endfunction

  function void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $error("%s", text);
    end
  endfunction

  // Inputs change a tenth of a cycle after the edge, so that no drive races
  // the design's sampling of the same edge. The units see an accepted write
  // from the second cycle after its setup phase on, and the dump gives that
  // cycle.
  task access (input logic [17:0] addr, input bit is_write, input logic [31:0] wdata,
               output logic [31:0] rdata, output bit error);
    int wait_cycles = 0;
    #(drive_delay);
    setup_cycle = bus.cycle;
    bus.psel = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite = is_write;
    bus.paddr = addr;
    bus.pwdata = is_write ? wdata : 32'hDEAD_BEEF;
    @(posedge bus.clk);
    #(drive_delay);
    bus.penable = 1'b1;
    do begin
      @(posedge bus.clk);
      wait_cycles++;
    end while (!bus.pready && wait_cycles < max_wait);
    last_wait = wait_cycles;
    rdata = bus.prdata;
    error = bus.pslverr;
    check(bus.pready, $sformatf(
          "APB %s of %05h not answered in %0d cycles", is_write ? "write" : "read", addr, max_wait
          ));
    if (is_write && bus.pready && !bus.pslverr && fd_regs != 0)
      $fdisplay(fd_regs, "%0d %05h %08h", setup_cycle + 2, addr, wdata);
    #(drive_delay);
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    @(posedge bus.clk);
  endtask

  task write(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    access (addr, 1'b1, data, rdata, error);
    check(!error, $sformatf("APB write of %08h to %05h refused", data, addr));
  endtask

  task write_refused(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    access (addr, 1'b1, data, rdata, error);
    check(error, $sformatf("APB write of %08h to %05h not refused", data, addr));
  endtask

  task read(input logic [17:0] addr, output logic [31:0] data);
    bit error;
    access (addr, 1'b0, 32'h0, data, error);
    check(!error, $sformatf("APB read of %05h refused", addr));
  endtask

  task read_check(input logic [17:0] addr, input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] data;
    bit          error;
    access (addr, 1'b0, 32'h0, data, error);
    check(!error && ((data ^ expected) & mask) == 0, $sformatf(
          "APB read of %05h: %08h%s, expected %08h under mask %08h",
          addr,
          data,
          error ? " with PSLVERR" : "",
          expected,
          mask
          ));
  endtask

  task read_refused(input logic [17:0] addr);
    logic [31:0] data;
    bit          error;
    access (addr, 1'b0, 32'h0, data, error);
    check(error, $sformatf("APB read of %05h not refused", addr));
    check(data == 32'h0, $sformatf("refused APB read of %05h returned %08h", addr, data));
  endtask
endclass

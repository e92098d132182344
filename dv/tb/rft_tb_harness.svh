// Pin-level tasks of the testbench, included in rft_tb_top. Every task is
// called right after a rising clock edge and returns right after one.

// A write that clears ENABLE holds it low as applied for EnableLowMin
// cycles, so a write that sets it again earlier takes effect at the end of
// that phase (interface chapter, Reset)
localparam int EnableLowMin = 32;
longint enable_low_until[NT];
bit enable_written[NT];

// addresses
function automatic logic [17:0] track_addr(int gtrack, logic [11:0] offset);
  int lane = gtrack / TRACKS_PER_LANE;
  int slot = gtrack % TRACKS_PER_LANE;
  return {lane[3:0], slot[1:0], offset};
endfunction

function automatic logic [17:0] global_addr(logic [11:0] offset);
  return {4'd8, 2'd0, offset};
endfunction

// dump files
task automatic open_dumps();
  if (!dump_on) return;
  fd_regs   = $fopen({case_dir, "/regs.txt"}, "w");
  fd_out    = $fopen({case_dir, "/out.txt"}, "w");
  fd_resets = $fopen({case_dir, "/resets.txt"}, "w");
  if (fd_regs == 0 || fd_out == 0 || fd_resets == 0) begin
    fail($sformatf("cannot write the dumps in %s", case_dir));
    return;
  end
  $fdisplay(fd_regs, "# %0d %0d %0d", NUM_LANES, TRACKS_PER_LANE, FIR_TAPS);
  apb.fd_regs = fd_regs;
  // the servo tests leave the lanes idle, so their ADC dumps are left out
  if (test_name.substr(0, 3) != "srv_")
    for (int lane = 0; lane < NUM_LANES; lane++)
      fd_adc[lane] = $fopen($sformatf("%s/adc_l%0d.txt", case_dir, lane), "w");
  open_servo_dumps();
endtask

task automatic close_dumps();
  if (!dump_on) return;
  apb.fd_regs = 0;
  if (fd_regs != 0) $fclose(fd_regs);
  if (fd_out != 0) $fclose(fd_out);
  if (fd_resets != 0) $fclose(fd_resets);
  close_loop_checks();
  close_servo_dumps();
  for (int lane = 0; lane < NUM_LANES; lane++) if (fd_adc[lane] != 0) $fclose(fd_adc[lane]);
endtask

task automatic write_written(int gtrack, int sector_index, rft_tb_sector format);
  int    fd;
  string bits;
  if (!dump_on) return;
  fd   = $fopen($sformatf("%s/written_t%0d.txt", case_dir, gtrack), "a");
  bits = "";
  foreach (format.bits[i]) bits = {bits, format.bits[i] ? "1" : "0"};
  $fdisplay(fd, "%0d %s", sector_index, bits);
  $fclose(fd);
endtask

// Reset: asserted between edges, released after an edge. The block leaves
// reset two edges after the release, so the task returns right after the
// second one and the caller's next drive falls in the first cycle out of
// reset. Cycle 0 of the dumps is the first edge after the first reset, and
// the frame marker keeps its place across later resets.
task automatic apply_reset(int hold_cycles);
  #(ClockPeriod * 0.3);
  assert_reset();
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  repeat (hold_cycles) @(posedge clk);
  #(ClockPeriod * 0.2);
  release_reset();
endtask

// Every reset after the first goes into resets.txt as the cycle in which
// rst_n falls and the first cycle out of reset
task automatic assert_reset();
  rst_n = 1'b0;
  foreach (enable_written[g]) begin
    enable_written[g]   = 1'b0;
    enable_low_until[g] = 0;
  end
  in_reset = 1'b1;
  reset_asserted = cycle;
endtask

// Called between edges. The block leaves reset at the second edge after
// rst_n rises, and the first reset sets cycle 0 to the cycle after it.
task automatic release_reset();
  bit first = origin > edges + 1000000;
  rst_n = 1'b1;
  if (first) origin = edges + 2;
  reset_release = edges - origin + 2;
  repeat (2) @(posedge clk);
  in_reset <= 1'b0;
  if (!first && dump_on && fd_resets != 0)
    $fdisplay(fd_resets, "%0d %0d", reset_asserted, reset_release);
endtask

// APB3 requester, a class (see rft_tb_apb.svh). Inputs change a tenth of a
// cycle after the edge.
localparam real DriveDelay = ClockPeriod * 0.1;

task automatic apb_access(input logic [17:0] addr, input bit write, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error);
  apb.access(addr, write, wdata, rdata, error);
endtask

// cycle from which the last write is seen by the units, and in which its
// command pulses and unit register bus request happen
function automatic longint write_effect_cycle();
  return apb.setup_cycle + 2;
endfunction

task automatic apb_write(input logic [17:0] addr, input logic [31:0] data);
  int lane = int'(addr[17:14]);
  int g = lane * TRACKS_PER_LANE + int'(addr[13:12]);
  apb.write(addr, data);
  if (lane < NUM_LANES && int'(addr[13:12]) < TRACKS_PER_LANE && addr[11:0] == R_TRK_CTRL) begin
    if (enable_written[g] && !data[F_CTRL_ENABLE] && write_effect_cycle() >= enable_low_until[g])
      enable_low_until[g] = write_effect_cycle() + EnableLowMin;
    enable_written[g] = data[F_CTRL_ENABLE];
  end
endtask

// cycle from which the last write is seen by the units, for a write of
// TRK_CTRL that sets ENABLE of track g
function automatic longint enable_effect_cycle(int g);
  longint effect = write_effect_cycle();
  return (effect < enable_low_until[g]) ? enable_low_until[g] : effect;
endfunction

task automatic apb_write_refused(input logic [17:0] addr, input logic [31:0] data);
  apb.write_refused(addr, data);
endtask

task automatic apb_read(input logic [17:0] addr, output logic [31:0] data);
  apb.read(addr, data);
endtask

task automatic apb_read_check(input logic [17:0] addr, input logic [31:0] expected,
                              input logic [31:0] mask = 32'hFFFF_FFFF);
  apb.read_check(addr, expected, mask);
endtask

task automatic apb_read_refused(input logic [17:0] addr);
  apb.read_refused(addr);
endtask

task automatic idle(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// end of test
task automatic finish_test();
  longint total_checks;
  int     total_errors;
  close_dumps();
  total_checks = checks + sb.checks + apb.checks;
  total_errors = errors + sb.errors + apb.errors;
  $display("checks %0d, errors %0d, scoreboard: %0d segments, %0d bit errors, %0d erased groups",
           total_checks, total_errors, sb.segments, sb.bit_errors, sb.erased_groups);
  if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// Checker of rft_ram_1rw: accesses stay inside the array
module rft_chk_ram_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit TILING_OK = 1'b1
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // A shape that no macro tiling fits stops elaboration here, because the
  // Verilog-2005 wrapper cannot.
  if (!TILING_OK) begin : g_no_tiling
    $error("rft_ram_1rw: no macro tiling for %0d x %0d", DEPTH, WIDTH);
  end

  // The wrapper has no reset, so an unknown enable before the owner's reset
  // is let pass and only a known access is checked.
  access_in_range :
  assert property (@(posedge clk) en === 1'b1 |-> !$isunknown({we, addr}) && addr < DEPTH)
  else $error("%m: access of address %0d outside %0d words", addr, DEPTH);

endmodule

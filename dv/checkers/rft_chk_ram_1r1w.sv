// Checker of rft_ram_1r1w: accesses stay inside the array
module rft_chk_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit TILING_OK = 1'b1
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // A shape that no macro tiling fits stops elaboration here, because the
  // Verilog-2005 wrapper cannot.
  if (!TILING_OK) begin : g_no_tiling
    $error("rft_ram_1r1w: no macro tiling for %0d x %0d", DEPTH, WIDTH);
  end

  // The wrapper has no reset, so an unknown enable before the owner's reset
  // is let pass and only a known access is checked.
  write_in_range :
  assert property (@(posedge clk) wr_en === 1'b1 |-> !$isunknown(wr_addr) && wr_addr < DEPTH)
  else $error("%m: write of address %0d outside %0d words", wr_addr, DEPTH);

  read_in_range :
  assert property (@(posedge clk) rd_en === 1'b1 |-> !$isunknown(rd_addr) && rd_addr < DEPTH)
  else $error("%m: read of address %0d outside %0d words", rd_addr, DEPTH);

endmodule

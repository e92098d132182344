// APB3 requester pins of the testbench, with the testbench cycle count
interface rft_tb_apb_if (
    input logic clk
);
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [17:0] paddr;
  logic   [31:0] pwdata;
  logic   [31:0] prdata;
  logic          pready;
  logic          pslverr;
  longint        cycle;
endinterface

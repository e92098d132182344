// Simulation model of the fakeram7_256x256 macro, written from its Liberty pins
module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer DEPTH = 256;
  localparam integer DATA_W = 256;
  localparam integer ADDR_W = 8;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [DATA_W-1:0] wd_in;
  output wire [DATA_W-1:0] rd_out;

  rft_sim_sram #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

// Simulation model of the fakeram_64x22 macro, written from its Liberty pins
module fakeram_64x22 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [21:0] wd_in,
    output wire [21:0] rd_out
);

  rft_sim_sram #(
      .DEPTH(64),
      .WIDTH(22)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

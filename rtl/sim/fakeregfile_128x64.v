// Simulation model of the fakeregfile_128x64 macro, written from its Liberty pins
module fakeregfile_128x64 (
    rclk,
    wclk,
    ren_in,
    wen_in,
    raddr_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rdata_out
);

  localparam integer DEPTH = 128;
  localparam integer DATA_W = 64;
  localparam integer ADDR_W = 7;

  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire wen_in;
  input wire [ADDR_W-1:0] raddr_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [DATA_W-1:0] wdata_in;
  input wire [DATA_W-1:0] wmask_in;
  output wire [DATA_W-1:0] rdata_out;

  rft_sim_regfile #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_model (
      .rclk(rclk),
      .wclk(wclk),
      .ren_in(ren_in),
      .wen_in(wen_in),
      .raddr_in(raddr_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

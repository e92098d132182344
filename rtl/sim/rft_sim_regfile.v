// Cycle model of a fakeregfile macro (one read and one write port)
module rft_sim_regfile #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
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

  localparam integer ADDR_W = $clog2(DEPTH);

  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire wen_in;
  input wire [ADDR_W-1:0] raddr_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;
  output reg [WIDTH-1:0] rdata_out;

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Both ports update through nonblocking assignments, so a read in the cycle
  // of a write to the same word returns the old word, whatever the order in
  // which the two clock edges are evaluated.

  // write port, set bits of wmask_in are written
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end
    end
  end

  // read port, the output holds while ren_in is low
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
        rdata_out <= mem[raddr_in];
      end else begin
        rdata_out <= {WIDTH{1'bx}};
      end
    end
  end

endmodule

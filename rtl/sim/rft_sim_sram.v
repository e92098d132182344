// Cycle model of a fakeram macro (one read or write port)
module rft_sim_sram #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // A write leaves rd_out unchanged. An access with an unknown control or
  // address corrupts the output and every word that it could have written.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
        rd_out <= mem[addr_in];
      end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= {WIDTH{1'bx}};
        if (we_in !== 1'b0) begin
          if (^addr_in === 1'bx) begin
            for (word = 0; word < DEPTH; word = word + 1) begin
              mem[word] <= {WIDTH{1'bx}};
            end
          end else begin
            mem[addr_in] <= {WIDTH{1'bx}};
          end
        end
      end
    end
  end

endmodule

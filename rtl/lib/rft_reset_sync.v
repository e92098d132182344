// Reset synchronizer with asynchronous assertion and synchronous release
module rft_reset_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;

  localparam integer SYNC_STAGES = 2;

  reg [SYNC_STAGES-1:0] sync_chain;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_chain <= {SYNC_STAGES{1'b0}};
    end else begin
      sync_chain <= {sync_chain[SYNC_STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_chain[SYNC_STAGES-1];

endmodule

// Solver turns: each slot in turn owns the solver for TURN_FRAMES frames.
module rft_stat_turn #(
    parameter integer TURN_FRAMES = 7
) (
    clk,
    rst_n,
    eq_track,
    turn_track,
    turn_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FRAME_CNT_W = 3;
  localparam integer FRAME_LAST = TURN_FRAMES - 1;

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] eq_track;
  output reg [SLOT_W-1:0] turn_track;
  output wire turn_start;

  reg [FRAME_CNT_W-1:0] turn_frame;

  wire turn_frame_end = (eq_track == {SLOT_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_frame <= {FRAME_CNT_W{1'b0}};
      turn_track <= {SLOT_W{1'b0}};
    end else if (turn_frame_end) begin
      if (turn_frame == FRAME_LAST[FRAME_CNT_W-1:0]) begin
        turn_frame <= {FRAME_CNT_W{1'b0}};
        turn_track <= turn_track + 1'b1;
      end else begin
        turn_frame <= turn_frame + 1'b1;
      end
    end
  end

  assign turn_start = (turn_frame == {FRAME_CNT_W{1'b0}}) && (eq_track == turn_track);

endmodule

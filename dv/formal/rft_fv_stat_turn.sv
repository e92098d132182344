// Proof harness of the solver turns: slots advance by one from any start
module rft_fv_stat_turn #(
    parameter int TURN_FRAMES = 2
) (
    input logic       clk,
    input logic [1:0] slot_start
);

  localparam int ROUND = 16 * TURN_FRAMES;
  localparam int COUNT_W = 8;

  logic       started = 1'b0;
  logic       rst_n;
  logic [1:0] eq_track;
  logic [1:0] turn_track;
  logic       turn_start;

  // reset in the first cycle, then the slots count up from an arbitrary one
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  always_ff @(posedge clk) begin
    if (!started) eq_track <= slot_start;
    else eq_track <= eq_track + 2'd1;
  end

  rft_stat_turn #(
      .TURN_FRAMES(TURN_FRAMES)
  ) u_turn (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .turn_track(turn_track),
      .turn_start(turn_start)
  );

  // cycles since each slot's last turn
  logic [3:0][COUNT_W-1:0] since;
  logic [3:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since <= '0;
      seen  <= '0;
    end else begin
      for (int slot = 0; slot < 4; slot++) begin
        if (turn_start && turn_track == slot) begin
          since[slot] <= COUNT_W'(1);
          seen[slot]  <= 1'b1;
        end else if (since[slot] != '1) begin
          since[slot] <= since[slot] + COUNT_W'(1);
        end
      end
    end
  end

  // a turn falls in its own slot
  a_turn_slot :
  assert property (@(posedge clk) !rst_n || !turn_start || eq_track == turn_track);

  // every slot's turn comes exactly once a round, and no later
  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    a_turn_period :
    assert property (@(posedge clk) !rst_n || !(turn_start && turn_track == slot && seen[slot]) ||
        since[slot] == COUNT_W'(ROUND));
    a_turn_bound :
    assert property (@(posedge clk) !rst_n || !seen[slot] || since[slot] <= COUNT_W'(ROUND));
    a_first_turn :
    assert property (@(posedge clk) !rst_n || seen[slot] || since[slot] <= COUNT_W'(ROUND + 4));
  end

endmodule

// Slot rule of a slot-locked word, bound to every lane unit output
module rft_chk_slot #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int SETTLE_CYCLES   = 32
) (
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input logic [1:0] track
);

  // Pipelines whose track fields reset to zero repeat a slot for a few
  // cycles after reset. The rule holds once the slot has advanced by one in
  // a full frame of cycles, and that must happen within SETTLE_CYCLES.
  localparam int FRAME_LEN = 4;

  logic chk_started;
  logic chk_advanced;
  logic [1:0] chk_track_before;
  int chk_age;
  int chk_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_started <= 1'b0;
      chk_track_before <= '0;
      chk_age <= 0;
      chk_run <= 0;
    end else begin
      chk_track_before <= track;
      if (chk_age < SETTLE_CYCLES) chk_age <= chk_age + 1;
      if (chk_age == 0 || !chk_advanced) chk_run <= 0;
      else if (chk_run < FRAME_LEN) chk_run <= chk_run + 1;
      if (chk_run == FRAME_LEN) chk_started <= 1'b1;
    end
  end

  assign chk_advanced = track == chk_track_before + 2'd1;

  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n) chk_started |-> chk_advanced)
  else $error("slot did not advance by one");

  a_slot_settles :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age == SETTLE_CYCLES |-> chk_started)
  else $error("slot did not settle within %0d cycles of reset", SETTLE_CYCLES);

  a_valid_slot_exists :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> 32'(track) < TRACKS_PER_LANE)
  else $error("valid word in slot %0d without a track", track);

endmodule

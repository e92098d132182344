// Counter ring rules, bound to rft_lregs_count
module rft_chk_lregs_count #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [TRACKS_PER_LANE*16-1:0] cnt_event,
    input logic [                   1:0] cnt_slot_q,
    input logic [                  15:0] cnt_pend_q     [0:3],
    input logic [                 127:0] cnt_ring_q     [0:3],
    input logic                          cnt_rd_req,
    input logic [                   1:0] cnt_rd_track,
    input logic [                   3:0] cnt_rd_code,
    input logic                          cnt_rd_valid_q,
    input logic                          cnt_rd_ack,
    input logic [                   7:0] cnt_rdata,
    input logic                          cnt_clear,
    input logic [                   1:0] cnt_clear_track,
    input logic [                   3:0] cnt_clear_code,
    input logic                          cnt_clr_valid_q
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int CODES = 16;
  localparam int SLOTS = 4;
  localparam int HEAD = SLOTS - 1;
  localparam logic [7:0] COUNT_MAX = 8'hFF;

  // An event that finds its pending bit set would be counted once for two,
  // so every unit may raise a code of a track at most once per frame.
  for (genvar t = 0; t < TPL; t++) begin : g_track
    a_no_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnt_slot_q != 2'(t) |-> (cnt_pend_q[t] & cnt_event[16*t+:16]) == 0);
  end

  // one read and one clear wait at a time, and each is served within a frame
  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_req |-> !cnt_rd_valid_q);
  a_clear_single :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |-> !cnt_clr_valid_q);
  a_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_valid_q |-> ##[0:3] !cnt_rd_valid_q);
  a_clear_served :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clr_valid_q |-> ##[0:3] !cnt_clr_valid_q);

  // requests name a built track
  a_read_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_req |-> cnt_rd_track < TPL);
  a_clear_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |-> cnt_clear_track < TPL);

  // Counter of the track in its turn, after the chapter's rule. The turn of
  // slot s is the cycle with cnt_slot_q equal to s, in which its counters sit
  // at the head, and after the edge they sit in entry 0. Every event raised
  // since the slot's last turn, and every event of the turn itself, is
  // counted in the turn, after a clear of the same turn.
  logic [CODES-1:0] chk_wait       [SLOTS];
  logic [CODES-1:0] chk_event      [SLOTS];
  logic             chk_clr_wait;
  logic [      1:0] chk_clr_track;
  logic [      3:0] chk_clr_code;
  logic             chk_clear_turn;
  logic [      3:0] chk_clear_code;
  logic [CODES-1:0] chk_turn_event;
  logic [    127:0] chk_next;
  logic [      3:0] chk_rd_code;
  logic [    127:0] chk_entry;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) chk_event[s] = (s < TPL) ? cnt_event[16*s+:16] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) chk_wait[s] <= '0;
      chk_clr_wait  <= 1'b0;
      chk_clr_track <= '0;
      chk_clr_code  <= '0;
      chk_rd_code   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        chk_wait[s] <= (cnt_slot_q == 2'(s)) ? '0 : (chk_wait[s] | chk_event[s]);
      end
      if (cnt_clear && cnt_clear_track != cnt_slot_q) begin
        chk_clr_wait  <= 1'b1;
        chk_clr_track <= cnt_clear_track;
        chk_clr_code  <= cnt_clear_code;
      end else if (chk_clr_wait && chk_clr_track == cnt_slot_q) begin
        chk_clr_wait <= 1'b0;
      end
      if (cnt_rd_req) chk_rd_code <= cnt_rd_code;
    end
  end

  always_comb begin
    chk_clear_turn = (cnt_clear && cnt_clear_track == cnt_slot_q) ||
        (chk_clr_wait && chk_clr_track == cnt_slot_q);
    chk_clear_code = (cnt_clear && cnt_clear_track == cnt_slot_q) ? cnt_clear_code : chk_clr_code;
    chk_turn_event = chk_wait[cnt_slot_q] | chk_event[cnt_slot_q];
    for (int c = 0; c < CODES; c++) begin
      automatic logic [7:0] count = cnt_ring_q[HEAD][8*c+:8];
      if (chk_clear_turn && chk_clear_code == 4'(c)) chk_next[8*c+:8] = 8'(chk_turn_event[c]);
      else if (chk_turn_event[c] && count != COUNT_MAX) chk_next[8*c+:8] = count + 8'd1;
      else chk_next[8*c+:8] = count;
    end
  end

  // Expectations of each turn, compared after its edge. They are registered
  // here rather than taken with $past, because Verilator failed a $past of an
  // entry of the unpacked ring port on a run that the team's simulator passed.
  logic [127:0] chk_next_q;
  logic [127:0] chk_moved_q [SLOTS];
  logic         chk_met_q;
  logic         chk_alone_q;
  logic [  3:0] chk_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_next_q <= '0;
      for (int e = 0; e < SLOTS; e++) chk_moved_q[e] <= '0;
      chk_met_q   <= 1'b0;
      chk_alone_q <= 1'b0;
      chk_code_q  <= '0;
    end else begin
      chk_next_q <= chk_next;
      for (int e = 1; e < SLOTS; e++) chk_moved_q[e] <= cnt_ring_q[e-1];
      chk_met_q   <= chk_clear_turn && chk_turn_event[chk_clear_code];
      chk_alone_q <= chk_clear_turn && !chk_turn_event[chk_clear_code];
      chk_code_q  <= chk_clear_code;
    end
  end

  assign chk_entry = cnt_ring_q[0];

  a_turn_update :
  assert property (@(posedge clk) disable iff (!rst_n) chk_entry == chk_next_q);

  // the ring only moves between turns
  for (genvar entry = 1; entry < SLOTS; entry++) begin : g_entry
    a_ring_moves :
    assert property (@(posedge clk) disable iff (!rst_n) cnt_ring_q[entry] == chk_moved_q[entry]);
  end

  // A clear that meets an event counts it after the clear, also from 0xFF.
  a_clear_meets_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_met_q |-> chk_entry[8*chk_code_q+:8] == 8'd1);
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_alone_q |-> chk_entry[8*chk_code_q+:8] == 8'd0);

  // a read is answered with the count of its turn
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_ack |-> cnt_rdata == chk_entry[8*chk_rd_code+:8]);

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_clear_turn && chk_turn_event[chk_clear_code]);
  c_clear_meets_event_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_clear_turn && chk_turn_event[chk_clear_code] &&
      cnt_ring_q[HEAD][8*chk_clear_code+:8] == COUNT_MAX);

endmodule

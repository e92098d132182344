// Counter ring rules, bound to rft_lregs_count
module rft_chk_lregs_count #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [TRACKS_PER_LANE*16-1:0] cnt_event,
    input logic [                   1:0] cnt_slot_q,
    input logic [                  15:0] cnt_pend_q     [0:3],
    input logic                          cnt_rd_req,
    input logic                          cnt_rd_valid_q,
    input logic                          cnt_clear,
    input logic                          cnt_clr_valid_q
);

  localparam int TPL = TRACKS_PER_LANE;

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

endmodule

// Segment ring invariants, bound to rft_segbuf
module rft_chk_segbuf #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ppp_valid,
    input logic [                  1:0] ppp_track,
    input logic [                  5:0] ppp_bitpos,
    input logic                         seg_rd_req,
    input logic [                  1:0] seg_rd_track,
    input logic [                  2:0] seg_rd_beat,
    input logic                         seg_pop,
    input logic [                  1:0] seg_pop_track,
    input logic [TRACKS_PER_LANE*3-1:0] seg_count,
    input logic                         ram_wr_en,
    input logic                         commit,
    input logic                         beat_wr,
    input logic                         seal,
    input logic                         first_beat,
    input logic [                  2:0] wr_slot_cur,
    input logic [                  2:0] wr_slot      [4],
    input logic [                  2:0] rd_slot      [4]
);

  `include "rft_defs.vh"

  localparam int TPL = TRACKS_PER_LANE;
  localparam int CNT_W3 = 3;

  int chk_count[TPL];
  logic [2:0] chk_slot_sum[TPL];
  logic [2:0] count_of[4];

  // Per-track counts as variables, so that assertions see sampled values.
  always_comb begin
    for (int t = 0; t < 4; t++) count_of[t] = t < TPL ? seg_count[t*CNT_W3+:CNT_W3] : 3'd0;
  end

  // count kept from the commits and the pops seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TPL; t++) chk_count[t] <= 0;
    end else begin
      for (int t = 0; t < TPL; t++) begin
        chk_count[t] <= chk_count[t] + ((commit && ppp_track == t) ? 1 : 0) -
            ((seg_pop && seg_pop_track == t && chk_count[t] > 0) ? 1 : 0);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TPL; t++) begin
      chk_slot_sum[t] = 3'((int'(rd_slot[t]) + int'(count_of[t])) % RING_SEGS);
    end
  end

  // reset, from the second edge in reset (a reset low from time zero reaches
  // the flops at the first clock edge)
  a_empty_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> seg_count == '0)
  else $error("segment ring not empty in reset");

  // one write port, and never over an unread segment
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && beat_wr && ppp_track < TPL))
  else $error("two RAM writes in one cycle");
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> count_of[ppp_track] < RING_SEGS)
  else $error("track %0d write into a full ring", ppp_track);
  a_write_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> wr_slot_cur == chk_slot_sum[ppp_track])
  else $error("track %0d write slot is not behind the unread segments", ppp_track);
  a_commit_after_seal :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal |-> ##FRAME_LEN commit && ppp_track == $past(
      ppp_track, FRAME_LEN
  ))
  else $error("sealed segment not committed in the track's next slot");
  a_commit_has_seal :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> $past(seal, FRAME_LEN))
  else $error("commit without a sealed segment");

  // ring bookkeeping, nothing lost or duplicated
  genvar track;
  generate
    for (track = 0; track < TPL; track++) begin : g_track
      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n) count_of[track] <= RING_SEGS)
      else $error("track %0d ring count above %0d", track, RING_SEGS);
      a_count_kept :
      assert property (@(posedge clk) disable iff (!rst_n) int'(count_of[track]) == chk_count[track])
      else $error("track %0d ring count lost a segment", track);
      a_pointers :
      assert property (@(posedge clk) disable iff (!rst_n) wr_slot[track] == chk_slot_sum[track])
      else $error("track %0d write slot and read slot disagree with the count", track);
    end
  endgenerate

  // The scheduler frees a full ring before the next codeword's first beat, so
  // the refusal of a whole segment never happens in the block.
  a_no_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat && ppp_track < TPL |-> count_of[ppp_track] < RING_SEGS)
  else $error("track %0d segment refused by a full ring", $sampled(ppp_track));

  // the scheduler only reads and pops segments that are there
  a_read_full_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_rd_req |-> seg_rd_track < TPL && count_of[seg_rd_track] != 0 && seg_rd_beat < SEG_BEATS)
  else $error("read of an empty ring or a missing beat");
  a_pop_full_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_pop |-> seg_pop_track < TPL && count_of[seg_pop_track] != 0)
  else $error("pop of an empty ring");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_of[0] == RING_SEGS);
  c_commit_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && seg_pop && seg_pop_track == ppp_track);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) ppp_valid && ppp_bitpos == 0 && $past(
      ppp_valid, FRAME_LEN
  ) && $past(
      ppp_bitpos, FRAME_LEN
  ) != 6'd63);

endmodule

bind rft_segbuf rft_chk_segbuf #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_segbuf (
    .clk(clk),
    .rst_n(rst_n),
    .ppp_valid(ppp_valid),
    .ppp_track(ppp_track),
    .ppp_bitpos(ppp_bitpos),
    .seg_rd_req(seg_rd_req),
    .seg_rd_track(seg_rd_track),
    .seg_rd_beat(seg_rd_beat),
    .seg_pop(seg_pop),
    .seg_pop_track(seg_pop_track),
    .seg_count(seg_count),
    .ram_wr_en(segbuf_ram_wr_en),
    .commit(segbuf_commit),
    .beat_wr(segbuf_beat_wr),
    .seal(segbuf_seal),
    .first_beat(segbuf_first_beat),
    .wr_slot_cur(segbuf_wr_slot_cur),
    .wr_slot(segbuf_wr_slot),
    .rd_slot(segbuf_rd_slot)
);

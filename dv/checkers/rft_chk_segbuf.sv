// Segment ring invariants, bound to rft_segbuf
module rft_chk_segbuf #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ppp_valid,
    input logic [                           1:0] ppp_track,
    input logic [                           5:0] ppp_bitpos,
    input logic                                  ppp_bit,
    input logic [                           3:0] ppp_rel,
    input logic [                           3:0] ppp_flags,
    input logic [                          11:0] ppp_row,
    input logic [                           2:0] ppp_seg_flags,
    input logic [                           1:0] ppp_parity,
    input logic                                  seg_rd_req,
    input logic [                           1:0] seg_rd_track,
    input logic [                           2:0] seg_rd_beat,
    input logic                                  seg_pop,
    input logic [                           1:0] seg_pop_track,
    input logic [                          63:0] seg_rd_data,
    input logic [         TRACKS_PER_LANE*3-1:0] seg_count,
    input logic [        TRACKS_PER_LANE*12-1:0] seg_head_row,
    input logic [         TRACKS_PER_LANE*9-1:0] seg_head_meta,
    input logic [                          63:0] ram_wr_data,
    input logic                                  ram_wr_en,
    input logic [$clog2(TRACKS_PER_LANE*30)-1:0] ram_wr_addr,
    input logic                                  ram_rd_en,
    input logic [$clog2(TRACKS_PER_LANE*30)-1:0] ram_rd_addr,
    input logic                                  commit,
    input logic                                  beat_wr,
    input logic                                  seal,
    input logic                                  first_beat,
    input logic [                           2:0] wr_slot_cur,
    input logic [                           2:0] wr_slot      [4],
    input logic [                           2:0] rd_slot      [4]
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

  // every RAM access and side information write inside the built tracks
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> int'(ram_wr_addr) < TPL * RING_SEGS * SEG_BEATS)
  else $error("RAM write at %0d past the last word", ram_wr_addr);
  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en |-> int'(ram_rd_addr) < TPL * RING_SEGS * SEG_BEATS)
  else $error("RAM read at %0d past the last word", ram_rd_addr);
  a_seal_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal |-> int'(ppp_track) < TPL && int'(wr_slot_cur) < RING_SEGS)
  else $error("segment sealed into track %0d slot %0d", ppp_track, wr_slot_cur);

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

  // Segment model, the proved properties of dv/formal/segbuf_track.sby for
  // every track and bit: each sealed segment is counted from five cycles
  // after its last word, shown at the head and read back beat for beat after
  // exactly the segments before it, and a segment that finds six in the ring
  // at its first beat is refused whole.
  typedef struct packed {
    logic [11:0] row;
    logic [8:0] meta;
    logic [SEG_BEATS-1:0][63:0] beats;
  } chk_seg_t;

  chk_seg_t chk_ring[TPL][$];
  chk_seg_t chk_acc[TPL];
  chk_seg_t chk_acc_next;
  chk_seg_t chk_pend_seg[TPL];
  logic [3:0] chk_erase[TPL];
  logic [3:0] chk_erase_next;
  logic chk_seen[TPL];
  logic [5:0] chk_last[TPL];
  logic chk_refused[TPL];
  logic chk_refused_next;
  logic chk_pend[TPL];
  logic [1:0] chk_pend_wait[TPL];
  logic chk_word;
  logic chk_seal;
  int chk_size[4];
  logic [11:0] chk_head_row[4];
  logic [8:0] chk_head_meta[4];
  logic [63:0] chk_rd_expect;
  logic [63:0] chk_rd_pipe[2];
  logic [1:0] chk_rd_check;
  logic [63:0] chk_wr_expect;

  assign chk_word = ppp_valid && 32'(ppp_track) < TPL;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      chk_size[t] = t < TPL ? chk_ring[t].size() : 0;
      chk_head_row[t] = chk_size[t] != 0 ? chk_ring[t][0].row : '0;
      chk_head_meta[t] = chk_size[t] != 0 ? chk_ring[t][0].meta : '0;
    end
    chk_acc_next = '0;
    chk_erase_next = '0;
    chk_refused_next = 1'b0;
    chk_seal = 1'b0;
    chk_wr_expect = '0;
    if (chk_word) begin
      chk_acc_next = ppp_bitpos == 6'd0 ? chk_seg_t'(0) : chk_acc[ppp_track];
      chk_erase_next = ppp_bitpos == 6'd0 ? 4'd0 : chk_erase[ppp_track];
      chk_acc_next.beats[0][ppp_bitpos] = ppp_bit;
      chk_acc_next.beats[1+ppp_bitpos[5:4]][4*ppp_bitpos[3:0]+:4] = ppp_rel;
      chk_erase_next[ppp_bitpos[5:4]] |= ppp_flags[FLAG_ERASE];
      chk_refused_next = ppp_bitpos == 6'd0 ? 1'b0 :
          ppp_bitpos == 6'd15 ? chk_size[ppp_track] == RING_SEGS : chk_refused[ppp_track];
      chk_seal = ppp_bitpos == 6'd63 && !chk_refused_next;
      chk_acc_next.row = ppp_row;
      chk_acc_next.meta = {ppp_seg_flags, ppp_parity, ppp_seg_flags[2] ? 4'hF : chk_erase_next};
      chk_wr_expect = chk_acc_next.beats[1+ppp_bitpos[5:4]];
    end
    if (32'(ppp_track) < TPL && chk_pend[ppp_track])
      chk_wr_expect = chk_pend_seg[ppp_track].beats[0];
    chk_rd_expect = '0;
    if (32'(seg_rd_track) < TPL && chk_size[seg_rd_track] != 0 && seg_rd_beat < SEG_BEATS) begin
      chk_rd_expect = chk_ring[seg_rd_track][0].beats[seg_rd_beat];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        chk_ring[t].delete();
        chk_acc[t] <= '0;
        chk_erase[t] <= '0;
        chk_seen[t] <= 1'b0;
        chk_last[t] <= '0;
        chk_refused[t] <= 1'b0;
        chk_pend[t] <= 1'b0;
        chk_pend_wait[t] <= '0;
      end
      chk_rd_check <= '0;
    end else begin
      chk_rd_check <= {
        chk_rd_check[0],
        seg_rd_req && 32'(seg_rd_track) < TPL &&
                       chk_size[seg_rd_track] != 0 && seg_rd_beat < SEG_BEATS
      };
      chk_rd_pipe[0] <= chk_rd_expect;
      chk_rd_pipe[1] <= chk_rd_pipe[0];
      for (int t = 0; t < TPL; t++) begin
        if (seg_pop && 32'(seg_pop_track) == t && chk_ring[t].size() != 0)
          void'(chk_ring[t].pop_front());
        if (chk_pend[t]) begin
          if (chk_pend_wait[t] == 2'd3) begin
            chk_ring[t].push_back(chk_pend_seg[t]);
            chk_pend[t] <= 1'b0;
          end
          chk_pend_wait[t] <= chk_pend_wait[t] + 2'd1;
        end
      end
      if (chk_word) begin
        chk_acc[ppp_track] <= chk_acc_next;
        chk_erase[ppp_track] <= chk_erase_next;
        chk_seen[ppp_track] <= 1'b1;
        chk_last[ppp_track] <= ppp_bitpos;
        chk_refused[ppp_track] <= chk_refused_next;
        if (chk_seal) begin
          chk_pend[ppp_track] <= 1'b1;
          chk_pend_wait[ppp_track] <= '0;
          chk_pend_seg[ppp_track] <= chk_acc_next;
        end
      end
    end
  end

  // The framing unit hands over each codeword's bits in order, from bit 0.
  a_bits_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_word && ppp_bitpos != 6'd0 |-> chk_seen[ppp_track] && ppp_bitpos == chk_last[ppp_track] + 6'd1)
  else $error("track %0d bit %0d out of order", ppp_track, ppp_bitpos);
  a_rel_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_word && ppp_bitpos[3:0] == 4'hF && !chk_refused_next |-> ram_wr_en && ram_wr_data == chk_wr_expect)
  else $error("track %0d beat %0d written wrongly", ppp_track, ppp_bitpos[5:4] + 1);
  a_hard_written :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ram_wr_data == chk_wr_expect)
  else $error("track %0d hard bits written wrongly", ppp_track);
  a_refused_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_track < TPL && chk_refused[ppp_track] && !(chk_word && ppp_bitpos == 6'd0) &&
      !chk_pend[ppp_track] |-> !ram_wr_en)
  else $error("track %0d refused segment written", ppp_track);
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_check[1] |-> seg_rd_data == chk_rd_pipe[1])
  else $error("read returned %h, expected %h", seg_rd_data, chk_rd_pipe[1]);

  for (genvar model_track = 0; model_track < TPL; model_track++) begin : g_model
    a_model_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_of[model_track]) == chk_size[model_track])
    else
      $error(
          "model_track %0d holds %0d segments, expected %0d",
          model_track,
          count_of[model_track],
          chk_size[model_track]
      );
    a_head :
    assert property (@(posedge clk) disable iff (!rst_n) chk_size[model_track] != 0 |->
        seg_head_row[model_track*12+:12] == chk_head_row[model_track] &&
        seg_head_meta[model_track*9+:9] == chk_head_meta[model_track])
    else
      $error(
          "model_track %0d head row %0d meta %h, expected row %0d meta %h",
          model_track,
          seg_head_row[model_track*12+:12],
          seg_head_meta[model_track*9+:9],
          chk_head_row[model_track],
          chk_head_meta[model_track]
      );
  end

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
    .ppp_bit(ppp_bit),
    .ppp_rel(ppp_rel),
    .ppp_flags(ppp_flags),
    .ppp_row(ppp_row),
    .ppp_seg_flags(ppp_seg_flags),
    .ppp_parity(ppp_parity),
    .seg_rd_req(seg_rd_req),
    .seg_rd_track(seg_rd_track),
    .seg_rd_beat(seg_rd_beat),
    .seg_pop(seg_pop),
    .seg_pop_track(seg_pop_track),
    .seg_rd_data(seg_rd_data),
    .seg_count(seg_count),
    .seg_head_row(seg_head_row),
    .seg_head_meta(seg_head_meta),
    .ram_wr_data(segbuf_ram_wr_data),
    .ram_wr_en(segbuf_ram_wr_en),
    .ram_wr_addr(segbuf_ram_wr_addr),
    .ram_rd_en(segbuf_rd_en_q),
    .ram_rd_addr(segbuf_rd_addr_q),
    .commit(segbuf_commit),
    .beat_wr(segbuf_beat_wr),
    .seal(segbuf_seal),
    .first_beat(segbuf_first_beat),
    .wr_slot_cur(segbuf_wr_slot_cur),
    .wr_slot(segbuf_wr_slot),
    .rd_slot(segbuf_rd_slot)
);

// Segment buffer: packs each track's codeword bits into five-beat segments
// and keeps six of them per track in one RAM. Beats 1 to 4 are written when
// their 16 reliabilities are complete, and beat 0 (the hard bits) one frame
// after the codeword, which is the track's next slot and never completes a
// beat, so one write port serves all tracks without a queue.
module rft_segbuf #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    ppp_valid,
    ppp_track,
    ppp_bit,
    ppp_rel,
    ppp_flags,
    ppp_bitpos,
    ppp_row,
    ppp_seg_flags,
    ppp_parity,
    seg_rd_req,
    seg_rd_track,
    seg_rd_beat,
    seg_rd_data,
    seg_pop,
    seg_pop_track,
    seg_count,
    seg_head_row,
    seg_head_meta
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer DEPTH = TPL * RING_SEGS * SEG_BEATS;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer TRACK_WORDS = RING_SEGS * SEG_BEATS;
  localparam integer QUARTERS = 4;
  localparam integer QUARTER_W = 2;
  localparam integer META_W = 9;
  localparam integer INFO_W = META_W + ROW_W;
  localparam integer REL_SR_W = AXIS_W - REL_W;
  localparam integer CNT_W3 = 3;

  localparam [CW_BIT_W-1:0] BIT_FIRST_BEAT = 6'd15;
  localparam [CW_BIT_W-1:0] BIT_LAST = 6'd63;
  localparam [3:0] QUARTER_LAST = 4'hF;
  localparam integer SLOT_LAST_INT = RING_SEGS - 1;
  localparam [SEG_SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SEG_SLOT_W-1:0];
  localparam [CNT_W3-1:0] COUNT_FULL = RING_SEGS[CNT_W3-1:0];
  localparam [ADDR_W-1:0] TRACK_STRIDE = TRACK_WORDS[ADDR_W-1:0];
  localparam [ADDR_W-1:0] SLOT_STRIDE = SEG_BEATS[ADDR_W-1:0];
  localparam [SLOT_W:0] TRACKS = TPL[SLOT_W:0];
  localparam [BEAT_W-1:0] BEAT_HARD = 3'd0;
  localparam [BEAT_W-1:0] SEG_BEATS_LIMIT = SEG_BEATS[BEAT_W-1:0];

  // segment side information, {UNSYNC, RESYNC, SYNC, PARITY, ERASE}
  localparam integer META_ERASE_LSB = 0;
  localparam integer META_PARITY_LSB = 4;
  localparam integer META_SYNC = 6;
  localparam integer META_RESYNC = 7;
  localparam integer META_UNSYNC = 8;
  localparam integer SEGF_SYNC = 0;
  localparam integer SEGF_RESYNC = 1;
  localparam integer SEGF_UNSYNC = 2;

  localparam integer SEGF_W = 3;

  input wire clk;
  input wire rst_n;

  // codeword bits from the post-processor
  input wire ppp_valid;
  input wire [SLOT_W-1:0] ppp_track;
  input wire ppp_bit;
  input wire [REL_W-1:0] ppp_rel;
  input wire [FLAG_W-1:0] ppp_flags;
  input wire [CW_BIT_W-1:0] ppp_bitpos;
  input wire [ROW_W-1:0] ppp_row;
  input wire [SEGF_W-1:0] ppp_seg_flags;
  input wire [PAR_W-1:0] ppp_parity;

  // read side, served to the output scheduler
  input wire seg_rd_req;
  input wire [SLOT_W-1:0] seg_rd_track;
  input wire [BEAT_W-1:0] seg_rd_beat;
  output wire [AXIS_W-1:0] seg_rd_data;
  input wire seg_pop;
  input wire [SLOT_W-1:0] seg_pop_track;
  output reg [TPL*CNT_W3-1:0] seg_count;
  output reg [TPL*ROW_W-1:0] seg_head_row;
  output reg [TPL*META_W-1:0] seg_head_meta;

  integer t;
  integer s;
  integer info_track;
  integer info_slot;

  // accumulator ring, entry s0 meets the incoming word
  reg [AXIS_W-1:0] segbuf_hard_s0;
  reg [AXIS_W-1:0] segbuf_hard_s1;
  reg [AXIS_W-1:0] segbuf_hard_s2;
  reg [AXIS_W-1:0] segbuf_hard_s3;
  reg [REL_SR_W-1:0] segbuf_rel_s0;
  reg [REL_SR_W-1:0] segbuf_rel_s1;
  reg [REL_SR_W-1:0] segbuf_rel_s2;
  reg [REL_SR_W-1:0] segbuf_rel_s3;
  reg [QUARTERS-1:0] segbuf_erase_s0;
  reg [QUARTERS-1:0] segbuf_erase_s1;
  reg [QUARTERS-1:0] segbuf_erase_s2;
  reg [QUARTERS-1:0] segbuf_erase_s3;
  reg [3:0] segbuf_refused_ring;
  reg [3:0] segbuf_pend_ring;

  // ring pointers and segment side information
  reg [SEG_SLOT_W-1:0] segbuf_wr_slot[0:FRAME_LEN-1];
  reg [SEG_SLOT_W-1:0] segbuf_rd_slot[0:FRAME_LEN-1];
  reg [CNT_W3-1:0] segbuf_count[0:FRAME_LEN-1];
  reg [INFO_W-1:0] segbuf_info[0:TPL*RING_SEGS-1];

  // write side
  wire segbuf_track_ok = {1'b0, ppp_track} < TRACKS;
  wire [SLOT_W-1:0] segbuf_trk = ppp_track;
  wire segbuf_pend = segbuf_pend_ring[0];
  wire segbuf_refused = segbuf_refused_ring[0];
  wire segbuf_full = segbuf_track_ok && segbuf_count[segbuf_trk] == COUNT_FULL;
  wire segbuf_start = ppp_valid && ppp_bitpos == {CW_BIT_W{1'b0}};
  wire segbuf_first_beat = ppp_valid && ppp_bitpos == BIT_FIRST_BEAT;
  wire segbuf_quarter_end = ppp_valid && ppp_bitpos[3:0] == QUARTER_LAST;
  wire segbuf_last = ppp_valid && ppp_bitpos == BIT_LAST;
  wire [QUARTER_W-1:0] segbuf_quarter = ppp_bitpos[CW_BIT_W-1:CW_BIT_W-QUARTER_W];

  wire segbuf_refused_next = segbuf_start ? 1'b0 : segbuf_first_beat ? segbuf_full : segbuf_refused;
  wire segbuf_beat_wr = segbuf_quarter_end && !segbuf_refused_next;
  wire segbuf_commit = segbuf_pend && segbuf_track_ok;
  wire segbuf_seal = segbuf_last && !segbuf_refused_next && segbuf_track_ok;

  wire [QUARTERS-1:0] segbuf_erase_base = segbuf_start ? {QUARTERS{1'b0}} : segbuf_erase_s0;
  wire [     QUARTERS-1:0] segbuf_erase_next = ppp_valid ? (segbuf_erase_base |
      ({{(QUARTERS - 1) {1'b0}}, ppp_flags[FLAG_ERASE]} << segbuf_quarter)) : segbuf_erase_s0;
  wire segbuf_unsync = ppp_seg_flags[SEGF_UNSYNC];
  wire [META_W-1:0] segbuf_meta;

  assign segbuf_meta[META_ERASE_LSB+:QUARTERS] = segbuf_unsync ? {QUARTERS{1'b1}} :
      segbuf_erase_next;
  assign segbuf_meta[META_PARITY_LSB+:PAR_W] = ppp_parity;
  assign segbuf_meta[META_SYNC] = ppp_seg_flags[SEGF_SYNC];
  assign segbuf_meta[META_RESYNC] = ppp_seg_flags[SEGF_RESYNC];
  assign segbuf_meta[META_UNSYNC] = segbuf_unsync;

  // RAM addresses
  function [ADDR_W-1:0] ring_addr;
    input [SLOT_W-1:0] track;
    input [SEG_SLOT_W-1:0] slot;
    input [BEAT_W-1:0] beat;
    begin
      ring_addr = {{(ADDR_W - SLOT_W) {1'b0}}, track} * TRACK_STRIDE +
          {{(ADDR_W - SEG_SLOT_W) {1'b0}}, slot} * SLOT_STRIDE +
          {{(ADDR_W - BEAT_W) {1'b0}}, beat};
    end
  endfunction

  wire [SEG_SLOT_W-1:0] segbuf_wr_slot_cur = segbuf_wr_slot[segbuf_trk];
  wire [BEAT_W-1:0] segbuf_wr_beat = segbuf_commit ? BEAT_HARD : {1'b0, segbuf_quarter} + 1'b1;
  wire segbuf_ram_wr_en = segbuf_commit || (segbuf_beat_wr && segbuf_track_ok);
  wire [ADDR_W-1:0] segbuf_ram_wr_addr = ring_addr(segbuf_trk, segbuf_wr_slot_cur, segbuf_wr_beat);
  wire [AXIS_W-1:0] segbuf_ram_wr_data = segbuf_commit ? segbuf_hard_s0 : {ppp_rel, segbuf_rel_s0};

  // read side
  reg segbuf_rd_en_q;
  reg [ADDR_W-1:0] segbuf_rd_addr_q;
  wire segbuf_rd_ok = {1'b0, seg_rd_track} < TRACKS && seg_rd_beat < SEG_BEATS_LIMIT;

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(AXIS_W),
      .FORCE_MACRO(1)
  ) u_ring (
      .clk(clk),
      .wr_en(segbuf_ram_wr_en),
      .wr_addr(segbuf_ram_wr_addr),
      .wr_data(segbuf_ram_wr_data),
      .rd_en(segbuf_rd_en_q),
      .rd_addr(segbuf_rd_addr_q),
      .rd_data(seg_rd_data)
  );

  // accumulator ring
  always @(posedge clk) begin
    segbuf_hard_s0 <= segbuf_hard_s1;
    segbuf_hard_s1 <= segbuf_hard_s2;
    segbuf_hard_s2 <= segbuf_hard_s3;
    segbuf_hard_s3 <= ppp_valid ? {ppp_bit, segbuf_hard_s0[AXIS_W-1:1]} : segbuf_hard_s0;
    segbuf_rel_s0  <= segbuf_rel_s1;
    segbuf_rel_s1  <= segbuf_rel_s2;
    segbuf_rel_s2  <= segbuf_rel_s3;
    segbuf_rel_s3  <= ppp_valid ? {ppp_rel, segbuf_rel_s0[REL_SR_W-1:REL_W]} : segbuf_rel_s0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segbuf_erase_s0 <= {QUARTERS{1'b0}};
      segbuf_erase_s1 <= {QUARTERS{1'b0}};
      segbuf_erase_s2 <= {QUARTERS{1'b0}};
      segbuf_erase_s3 <= {QUARTERS{1'b0}};
      segbuf_refused_ring <= 4'b0000;
      segbuf_pend_ring <= 4'b0000;
    end else begin
      segbuf_erase_s0 <= segbuf_erase_s1;
      segbuf_erase_s1 <= segbuf_erase_s2;
      segbuf_erase_s2 <= segbuf_erase_s3;
      segbuf_erase_s3 <= segbuf_erase_next;
      segbuf_refused_ring <= {segbuf_refused_next, segbuf_refused_ring[3:1]};
      segbuf_pend_ring <= {segbuf_seal, segbuf_pend_ring[3:1]};
    end
  end

  // side information of a sealed segment, visible once committed
  always @(posedge clk) begin
    for (info_track = 0; info_track < TPL; info_track = info_track + 1) begin
      for (info_slot = 0; info_slot < RING_SEGS; info_slot = info_slot + 1) begin
        if (segbuf_seal && segbuf_trk == info_track[SLOT_W-1:0] &&
            segbuf_wr_slot_cur == info_slot[SEG_SLOT_W-1:0]) begin
          segbuf_info[info_track*RING_SEGS+info_slot] <= {segbuf_meta, ppp_row};
        end
      end
    end
  end

  // ring pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < FRAME_LEN; t = t + 1) begin
        segbuf_wr_slot[t] <= {SEG_SLOT_W{1'b0}};
        segbuf_rd_slot[t] <= {SEG_SLOT_W{1'b0}};
        segbuf_count[t]   <= {CNT_W3{1'b0}};
      end
    end else begin
      for (t = 0; t < TPL; t = t + 1) begin
        if (segbuf_commit && segbuf_trk == t[SLOT_W-1:0]) begin
          segbuf_wr_slot[t] <= segbuf_wr_slot[t] == SLOT_LAST ? {SEG_SLOT_W{1'b0}} :
              segbuf_wr_slot[t] + 1'b1;
        end
        if (seg_pop && seg_pop_track == t[SLOT_W-1:0] && segbuf_count[t] != {CNT_W3{1'b0}}) begin
          segbuf_rd_slot[t] <= segbuf_rd_slot[t] == SLOT_LAST ? {SEG_SLOT_W{1'b0}} :
              segbuf_rd_slot[t] + 1'b1;
        end
        segbuf_count[t] <= segbuf_count[t] +
            {{(CNT_W3 - 1) {1'b0}}, segbuf_commit && segbuf_trk == t[SLOT_W-1:0]} -
            {{(CNT_W3 - 1) {1'b0}}, seg_pop && seg_pop_track == t[SLOT_W-1:0] &&
            segbuf_count[t] != {CNT_W3{1'b0}}};
      end
    end
  end

  // read address, one cycle ahead of the RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segbuf_rd_en_q   <= 1'b0;
      segbuf_rd_addr_q <= {ADDR_W{1'b0}};
    end else begin
      segbuf_rd_en_q <= seg_rd_req && segbuf_rd_ok;
      if (seg_rd_req && segbuf_rd_ok) begin
        segbuf_rd_addr_q <= ring_addr(seg_rd_track, segbuf_rd_slot[seg_rd_track], seg_rd_beat);
      end
    end
  end

  // head of each ring, zero while the ring is empty
  always @(*) begin
    for (t = 0; t < TPL; t = t + 1) begin
      seg_count[t*CNT_W3+:CNT_W3] = segbuf_count[t];
      seg_head_row[t*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      seg_head_meta[t*META_W+:META_W] = {META_W{1'b0}};
      for (s = 0; s < RING_SEGS; s = s + 1) begin
        if (segbuf_count[t] != {CNT_W3{1'b0}} && segbuf_rd_slot[t] == s[SEG_SLOT_W-1:0]) begin
          {seg_head_meta[t*META_W+:META_W], seg_head_row[t*ROW_W+:ROW_W]} =
              segbuf_info[t*RING_SEGS+s];
        end
      end
    end
  end

endmodule

// Output stream and scheduler invariants, bound to rft_out
module rft_chk_out #(
    parameter int NUM_LANES = 8,
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                            63:0] m_axis_tdata,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic                                    m_axis_tlast,
    input logic [                            31:0] m_axis_tuser,
    input logic                                    out_overflow,
    input logic [                   NUM_LANES-1:0] seg_rd_req,
    input logic [                 NUM_LANES*2-1:0] seg_rd_track,
    input logic [                 NUM_LANES*3-1:0] seg_rd_beat,
    input logic [                NUM_LANES*64-1:0] seg_rd_data,
    input logic [                   NUM_LANES-1:0] seg_pop,
    input logic [                 NUM_LANES*2-1:0] seg_pop_track,
    input logic [ NUM_LANES*TRACKS_PER_LANE*3-1:0] seg_count,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] frm_pos_found,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] frm_active,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] lregs_enable,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] st_lag,
    input logic                                    row_latch,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_send,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_fill,
    input logic                                    row_idle,
    input logic [                            11:0] row,
    input logic [                            11:0] next_row,
    input logic                                    row_discard,
    input logic                                    cut_detect,
    input logic                                    cut,
    input logic                                    seg_start,
    input logic [                            11:0] seg_start_base,
    input logic [NUM_LANES*TRACKS_PER_LANE*12-1:0] row_base,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_keep,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_join,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_take,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] row_write,
    input logic                                    row_settled,
    input logic [ NUM_LANES*TRACKS_PER_LANE*3-1:0] old_left,
    input logic [ NUM_LANES*TRACKS_PER_LANE*3-1:0] mid_left,
    input logic                                    next_any,
    input logic [                             4:0] next_idx,
    input logic                                    issue,
    input logic [                             4:0] issue_idx,
    input logic                                    read_p3,
    input logic [                             2:0] lane_p3,
    input logic [                             3:0] fifo_wr_ptr,
    input logic [                             3:0] fifo_rd_ptr,
    input logic [                             3:0] fifo_fill,
    input logic [ NUM_LANES*TRACKS_PER_LANE*3-1:0] late_queue,
    input logic [ NUM_LANES*TRACKS_PER_LANE*2-1:0] overflow_queue,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] late_add,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] overflow_add,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] late_send,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] overflow_send
);

  `include "rft_defs.vh"

  localparam int NL = NUM_LANES;
  localparam int TPL = TRACKS_PER_LANE;
  localparam int NT = NUM_LANES * TRACKS_PER_LANE;
  localparam int FIFO_DEPTH = 9;
  localparam int LAG_LATENCY = 5;
  localparam int SEGS_IN_FLIGHT = 2;

  logic chk_handshake;
  logic [4:0] chk_track;
  logic [11:0] chk_row;
  logic [2:0] chk_beat;
  logic [3:0] chk_erase;
  logic [1:0] chk_parity;
  logic chk_timeout;
  logic chk_unsync;
  logic chk_overflow;

  assign chk_handshake = m_axis_tvalid && m_axis_tready;
  assign chk_track = m_axis_tuser[TU_TRACK_LSB+:GTRK_W];
  // TUSER counts rows from the base the track had when the segment was
  // started, the checks below in scheduler rows. The base can change while
  // the segment waits in the FIFO, so it is queued with the segment.
  logic [11:0] chk_bases[$];
  logic [11:0] chk_base;
  logic chk_base_any;

  // A segment that opens the first row after R returned to 0 starts a new
  // pass, whose row 0 may repeat the tracks of the pass before.
  logic chk_passes[$];
  logic chk_pass_due;
  logic chk_new_pass;

  always_comb begin
    chk_base_any = chk_bases.size() != 0;
    chk_base = chk_base_any ? chk_bases[0] : 12'd0;
    chk_new_pass = chk_passes.size() != 0 && chk_passes[0];
  end

  // A lane may pop a late segment of another slot while it reads beats 0
  // to 3, so only the pop with the read of beat 4 ends a segment read.
  int chk_reads_done;

  always_comb begin
    chk_reads_done = 0;
    for (int l = 0; l < NL; l++) begin
      if (seg_rd_req[l] && seg_rd_beat[l*3+:3] == 3'd4 && seg_pop[l]) chk_reads_done++;
    end
  end
  assign chk_row = m_axis_tuser[TU_ROW_LSB+:ROW_W] + chk_base;
  assign chk_beat = m_axis_tuser[TU_BEAT_LSB+:BEAT_W];
  assign chk_erase = m_axis_tuser[TU_ERASE_LSB+:4];
  assign chk_parity = m_axis_tuser[TU_PARITY_LSB+:PAR_W];
  assign chk_timeout = m_axis_tuser[TU_TIMEOUT];
  assign chk_unsync = m_axis_tuser[TU_UNSYNC];
  assign chk_overflow = m_axis_tuser[TU_OVERFLOW];

  // last beat and segment seen on the stream
  logic chk_any;
  logic [2:0] chk_last_beat;
  logic [31:0] chk_last_user;
  logic [4:0] chk_seg_track;
  logic [11:0] chk_seg_row;
  logic chk_ovf_pending;
  logic chk_row_flags[$];
  logic chk_row_flag;
  logic chk_latched;
  int chk_read_segs;
  int chk_sent_segs;
  int chk_lane_beat[NL];

  logic chk_new_seg;
  logic chk_new_row;
  logic [31:0] chk_same_fields;

  assign chk_new_seg = chk_handshake && chk_beat == 3'd0;
  assign chk_new_row = chk_new_seg && (!chk_any || chk_row != chk_seg_row ||
      chk_track <= chk_seg_track || chk_new_pass);
  assign chk_same_fields = ~(((1 << BEAT_W) - 1) << TU_BEAT_LSB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_any <= 1'b0;
      chk_last_beat <= 3'd4;
      chk_last_user <= '0;
      chk_seg_track <= '0;
      chk_seg_row <= '0;
      chk_ovf_pending <= 1'b0;
      chk_latched <= 1'b0;
      chk_read_segs <= 0;
      chk_sent_segs <= 0;
      chk_pass_due <= 1'b1;
      chk_passes.delete();
      for (int l = 0; l < NL; l++) chk_lane_beat[l] <= 0;
      chk_bases.delete();
    end else begin
      if (chk_handshake) begin
        chk_last_beat <= chk_beat;
        chk_last_user <= m_axis_tuser;
      end
      if (chk_new_seg) begin
        chk_any <= 1'b1;
        chk_seg_track <= chk_track;
        chk_seg_row <= chk_row;
        if (!chk_timeout) chk_sent_segs <= chk_sent_segs + 1;
      end
      // A row is sent once its first segment is read, and it must carry
      // OVERFLOW when a row was discarded since the last row sent.
      if (row_latch) chk_latched <= 1'b1;
      else if (seg_start) chk_latched <= 1'b0;
      if (out_overflow) chk_ovf_pending <= 1'b1;
      else if (seg_start && chk_latched) chk_ovf_pending <= 1'b0;
      if (seg_start && chk_latched) chk_row_flags.push_back(chk_ovf_pending);
      if (chk_new_row && chk_row_flags.size() != 0) void'(chk_row_flags.pop_front());
      for (int l = 0; l < NL; l++) begin
        if (seg_rd_req[l]) begin
          chk_lane_beat[l] <= seg_rd_beat[l*3+:3] == 3'd4 ? 0 : int'(seg_rd_beat[l*3+:3]) + 1;
        end
      end
      chk_read_segs <= chk_read_segs + chk_reads_done;
      if (row_idle) chk_pass_due <= 1'b1;
      else if (seg_start && chk_latched) chk_pass_due <= 1'b0;
      if (seg_start) begin
        chk_bases.push_back(seg_start_base);
        chk_passes.push_back(chk_latched && chk_pass_due);
      end
      if (chk_handshake && m_axis_tlast && chk_base_any) begin
        void'(chk_bases.pop_front());
        void'(chk_passes.pop_front());
      end
    end
  end

  // AXI4-Stream rules. The reset check starts at the second edge in reset,
  // because a reset that is low from time zero has no falling edge and the
  // flops only take it at the first clock edge in simulation.
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_tvalid)
  else $error("TVALID high in reset");
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stream beat changed or dropped before TREADY");

  // segment framing on the stream
  a_last_on_beat_4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (chk_beat == 3'd4))
  else $error("TLAST not on beat 4");
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_handshake |-> chk_beat == (chk_last_beat == 3'd4 ? 3'd0 : chk_last_beat + 3'd1))
  else $error("beat %0d follows beat %0d", chk_beat, chk_last_beat);
  a_user_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_handshake && chk_beat != 3'd0 |->
      (m_axis_tuser & chk_same_fields) == (chk_last_user & chk_same_fields))
  else $error("TUSER changed within a segment");
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !m_axis_tuser[31])
  else $error("reserved TUSER bit set");
  a_erased_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && (chk_timeout || chk_unsync) |-> chk_erase == 4'hF && chk_parity == PAR_NONE)
  else $error("TIMEOUT or UNSYNC segment not fully erased");
  a_timeout_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && chk_timeout |-> m_axis_tdata == '0 && !chk_unsync &&
      !m_axis_tuser[TU_SYNC] && !m_axis_tuser[TU_RESYNC])
  else $error("TIMEOUT segment carries data or sync flags");
  a_track_exists :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> chk_track < NT)
  else $error("segment of a track that does not exist");

  // every beat on the stream belongs to a started segment
  a_beat_started :
  assert property (@(posedge clk) disable iff (!rst_n) chk_handshake |-> chk_base_any)
  else $error("beat of track %0d on the stream without a started segment", chk_track);

  // a track with a segment in the row being sent keeps its row base
  for (genvar track = 0; track < NT; track++) begin : g_base
    a_base_steady :
    assert property (@(posedge clk) disable iff (!rst_n) row_keep[track] |=> $stable(
        row_base[track*ROW_W+:ROW_W]
    ))
    else $error("track %0d took a new row base with a segment in the row", track);
  end

  // rows in order, tracks in order within a row
  a_track_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_new_seg && chk_any && chk_row == chk_seg_row && !chk_new_pass |-> chk_track > chk_seg_track)
  else $error("row %0d track %0d after track %0d", chk_row, chk_track, chk_seg_track);
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_new_row && chk_any |-> chk_row > chk_seg_row || chk_row == '0 || chk_new_pass)
  else $error("row %0d after row %0d", chk_row, chk_seg_row);

  // a row discard always flags the next row sent, and only then
  logic chk_row_flag_any;

  always_comb begin
    chk_row_flag_any = chk_row_flags.size() != 0;
    chk_row_flag = chk_row_flag_any ? chk_row_flags[0] : 1'b0;
  end

  a_row_started :
  assert property (@(posedge clk) disable iff (!rst_n) chk_new_row |-> chk_row_flag_any)
  else $error("row %0d sent but never started", chk_row);
  a_overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_new_row && chk_row_flag_any |-> chk_overflow == chk_row_flag)
  else
    $error(
        "OVERFLOW flag %0d on row %0d, discard before it %0d", chk_overflow, chk_row, chk_row_flag
    );

  // nothing lost or duplicated between the rings and the stream
  a_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_rd_req != '0 |-> $onehot(seg_rd_req))
  else $error("reads from two lanes in one cycle");
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane++) begin : g_lane
      a_lane_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          seg_rd_req[lane] |-> int'(seg_rd_beat[lane*3+:3]) == chk_lane_beat[lane])
      else $error("lane %0d read beats out of order", lane);
      a_pop_after_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          seg_rd_req[lane] && seg_rd_beat[lane*3+:3] == 3'd4 |-> seg_pop[lane])
      else $error("lane %0d segment read but not popped", lane);
    end
  endgenerate
  // Beats read, the proved properties of dv/formal/out_stream.sby: each beat
  // read leaves the stream once, in read order, with its data, track and
  // beat index, and a segment is read in consecutive cycles from one slot.
  typedef struct packed {
    logic [63:0] data;
    logic [4:0]  track;
    logic [2:0]  beat;
  } chk_beat_t;

  chk_beat_t chk_beats[$];
  chk_beat_t chk_read_pipe[2][NL];
  logic [NL-1:0] chk_read_valid[2];
  logic [NL-1:0] chk_prev_req;
  logic [NL*2-1:0] chk_prev_slot;
  logic [NL*3-1:0] chk_prev_beat;
  chk_beat_t chk_beat_expect;
  logic chk_beat_any;
  logic chk_sent_beat;

  assign chk_sent_beat = chk_handshake && !chk_timeout;

  always_comb begin
    chk_beat_any = chk_beats.size() != 0;
    chk_beat_expect = chk_beat_any ? chk_beats[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beats.delete();
      chk_read_valid[0] <= '0;
      chk_read_valid[1] <= '0;
      chk_prev_req <= '0;
      chk_prev_slot <= '0;
      chk_prev_beat <= '0;
    end else begin
      if (chk_sent_beat && chk_beat_any) void'(chk_beats.pop_front());
      for (int l = 0; l < NL; l++) begin
        chk_read_pipe[0][l] <= '{
            data: '0,
            track: 5'(l * TPL + int'(seg_rd_track[l*2+:2])),
            beat: seg_rd_beat[l*3+:3]
        };
        chk_read_pipe[1][l] <= chk_read_pipe[0][l];
        if (chk_read_valid[1][l]) begin
          chk_beats.push_back('{data: seg_rd_data[l*64+:64], track: chk_read_pipe[1][l].track,
                              beat: chk_read_pipe[1][l].beat});
        end
      end
      chk_read_valid[0] <= seg_rd_req;
      chk_read_valid[1] <= chk_read_valid[0];
      chk_prev_req <= seg_rd_req;
      chk_prev_slot <= seg_rd_track;
      chk_prev_beat <= seg_rd_beat;
    end
  end

  a_beat_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) chk_sent_beat |-> chk_beat_any &&
      m_axis_tdata == chk_beat_expect.data && chk_track == chk_beat_expect.track &&
      chk_beat == chk_beat_expect.beat)
  else
    $error(
        "stream beat %0d of track %0d is not the next beat read (beat %0d of track %0d)",
        chk_beat,
        chk_track,
        chk_beat_expect.beat,
        chk_beat_expect.track
    );
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) chk_beats.size() <= 3 + FIFO_DEPTH + 1)
  else $error("%0d beats read and not sent", chk_beats.size());
  for (genvar l = 0; l < NL; l++) begin : g_read
    a_read_unfinished :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_prev_req[l] && chk_prev_beat[l*3+:3] != 3'd4 |->
        seg_rd_req[l] && seg_rd_track[l*2+:2] == chk_prev_slot[l*2+:2])
    else $error("lane %0d segment read stopped or changed slot", l);
    a_pop_not_mid :
    assert property (@(posedge clk) disable iff (!rst_n)
        seg_rd_req[l] && seg_rd_beat[l*3+:3] != 3'd4 && seg_pop[l] |->
        seg_pop_track[l*2+:2] != seg_rd_track[l*2+:2])
    else $error("lane %0d segment popped while it is read", l);
    a_pop_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        seg_rd_req[l] && seg_rd_beat[l*3+:3] == 3'd4 |-> seg_pop_track[l*2+:2] == seg_rd_track[l*2+:2])
    else $error("lane %0d last beat read and another slot popped", l);
  end

  a_segments_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_read_segs - chk_sent_segs >= 0 && chk_read_segs - chk_sent_segs <= SEGS_IN_FLIGHT)
  else $error("%0d segments read, %0d sent", chk_read_segs, chk_sent_segs);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill <= FIFO_DEPTH)
  else $error("return FIFO overflow");

  // Passes of rows and sectors. A pass is the run of rows from one return to
  // row 0 to the next. A track joins a new pass only once it has begun a new
  // sector since the last pass it was in, so no row of one sector is sent twice.
  logic [NT-1:0] chk_live;
  logic [NT-1:0] chk_live_q;
  logic [NT-1:0] chk_fresh;
  logic [NT-1:0] chk_in_pass;
  logic [NT-1:0] chk_row_tracks;

  logic [NT-1:0] chk_joined;

  assign chk_live = lregs_enable & frm_active;
  assign chk_row_tracks = row_send | row_fill;
  assign chk_joined = row_latch ? chk_row_tracks & ~chk_in_pass : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q  <= '0;
      chk_fresh   <= '0;
      chk_in_pass <= '0;
    end else begin
      chk_live_q <= chk_live;
      chk_fresh  <= (chk_fresh & ~chk_joined) | (chk_live & ~chk_live_q);
      if (row_idle) chk_in_pass <= '0;
      else if (row_latch) chk_in_pass <= chk_in_pass | chk_row_tracks;
    end
  end

  a_new_pass_new_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_latch |-> (chk_row_tracks & ~chk_in_pass & ~chk_fresh) == '0)
  else
    $error(
        "row %0d gives tracks %b a segment, but they began no sector since their last pass",
        $sampled(
            row
        ),
        $sampled(
            chk_row_tracks & ~chk_in_pass & ~chk_fresh
        )
    );

  // Discards and cuts. A discarded row never started, and no later row of the
  // pass goes back to it. A started row is cut only while a full ring holds
  // one of its segments that has not been read, and the cut is counted.
  logic [NT-1:0] chk_unread;
  logic [NT-1:0] chk_full;
  logic [NT-1:0] chk_read_done;
  logic chk_pass_any;
  logic [11:0] chk_last_row;
  logic chk_floor_any;
  logic [11:0] chk_floor;

  always_comb begin
    chk_read_done = '0;
    for (int l = 0; l < NL; l++) begin
      if (seg_rd_req[l] && seg_rd_beat[l*3+:3] == 3'd4) begin
        chk_read_done[l*TPL+int'(seg_rd_track[l*2+:2])] = 1'b1;
      end
    end
    for (int t = 0; t < NT; t++) begin
      chk_full[t] = chk_live[t] && seg_count[t*3+:3] == 3'(RING_SEGS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_unread <= '0;
      chk_pass_any <= 1'b0;
      chk_last_row <= '0;
      chk_floor_any <= 1'b0;
      chk_floor <= '0;
    end else begin
      if (row_latch) chk_unread <= row_send;
      else chk_unread <= chk_unread & ~chk_read_done;
      if (row_idle) begin
        chk_pass_any  <= 1'b0;
        chk_floor_any <= 1'b0;
      end else begin
        if (row_latch) begin
          chk_pass_any <= 1'b1;
          chk_last_row <= row;
        end
        if (row_discard) begin
          chk_floor_any <= 1'b1;
          chk_floor <= next_row + 12'd1;
        end else if (cut) begin
          chk_floor_any <= 1'b1;
          if (!chk_floor_any || row >= chk_floor) chk_floor <= row + 12'd1;
        end
      end
    end
  end

  a_discard_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_discard |-> !chk_pass_any || next_row > chk_last_row)
  else $error("row %0d discarded after it started", $sampled(next_row));
  a_discarded_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_latch |-> !chk_floor_any || row >= chk_floor)
  else $error("row %0d started after it was discarded", $sampled(row));
  a_cut_needs_full_ring :
  assert property (@(posedge clk) disable iff (!rst_n) cut_detect |-> ($past(
      chk_full
  ) & chk_unread) != '0)
  else $error("row %0d cut, but no full ring holds one of its unread segments", $sampled(row));
  a_cut_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cut |=> out_overflow)
  else $error("row %0d cut without an overflow count", $past(row));

  // a lag needs a live leader
  a_lag_needs_leader :
  assert property (@(posedge clk) disable iff (!rst_n) st_lag != '0 |-> $past(
      |(frm_active & lregs_enable), LAG_LATENCY
  ))
  else $error("lag declared without a live leader");

  // Rows that start before any track with a found position has joined the
  // pass hold flywheeled tracks only. A track that joins with a found
  // position takes a base beyond every such row, so a flywheel that runs
  // ahead never makes its segments late.
  logic [NT-1:0] chk_found_q;
  logic [NT-1:0] chk_join_found;
  logic chk_found_pass;
  logic [11:0] chk_fly_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_found_q <= '0;
      chk_join_found <= '0;
      chk_found_pass <= 1'b0;
      chk_fly_floor <= '0;
    end else begin
      chk_found_q <= frm_pos_found;
      chk_join_found <= (chk_join_found & ~row_join) | (row_join & chk_found_q);
      if (row_idle) begin
        chk_found_pass <= |(row_join & chk_found_q);
        chk_fly_floor  <= '0;
      end else begin
        if (|(row_join & chk_found_q)) chk_found_pass <= 1'b1;
        if (row_latch && !chk_found_pass) chk_fly_floor <= row + 12'd1;
      end
    end
  end

  for (genvar g = 0; g < NT; g++) begin : g_found_base
    a_found_after_flywheel :
    assert property (@(posedge clk) disable iff (!rst_n) row_write[g] && chk_join_found[g] |=>
        row_base[g*ROW_W+:ROW_W] >= chk_fly_floor)
    else
      $error(
          "track %0d joined with a found position and took base %0d, below row %0d",
          g,
          $sampled(
              row_base[g*ROW_W+:ROW_W]
          ),
          $sampled(
              chk_fly_floor
          )
      );
  end


  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) chk_handshake && chk_timeout);
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) chk_new_row && chk_overflow);
  c_cut :
  cover property (@(posedge clk) disable iff (!rst_n) cut);
  c_discard_while_sending :
  cover property (@(posedge clk) disable iff (!rst_n) row_discard && next_row != row);
  c_found_after_flywheel :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(row_write & chk_join_found) && chk_fly_floor != 12'd0);
  // No event is lost in the queues that feed the lane counters, and a queue
  // sends at most one of each code per frame.
  for (genvar g = 0; g < NT; g++) begin : g_queue
    a_late_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_add[g] && !late_send[g] |-> late_queue[g*3+:3] != 3'h7)
    else $error("track %0d: LATE_DROP queue full, an event would be lost", g);
    a_overflow_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        overflow_add[g] && !overflow_send[g] |-> overflow_queue[g*2+:2] != 2'h3)
    else $error("track %0d: OVERFLOW queue full, an event would be lost", g);
    a_late_spaced :
    assert property (@(posedge clk) disable iff (!rst_n) late_send[g] |=> !late_send[g] [* 3])
    else $error("track %0d: two LATE_DROP events within a frame", g);
    a_overflow_spaced :
    assert property (@(posedge clk) disable iff (!rst_n)
        overflow_send[g] |=> !overflow_send[g] [* 3])
    else $error("track %0d: two OVERFLOW events within a frame", g);
  end

  // Sectors in a ring. The segments in a track's ring when it joins belong
  // to its old sector, and the commits after the join to the new one, which
  // queue behind them. A join while old segments are left turns the new
  // sector into a middle one, which becomes the old sector when its own base
  // is written. Commits are read off the ring count and pops leave from the
  // oldest sector, so the counts here do not use the scheduler's own. A new
  // sector's segment is never sent or dropped as late before the track has
  // taken its new base, and the base never moves while old segments are left.
  logic [NT-1:0] chk_pop_now;
  logic [NT-1:0] chk_pop_prev;
  logic [NT-1:0] chk_join_prev;
  logic [NT-1:0] chk_write_prev;
  logic [NT-1:0] chk_taken;
  int chk_count_prev[NT];
  int chk_new_prev[NT];
  int chk_mid_prev[NT];
  int chk_new[NT];
  int chk_mid[NT];
  int chk_old[NT];

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      int count;
      int commit;
      int old_prev;
      int new_kept;
      int mid_kept;
      bit pop_old;
      bit pop_mid;
      count = int'(seg_count[t*3+:3]);
      chk_pop_now[t] = seg_pop[t/TPL] && int'(seg_pop_track[(t/TPL)*2+:2]) == t % TPL && count != 0;
      commit = count - chk_count_prev[t] + int'(chk_pop_prev[t]);
      old_prev = chk_count_prev[t] - chk_mid_prev[t] - chk_new_prev[t];
      new_kept = chk_join_prev[t] ? 0 : chk_new_prev[t];
      if (chk_join_prev[t]) mid_kept = old_prev != 0 ? chk_new_prev[t] : 0;
      else mid_kept = chk_write_prev[t] ? 0 : chk_mid_prev[t];
      pop_old = chk_pop_prev[t] && chk_count_prev[t] - mid_kept - new_kept > 0;
      pop_mid = chk_pop_prev[t] && !pop_old && mid_kept > 0;
      chk_mid[t] = mid_kept - (pop_mid ? 1 : 0);
      chk_new[t] = new_kept + commit - ((chk_pop_prev[t] && !pop_old && !pop_mid) ? 1 : 0);
      chk_old[t] = count - chk_mid[t] - chk_new[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pop_prev <= '0;
      chk_join_prev <= '0;
      chk_write_prev <= '0;
      chk_taken <= '1;
      for (int t = 0; t < NT; t++) begin
        chk_count_prev[t] <= 0;
        chk_new_prev[t]   <= 0;
        chk_mid_prev[t]   <= 0;
      end
    end else begin
      chk_pop_prev   <= chk_pop_now;
      chk_join_prev  <= row_join;
      chk_write_prev <= row_write;
      for (int t = 0; t < NT; t++) begin
        // the middle sector's take leaves the newest sector's base due
        chk_taken[t] <= (chk_taken[t] && !row_join[t]) || (row_take[t] && chk_mid[t] == 0);
        chk_count_prev[t] <= int'(seg_count[t*3+:3]);
        chk_new_prev[t] <= chk_new[t];
        chk_mid_prev[t] <= chk_mid[t];
      end
    end
  end

  for (genvar g = 0; g < NT; g++) begin : g_sector
    a_old_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(old_left[g*3+:3]) == chk_old[g] && chk_new[g] >= 0)
    else
      $error(
          "track %0d: %0d old segments counted, %0d in the ring before the join",
          g,
          old_left[g*3+:3],
          chk_old[g]
      );
    a_mid_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(mid_left[g*3+:3]) == chk_mid[g] && chk_mid[g] >= 0)
    else
      $error(
          "track %0d: %0d middle segments counted, %0d in the ring", g, mid_left[g*3+:3], chk_mid[g]
      );
    // Only one sector can wait behind the old one. A fourth sector that
    // joins while the first still waits would be counted with the middle one.
    a_join_depth :
    assert property (@(posedge clk) disable iff (!rst_n) row_join[g] && chk_old[g] != 0 |->
        chk_mid[g] == 0)
    else $error("track %0d joined a fourth sector while its first still waits", g);
    a_new_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_add[g] |-> chk_old[g] != 0 || chk_taken[g])
    else $error("track %0d: new sector's segment dropped as late before its base", g);
    a_new_not_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_latch && row_send[g] |-> chk_old[g] != 0 || chk_taken[g])
    else $error("track %0d: new sector's segment sent before its base", g);
    a_row_after_base :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_latch && (row_send[g] || row_fill[g]) |-> row >= row_base[g*ROW_W+:ROW_W])
    else $error("track %0d in row %0d, before its row base", g, row);
    a_old_base_kept :
    assert property (@(posedge clk) disable iff (!rst_n) chk_old[g] != 0 && !row_idle |=> $stable(
        row_base[g*ROW_W+:ROW_W]
    ))
    else $error("track %0d took a new row base with old segments left", g);
  end

  // A base is written in the cycle after its take and nowhere else, while
  // the status still settles, so no decision sees it half done.
  for (genvar g = 0; g < NT; g++) begin : g_write
    a_base_written :
    assert property (@(posedge clk) disable iff (!rst_n) !row_write[g] && !row_idle |=> $stable(
        row_base[g*ROW_W+:ROW_W]
    ))
    else $error("track %0d: row base moved without a take", g);
    a_write_after_take :
    assert property (@(posedge clk) disable iff (!rst_n) row_take[g] |=> row_write[g])
    else $error("track %0d: base taken but not written", g);
  end
  a_write_unsettled :
  assert property (@(posedge clk) disable iff (!rst_n) row_write != '0 |-> !row_settled)
  else $error("row base written while the status counts as settled");
  a_write_seen_unsettled :
  assert property (@(posedge clk) disable iff (!rst_n) row_write != '0 |=> !row_settled)
  else $error("status counts as settled in the cycle after a row base write");

  c_old_then_new :
  cover property (@(posedge clk) disable iff (!rst_n) |(row_take & chk_pop_prev));
  logic [NT-1:0] chk_mid_left;
  for (genvar g = 0; g < NT; g++) begin : g_mid_left
    assign chk_mid_left[g] = mid_left[g*3+:3] != 3'd0;
  end
  c_middle_base :
  cover property (@(posedge clk) disable iff (!rst_n) |(row_write & chk_mid_left));

  // every index stays inside the built tracks and lanes
  a_next_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_any |-> int'(next_idx) < NT)
  else $error("next track %0d is not built", next_idx);
  a_issue_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> int'(issue_idx) < NT)
  else $error("issued track %0d is not built", issue_idx);
  a_lane_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_p3 |-> int'(lane_p3) < NL)
  else $error("read data taken from lane %0d, which is not built", lane_p3);
  a_fifo_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fifo_wr_ptr) < FIFO_DEPTH && int'(fifo_rd_ptr) < FIFO_DEPTH)
  else $error("return FIFO pointer %0d or %0d past the last entry", fifo_wr_ptr, fifo_rd_ptr);

  c_late_queued :
  cover property (@(posedge clk) disable iff (!rst_n) |(late_add & ~late_send));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) chk_handshake ##1 chk_handshake);

endmodule

bind rft_out rft_chk_out #(
    .NUM_LANES(NUM_LANES),
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_out (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .out_overflow(out_overflow),
    .seg_rd_req(seg_rd_req),
    .seg_rd_track(seg_rd_track),
    .seg_rd_beat(seg_rd_beat),
    .seg_rd_data(seg_rd_data),
    .seg_pop(seg_pop),
    .seg_pop_track(seg_pop_track),
    .seg_count(seg_count),
    .frm_pos_found(frm_pos_found),
    .frm_active(frm_active),
    .lregs_enable(lregs_enable),
    .st_lag(out_st_lag),
    .row_latch(out_do_latch),
    .row_send(out_send),
    .row_fill(out_fill),
    .row_idle(out_do_idle),
    .row(out_row),
    .next_row(out_next_row),
    .row_discard(out_do_discard),
    .cut_detect(out_cut_detect),
    .cut(out_abort),
    .seg_start(out_start),
    .seg_start_base(out_next_base),
    .row_base(out_base),
    .row_keep(out_remain[NT-1:0] | out_hold),
    .row_join(out_join),
    .row_take(out_rebase_take),
    .row_write(out_take_s1),
    .row_settled(out_settled),
    .old_left(out_old_left),
    .mid_left(out_mid_left),
    .next_any(out_next_any),
    .next_idx(out_next_idx),
    .issue(out_issue),
    .issue_idx(out_issue_idx),
    .read_p3(out_valid_p3 && !out_fill_p3),
    .lane_p3(out_lane_p3),
    .fifo_wr_ptr(u_stream.out_wr_ptr),
    .fifo_rd_ptr(u_stream.out_rd_ptr),
    .fifo_fill(u_stream.out_fill),
    .late_queue(out_late_q),
    .overflow_queue(out_ovf_q),
    .late_add(out_late_add),
    .overflow_add(out_ovf_add),
    .late_send(out_late_send),
    .overflow_send(out_ovf_send)
);

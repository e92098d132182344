// Proof harness of the output scheduler: free rings, framing state and TREADY
module rft_fv_out #(
    parameter int NUM_LANES = 1,
    parameter int TRACKS_PER_LANE = 2
) (
    input logic                                    clk,
    input logic                                    reset_request,
    input logic [                            31:0] ctrl_out_cfg,
    input logic [                NUM_LANES*64-1:0] seg_rd_data,
    input logic [ NUM_LANES*TRACKS_PER_LANE*3-1:0] seg_count,
    input logic [NUM_LANES*TRACKS_PER_LANE*12-1:0] seg_head_row,
    input logic [ NUM_LANES*TRACKS_PER_LANE*9-1:0] seg_head_meta,
    input logic [NUM_LANES*TRACKS_PER_LANE*18-1:0] frm_pos,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] frm_pos_found,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] frm_active,
    input logic [   NUM_LANES*TRACKS_PER_LANE-1:0] lregs_enable,
    input logic                                    m_axis_tready
);

  localparam int NL = NUM_LANES;
  localparam int NT = NUM_LANES * TRACKS_PER_LANE;
  localparam int TU_TRACK_LSB = 0;
  localparam int TU_ROW_LSB = 5;
  localparam int TU_BEAT_LSB = 17;
  localparam int TU_ERASE_LSB = 20;
  localparam int TU_SYNC = 24;
  localparam int TU_RESYNC = 25;
  localparam int TU_PARITY_LSB = 26;
  localparam int TU_TIMEOUT = 29;
  localparam int TU_UNSYNC = 30;

  logic             started = 1'b0;
  logic             rst_n;
  logic [   NL-1:0] seg_rd_req;
  logic [ NL*2-1:0] seg_rd_track;
  logic [ NL*3-1:0] seg_rd_beat;
  logic [   NL-1:0] seg_pop;
  logic [ NL*2-1:0] seg_pop_track;
  logic [NL*16-1:0] out_event;
  logic [ NL*2-1:0] out_event_track;
  logic             out_overflow;
  logic [     63:0] m_axis_tdata;
  logic             m_axis_tvalid;
  logic             m_axis_tlast;
  logic [     31:0] m_axis_tuser;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_out #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_out_cfg(ctrl_out_cfg),
      .seg_rd_req(seg_rd_req),
      .seg_rd_track(seg_rd_track),
      .seg_rd_beat(seg_rd_beat),
      .seg_rd_data(seg_rd_data),
      .seg_pop(seg_pop),
      .seg_pop_track(seg_pop_track),
      .seg_count(seg_count),
      .seg_head_row(seg_head_row),
      .seg_head_meta(seg_head_meta),
      .frm_pos(frm_pos),
      .frm_pos_found(frm_pos_found),
      .frm_active(frm_active),
      .lregs_enable(lregs_enable),
      .out_event(out_event),
      .out_event_track(out_event_track),
      .out_overflow(out_overflow),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

  // Reads of lane 0 and the beats that the read pipeline writes into the
  // return FIFO two cycles later. The FIFO proof (out_fifo.sby) carries the
  // written beats to the stream in order.
  logic        fv_wr;
  logic        fv_wr_fill;
  logic [63:0] fv_wr_data;
  logic [31:0] fv_wr_user;
  logic        fv_wr_last;
  logic        fv_load;
  logic [ 3:0] fv_fill;
  logic [ 2:0] fv_wr_beat;
  logic [ 4:0] fv_wr_track;

  assign fv_wr = u_out.u_stream.out_wr_valid;
  assign fv_wr_fill = u_out.out_fill_p3;
  assign fv_wr_data = u_out.u_stream.out_wr_data;
  assign fv_wr_user = u_out.u_stream.out_wr_user;
  assign fv_wr_last = u_out.u_stream.out_wr_last;
  assign fv_load = u_out.u_stream.out_credit;
  assign fv_fill = u_out.u_stream.out_fill;
  assign fv_wr_beat = fv_wr_user[TU_BEAT_LSB+:3];
  assign fv_wr_track = fv_wr_user[TU_TRACK_LSB+:5];

  logic [1:0] fv_rd_valid;
  logic [1:0] fv_rd_slot  [2];
  logic [2:0] fv_rd_beat  [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rd_valid   <= '0;
      fv_rd_slot[0] <= '0;
      fv_rd_slot[1] <= '0;
      fv_rd_beat[0] <= '0;
      fv_rd_beat[1] <= '0;
    end else begin
      fv_rd_valid   <= {fv_rd_valid[0], seg_rd_req[0]};
      fv_rd_slot[0] <= seg_rd_track[1:0];
      fv_rd_slot[1] <= fv_rd_slot[0];
      fv_rd_beat[0] <= seg_rd_beat[2:0];
      fv_rd_beat[1] <= fv_rd_beat[0];
    end
  end

  // every beat read goes into the FIFO with its data, track and beat index,
  // a TIMEOUT beat is empty, and nothing else is written
  a_write_read :
  assert property (@(posedge clk) !rst_n || ((fv_wr && !fv_wr_fill) == fv_rd_valid[1] &&
                   (!fv_rd_valid[1] || (fv_wr_data == seg_rd_data[63:0] &&
                    fv_wr_track == {3'b000, fv_rd_slot[1]} && fv_wr_beat == fv_rd_beat[1]))));
  a_write_fill :
  assert property (@(posedge clk) !rst_n || !(fv_wr && fv_wr_fill) || (fv_wr_data == '0 &&
                   fv_wr_user[TU_TIMEOUT] && fv_wr_user[TU_ERASE_LSB+:4] == 4'hF &&
                   fv_wr_user[TU_PARITY_LSB+:2] == 2'd3 && !fv_wr_user[TU_SYNC] &&
                   !fv_wr_user[TU_RESYNC] && !fv_wr_user[TU_UNSYNC]));
  a_write_sent :
  assert property (@(posedge clk) !rst_n || !(fv_wr && !fv_wr_fill) || !fv_wr_user[TU_TIMEOUT]);
  a_write_track :
  assert property (@(posedge clk) !rst_n || !fv_wr || 32'(fv_wr_track) < NT);

  // the FIFO always has room for a write
  a_write_room :
  assert property (@(posedge clk) !rst_n || !fv_wr || fv_fill < 4'd9 || fv_load);

  // a segment is written as five beats in consecutive cycles, TLAST with beat 4
  logic        fv_prev_wr;
  logic [31:0] fv_prev_user;
  logic        fv_prev_fill;
  logic [31:0] fv_same_fields;

  assign fv_same_fields = ~(32'h7 << TU_BEAT_LSB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_prev_wr   <= 1'b0;
      fv_prev_user <= '0;
      fv_prev_fill <= 1'b0;
    end else begin
      fv_prev_wr   <= fv_wr;
      fv_prev_user <= fv_wr_user;
      fv_prev_fill <= fv_wr_fill;
    end
  end

  a_write_beats :
  assert property (@(posedge clk) !rst_n || !fv_wr || (fv_wr_beat <= 3'd4 &&
                   fv_wr_last == (fv_wr_beat == 3'd4) && (fv_wr_beat == 3'd0 ||
                   (fv_prev_wr && fv_prev_user[TU_BEAT_LSB+:3] == fv_wr_beat - 3'd1 &&
                    fv_prev_fill == fv_wr_fill))));
  a_write_unfinished :
  assert property (@(posedge clk) !rst_n || !fv_prev_wr || fv_prev_user[TU_BEAT_LSB+:3] == 3'd4 ||
                   fv_wr);
  // every beat of a segment carries the TUSER of its first beat, row included
  a_write_user :
  assert property (@(posedge clk) !rst_n || !fv_wr || fv_wr_beat == 3'd0 ||
                   (fv_wr_user & fv_same_fields) == (fv_prev_user & fv_same_fields));

  // A track takes a new row base only while it has no segment in the row
  // being sent, so a rejoining track never moves the row of such a segment.
  logic [NT*12-1:0] fv_prev_base;
  logic [NT-1:0] fv_prev_in_row;
  logic [NT-1:0] fv_prev_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_prev_base   <= '0;
      fv_prev_in_row <= '0;
      fv_prev_write  <= '0;
    end else begin
      fv_prev_base   <= u_out.out_base;
      fv_prev_in_row <= u_out.out_remain[NT-1:0] | u_out.out_hold;
      fv_prev_write  <= u_out.out_take_s1 | {NT{u_out.out_do_idle}};
    end
  end

  // and while segments of its old sector are left in its ring, unless R
  // returns to 0, which clears every base
  logic [NT-1:0] fv_prev_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_prev_old <= '0;
    else fv_prev_old <= u_out.out_old_any & ~{NT{u_out.out_do_idle}};
  end

  // Ring rule: out of reset a ring loses segments only by pops, so the old
  // segments counted at a join never exceed the ring's count.
  logic [NT*3-1:0] fv_prev_count;
  logic [NT-1:0] fv_prev_pop;
  logic fv_prev_run;

  always_ff @(posedge clk) begin
    fv_prev_count <= seg_count;
    fv_prev_pop   <= u_out.out_pop_now;
    fv_prev_run   <= rst_n;
  end

  for (genvar track = 0; track < NT; track++) begin : g_ring
    assume property (@(posedge clk) !rst_n || !fv_prev_run ||
                     {1'b0, seg_count[track*3+:3]} + {3'b000, fv_prev_pop[track]} >=
                     {1'b0, fv_prev_count[track*3+:3]});
    a_old_within :
    assert property (@(posedge clk) !rst_n || {1'b0, u_out.out_old_left[track*3+:3]} +
                     {1'b0, u_out.out_mid_left[track*3+:3]} <= {1'b0, seg_count[track*3+:3]});
    // a middle sector keeps its base due until the base is written
    a_mid_due :
    assert property (@(posedge clk) !rst_n || u_out.out_mid_left[track*3+:3] == 3'd0 ||
                     u_out.out_rebase[track] || u_out.out_take_s1[track]);
  end

  for (genvar track = 0; track < NT; track++) begin : g_base
    a_base_steady :
    assert property (@(posedge clk) !rst_n || !fv_prev_in_row[track] ||
                     u_out.out_base[track*12+:12] == fv_prev_base[track*12+:12]);
    a_base_old :
    assert property (@(posedge clk) !rst_n || !fv_prev_old[track] ||
                     u_out.out_base[track*12+:12] == fv_prev_base[track*12+:12]);
  end

  // The base is written in the cycle after its take, while the status still
  // settles, and moves at no other time than that or R returning to 0.
  a_take_settling :
  assert property (@(posedge clk) !rst_n || u_out.out_take_s1 == '0 || u_out.out_settle == 2'd2);
  for (genvar track = 0; track < NT; track++) begin : g_write
    a_base_written :
    assert property (@(posedge clk) !rst_n || fv_prev_write[track] ||
                     u_out.out_base[track*12+:12] == fv_prev_base[track*12+:12]);
  end

  // A track is in no row before its base, so no TUSER row is negative. The
  // helpers say that the row being decided is the next row, and that the
  // settled status holds the comparison of the next row with each base.
  a_decided_row :
  assert property (@(posedge clk) !rst_n || u_out.out_mode != 2'd0 ||
                   u_out.out_row == u_out.out_next_row);
  for (genvar track = 0; track < NT; track++) begin : g_after_base
    a_before_settled :
    assert property (@(posedge clk) !rst_n || u_out.out_mode != 2'd0 || u_out.out_settle != 2'd0 ||
                     u_out.out_st_before[track] ==
                     (u_out.out_next_row < u_out.out_base[track*12+:12]));
    a_row_after_base :
    assert property (@(posedge clk) !rst_n || !u_out.out_do_latch ||
                     !(u_out.out_send[track] || u_out.out_fill[track]) ||
                     u_out.out_row >= u_out.out_base[track*12+:12]);
  end

  // Rows that start before any track with a found position has joined the
  // pass hold flywheeled tracks only, and a track that joins with a found
  // position takes a base beyond every such row. The proof covers passes
  // shorter than the row counter's range, so the next row never wraps.
  logic fv_found_pass;
  logic [11:0] fv_fly_floor;
  logic [NT-1:0] fv_join_found;
  logic [NT-1:0] fv_write_found;

  assume property (@(posedge clk) !rst_n || u_out.out_next_row != 12'hFFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_found_pass  <= 1'b0;
      fv_fly_floor   <= '0;
      fv_join_found  <= '0;
      fv_write_found <= '0;
    end else begin
      fv_write_found <= u_out.out_take_s1 & fv_join_found;
      if (u_out.out_do_idle) begin
        fv_found_pass <= |u_out.out_found_join;
        fv_fly_floor  <= '0;
        fv_join_found <= u_out.out_found_join;
      end else begin
        fv_join_found <= (fv_join_found & ~u_out.out_join) | u_out.out_found_join;
        if (|u_out.out_found_join) fv_found_pass <= 1'b1;
        if (u_out.out_do_latch && !fv_found_pass) fv_fly_floor <= u_out.out_row + 12'd1;
      end
    end
  end

  for (genvar track = 0; track < NT; track++) begin : g_found_base
    a_found_base :
    assert property (@(posedge clk) !rst_n || !fv_write_found[track] ||
                     u_out.out_base[track*12+:12] >= fv_fly_floor);
  end

  // induction helpers: the pass's first row follows the first found join
  a_pass_first_row :
  assert property (@(posedge clk) !rst_n || (u_out.out_pass_found == fv_found_pass &&
                   fv_fly_floor <= u_out.out_next_row && (fv_found_pass ?
                   fv_fly_floor <= u_out.out_pass_row : u_out.out_pass_row == 12'd0) &&
                   (fv_join_found == '0 || fv_found_pass)));

  // no select leaves the built tracks or lanes
  a_index_range :
  assert property (@(posedge clk) !rst_n || ((!u_out.out_next_any ||
                   32'(u_out.out_next_idx) < NT) && (!u_out.out_issue ||
                   32'(u_out.out_issue_idx) < NT) && (!u_out.out_valid_p3 ||
                   32'(u_out.out_lane_p3) < NL)));

  // a segment is read beat by beat in consecutive cycles and popped with its last beat
  logic       fv_prev_req;
  logic [1:0] fv_prev_slot;
  logic [2:0] fv_prev_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_prev_req  <= 1'b0;
      fv_prev_slot <= '0;
      fv_prev_beat <= '0;
    end else begin
      fv_prev_req  <= seg_rd_req[0];
      fv_prev_slot <= seg_rd_track[1:0];
      fv_prev_beat <= seg_rd_beat[2:0];
    end
  end

  a_read_beats :
  assert property (@(posedge clk) !rst_n || !seg_rd_req[0] || (seg_rd_beat[2:0] <= 3'd4 &&
                   32'(seg_rd_track[1:0]) < TRACKS_PER_LANE &&
                   (seg_rd_beat[2:0] == 3'd0 ? !(fv_prev_req && fv_prev_beat != 3'd4) :
                    (fv_prev_req && fv_prev_beat == seg_rd_beat[2:0] - 3'd1 &&
                     fv_prev_slot == seg_rd_track[1:0]))));
  a_read_unfinished :
  assert property (@(posedge clk) !rst_n || !fv_prev_req || fv_prev_beat == 3'd4 || seg_rd_req[0]);
  a_pop_with_last :
  assert property (@(posedge clk) !rst_n || !(seg_rd_req[0] && seg_rd_beat[2:0] == 3'd4) ||
                   (seg_pop[0] && seg_pop_track[1:0] == seg_rd_track[1:0]));
  a_pop_not_mid :
  assert property (@(posedge clk) !rst_n || !(seg_rd_req[0] && seg_rd_beat[2:0] != 3'd4 &&
                   seg_pop[0]) || seg_pop_track[1:0] != seg_rd_track[1:0]);

  // Induction helpers: credits, beats in flight and FIFO entries add up to
  // the FIFO depth, and a started segment has credits for its other beats.
  logic [3:0] fv_credits;
  logic [3:0] fv_in_flight;

  assign fv_credits = u_out.out_credits;
  assign fv_in_flight = {3'b000, u_out.out_valid_p1} + {3'b000, u_out.out_valid_p2} +
      {3'b000, u_out.out_valid_p3};

  // pipeline stage n: valid, fill, track and beat of the beat issued n cycles ago
  function automatic logic stage_follows(input logic valid_older, input logic fill_older,
                                         input logic [31:0] user_older, input logic valid_newer,
                                         input logic fill_newer, input logic [31:0] user_newer);
    return !valid_older || user_older[TU_BEAT_LSB+:3] == 3'd4 || (valid_newer &&
        fill_newer == fill_older && user_newer[TU_TRACK_LSB+:5] == user_older[TU_TRACK_LSB+:5] &&
        user_newer[TU_BEAT_LSB+:3] == user_older[TU_BEAT_LSB+:3] + 3'd1);
  endfunction

  a_pipeline :
  assert property (@(posedge clk) !rst_n || (u_out.out_mode != 2'd3 &&
                   (!u_out.out_cur_busy || (u_out.out_mode == 2'd2 && 32'(u_out.out_cur_idx) < NT &&
                    u_out.out_valid_p1 && u_out.out_fill_p1 == u_out.out_cur_fill &&
                    u_out.out_user_p1[TU_TRACK_LSB+:5] == u_out.out_cur_idx &&
                    u_out.out_user_p1[TU_BEAT_LSB+:3] == u_out.out_cur_beat - 3'd1)) &&
                   (!u_out.out_valid_p1 || u_out.out_user_p1[TU_BEAT_LSB+:3] == 3'd4 ||
                    u_out.out_cur_busy) &&
                   seg_rd_req[0] == (u_out.out_valid_p1 && !u_out.out_fill_p1) &&
                   (!seg_rd_req[0] || (seg_rd_beat[2:0] == u_out.out_user_p1[TU_BEAT_LSB+:3] &&
                    {3'b000, seg_rd_track[1:0]} == u_out.out_user_p1[TU_TRACK_LSB+:5])) &&
                   (!u_out.out_valid_p1 || u_out.out_user_p1[TU_BEAT_LSB+:3] <= 3'd4) &&
                   (!u_out.out_valid_p2 || u_out.out_user_p2[TU_BEAT_LSB+:3] <= 3'd4) &&
                   (!u_out.out_valid_p3 || u_out.out_user_p3[TU_BEAT_LSB+:3] <= 3'd4) &&
                   stage_follows(
      u_out.out_valid_p2,
      u_out.out_fill_p2,
      u_out.out_user_p2,
      u_out.out_valid_p1,
      u_out.out_fill_p1,
      u_out.out_user_p1
  ) && stage_follows(
      u_out.out_valid_p3,
      u_out.out_fill_p3,
      u_out.out_user_p3,
      u_out.out_valid_p2,
      u_out.out_fill_p2,
      u_out.out_user_p2
  )));

  // row state: the track being read holds its segment until its last beat
  logic [NT-1:0] fv_reading;

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      fv_reading[t] = u_out.out_cur_busy && !u_out.out_cur_fill && 32'(u_out.out_cur_idx) == t;
    end
  end

  a_row_state :
  assert property (@(posedge clk) !rst_n || ((u_out.out_remain >> NT) == '0 &&
                   (u_out.out_mode != 2'd0 || (u_out.out_hold == '0 && u_out.out_remain == '0 &&
                    !u_out.out_cur_busy)) &&
                   u_out.out_hold == ((u_out.out_remain[NT-1:0] & u_out.out_send_mask[NT-1:0]) |
                                      fv_reading) &&
                   (!u_out.out_cur_busy || (!u_out.out_remain[u_out.out_cur_idx] &&
                    u_out.out_send_mask[u_out.out_cur_idx] == !u_out.out_cur_fill))));

  a_credits :
  assert property (@(posedge clk) !rst_n || (fv_credits + fv_in_flight + fv_fill == 4'd9 &&
                   fv_credits <= 4'd9 && fv_fill <= 4'd9));
  a_credits_reserved :
  assert property (@(posedge clk) !rst_n || !u_out.out_cur_busy || (u_out.out_cur_beat != 3'd0 &&
                   u_out.out_cur_beat <= 3'd4 && {1'b0, fv_credits} >= 5'd5 - 5'(u_out.out_cur_beat)));


  // reachability: a sent segment and a TIMEOUT segment are written whole
  c_segment_sent :
  cover property (@(posedge clk) rst_n && fv_wr && !fv_wr_fill && fv_wr_beat == 3'd4);
  c_segment_timeout :
  cover property (@(posedge clk) rst_n && fv_wr && fv_wr_fill && fv_wr_beat == 3'd4);

  // a rejoining track waits for its base while it has a segment in the row
  c_rebase_waits :
  cover property (@(posedge clk) rst_n && (u_out.out_rebase & (u_out.out_remain[NT-1:0] |
                  u_out.out_hold)) != '0);

  // a track takes its base after the last segment of its old sector
  c_rebase_after_old :
  cover property (@(posedge clk) rst_n && (u_out.out_rebase_take & u_out.out_behind_old) != '0);

  // a found track joins after rows that a flywheeled track started alone
  c_found_after_flywheel :
  cover property (@(posedge clk) rst_n && fv_write_found != '0 && fv_fly_floor != 12'd0);

  // a middle sector's base is written and its segments become the old ones
  c_middle_base :
  cover property (@(posedge clk) rst_n && u_out.out_mid_shift != '0);

endmodule

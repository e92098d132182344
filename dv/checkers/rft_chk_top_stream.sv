// Output stream rules: AXI4-Stream handshake, segment shape, row order and
// flagged overflow
module rft_chk_top_stream (
    input logic        clk,
    input logic        rst_n,
    input logic        out_overflow,
    input logic        row_idle,
    input logic        row_latch,
    input logic        seg_start,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic [31:0] m_axis_tuser
);
  localparam int TuRowLsb = 5;
  localparam int TuBeatLsb = 17;
  localparam int TuEraseLsb = 20;
  localparam int TuParityLsb = 26;
  localparam int TuOverflow = 28;
  localparam int TuTimeout = 29;
  localparam int TuUnsync = 30;

  logic accept;
  logic [2:0] beat;
  logic [31:0] segment_user;
  int last_row;
  int last_track;
  int base[32];
  logic [31:0] based;
  int join_row;
  int scheduler_row;
  logic overflow_pending;
  logic overflow_grace;
  logic overflow_row;

  // Passes. The stream alone cannot tell a new pass, so the scheduler's
  // return to row 0 is queued with the segments started after it. A pass
  // starts at pass_row in the checker's own count, and a track takes that
  // base until its first segment of the pass says otherwise, also when its
  // first rows were dropped late.
  logic pass_due;
  logic latched;
  logic passes[$];
  int pass_row;
  int pass_count;
  int track_pass[32];

  logic pass_head;
  always_comb pass_head = passes.size() != 0 && passes[0];
  wire new_pass = accept && beat == 3'd0 && pass_head;
  wire [4:0] track = m_axis_tuser[4:0];
  wire [11:0] row = m_axis_tuser[TuRowLsb+:12];
  wire [31:0] pass_now = new_pass ? pass_count + 1 : pass_count;
  wire [31:0] pass_base = new_pass ? last_row + 1 : pass_row;
  wire in_pass = based[track] && track_pass[track] == int'(pass_now);
  wire first_of_sector = !in_pass || row == 12'd0;
  wire [31:0] zero_row = int'(pass_base) + int'(row);
  wire base_zero_ok = last_row < 0 || int'(zero_row) > last_row
      || (int'(zero_row) == last_row && int'(track) > last_track);
  wire may_rebase = row == 12'd0 || m_axis_tuser[TuOverflow];
  wire rebase = first_of_sector && !base_zero_ok && may_rebase;

  // A late-starting track sends its row r in scheduler row B + r and shows r
  // in TUSER. B is fixed by the first segment of its sector, which joins the
  // current row if the track order and OVERFLOW allow it and opens the next
  // one otherwise. A sector's first segment is row 0 unless rows were
  // discarded, which OVERFLOW shows.
  always_comb begin
    if (int'(track) > last_track && m_axis_tuser[TuOverflow] == overflow_row) join_row = last_row;
    else join_row = last_row + 1;
    if (rebase) scheduler_row = join_row;
    else if (first_of_sector) scheduler_row = int'(zero_row);
    else scheduler_row = int'(row) + base[track];
  end

  wire new_row = scheduler_row != last_row;
  wire order_ok = last_row < 0 || scheduler_row > last_row
      || (scheduler_row == last_row && int'(track) > last_track);

  assign accept = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 3'd0;
      segment_user <= '0;
      last_row <= -1;
      last_track <= -1;
      based <= '0;
      for (int t = 0; t < 32; t++) base[t] <= 0;
      overflow_pending <= 1'b0;
      overflow_grace <= 1'b0;
      overflow_row <= 1'b0;
      pass_due <= 1'b1;
      latched <= 1'b0;
      passes.delete();
      pass_row   <= 0;
      pass_count <= 0;
      for (int t = 0; t < 32; t++) track_pass[t] <= 0;
    end else begin
      if (row_latch) latched <= 1'b1;
      else if (seg_start) latched <= 1'b0;
      if (row_idle) pass_due <= 1'b1;
      else if (seg_start && latched) pass_due <= 1'b0;
      if (seg_start) passes.push_back(latched && pass_due);
      if (accept && m_axis_tlast && passes.size() != 0) void'(passes.pop_front());
      if (new_pass) begin
        pass_row   <= int'(pass_base);
        pass_count <= int'(pass_now);
      end
      if (accept) begin
        beat <= m_axis_tlast ? 3'd0 : beat + 3'd1;
        if (beat == 3'd0) begin
          segment_user <= m_axis_tuser;
          last_row <= scheduler_row;
          last_track <= int'(track);
          based[track] <= 1'b1;
          track_pass[track] <= int'(pass_now);
          base[track] <= scheduler_row - int'(row);
        end
      end

      // A row that is cut by an overflow goes out without the flag, and the
      // next row carries it. The stream does not show when a row started, so
      // one row without the flag is allowed after a discard or cut.
      if (accept && beat == 3'd0 && new_row) begin
        overflow_row <= m_axis_tuser[TuOverflow];
        if (m_axis_tuser[TuOverflow]) begin
          overflow_pending <= out_overflow;
          overflow_grace   <= 1'b0;
        end else if (overflow_pending) begin
          overflow_grace <= 1'b1;
        end else begin
          overflow_pending <= out_overflow;
        end
      end else if (out_overflow) begin
        overflow_pending <= 1'b1;
      end
    end
  end

  // handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  // segment shape
  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser[TuBeatLsb+:3] == beat);
  a_last_on_beat4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == 3'd4));
  a_user_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat != 3'd0 |->
      (m_axis_tuser & ~32'h000E_0000) == (segment_user & ~32'h000E_0000));
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !m_axis_tuser[31]);
  a_erased_flywheel :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && (m_axis_tuser[TuTimeout] || m_axis_tuser[TuUnsync]) |->
      m_axis_tuser[TuEraseLsb+:4] == 4'hF && m_axis_tuser[TuParityLsb+:2] == 2'd3);

  // scheduler rows in order, tracks in order within a row, nothing twice
  a_segment_order :
  assert property (@(posedge clk) disable iff (!rst_n) accept && beat == 3'd0 |-> order_ok)
  else
    $error(
        "segment of track %0d row %0d (scheduler row %0d) after track %0d scheduler row %0d",
        $sampled(
            track
        ),
        $sampled(
            row
        ),
        $sampled(
            scheduler_row
        ),
        $sampled(
            last_track
        ),
        $sampled(
            last_row
        )
    );

  // a discarded or cut row is flagged on one of the next two rows sent, and
  // a row carries the flag only after a discard or cut
  a_overflow_caused :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat == 3'd0 && new_row && m_axis_tuser[TuOverflow] |-> overflow_pending)
  else $error("row %0d: OVERFLOW without a discard or cut", $sampled(row));
  a_overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat == 3'd0 && new_row && !m_axis_tuser[TuOverflow] |->
      !(overflow_pending && overflow_grace))
  else $error("row %0d: the second row after a discard or cut without OVERFLOW", $sampled(row));
  a_overflow_whole_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !(beat == 3'd0 && new_row) |-> m_axis_tuser[TuOverflow] == overflow_row);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) accept && m_axis_tuser[TuOverflow]);
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

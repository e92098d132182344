// Output scheduler: sends the lanes' segments as rows, in row order and within
// a row in global track order, on one AXI4-Stream. Between rows it decides
// what every track gives to the next row (its segment, a TIMEOUT segment or
// nothing). Late segments are dropped at any time, and a full ring makes it
// discard the oldest row that has not started, or cut the row being sent when
// that ring still holds its unread segment. Within a row it reads one beat per
// cycle and starts a segment only when the return FIFO has room for all five
// beats, so a started segment always finishes. Events wait in small per-track
// queues and leave in their track's turn, one of each code per frame.
module rft_out #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    ctrl_out_cfg,
    seg_rd_req,
    seg_rd_track,
    seg_rd_beat,
    seg_rd_data,
    seg_pop,
    seg_pop_track,
    seg_count,
    seg_head_row,
    seg_head_meta,
    frm_pos,
    frm_pos_found,
    frm_active,
    lregs_enable,
    out_event,
    out_event_track,
    out_overflow,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    m_axis_tuser
);

  // The shared include holds every constant of the block.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = NUM_LANES;
  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam integer IDX_W = GTRK_W;
  localparam integer NT_PAD = 1 << IDX_W;
  localparam integer LANE_W = 3;
  localparam integer META_W = 9;
  localparam integer QUARTERS = 4;
  localparam integer FIFO_DEPTH = 9;
  localparam integer CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDITS_FULL = 4'd9;
  localparam [CREDIT_W-1:0] CREDITS_SEG = 4'd5;

  // half a row, to round a position to the nearest row
  localparam integer HALF_ROW_BITS = 32;
  localparam [POS_W:0] HALF_ROW = HALF_ROW_BITS[POS_W:0];

  // status of a popped ring reaches the decisions two cycles after the pop
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  localparam [BEAT_W-1:0] BEAT_LAST = 3'd4;
  localparam [BEAT_W-1:0] BEAT_FIRST = 3'd0;

  // scheduler modes
  localparam integer MODE_W = 2;
  localparam [MODE_W-1:0] MODE_EVAL = 2'd0;
  localparam [MODE_W-1:0] MODE_PRIME = 2'd1;
  localparam [MODE_W-1:0] MODE_SEND = 2'd2;

  // segment side information, {UNSYNC, RESYNC, SYNC, PARITY, ERASE}
  localparam integer META_ERASE_LSB = 0;
  localparam integer META_PARITY_LSB = 4;
  localparam integer META_SYNC = 6;
  localparam integer META_RESYNC = 7;
  localparam integer META_UNSYNC = 8;

  localparam integer REG_W = 32;
  localparam integer SEG_COUNT_W = 3;

  // event queues: six late segments of a ring, or two overflows, at most
  localparam integer LATE_Q_W = 3;
  localparam integer OVF_Q_W = 2;

  input wire clk;
  input wire rst_n;

  // GLB_OUT_CFG, only the skew limit is read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W-1:0] ctrl_out_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // segment interface of every lane
  output reg [NL-1:0] seg_rd_req;
  output reg [NL*SLOT_W-1:0] seg_rd_track;
  output reg [NL*BEAT_W-1:0] seg_rd_beat;
  input wire [NL*AXIS_W-1:0] seg_rd_data;
  output reg [NL-1:0] seg_pop;
  output reg [NL*SLOT_W-1:0] seg_pop_track;
  input wire [NT*SEG_COUNT_W-1:0] seg_count;
  input wire [NT*ROW_W-1:0] seg_head_row;
  input wire [NT*META_W-1:0] seg_head_meta;
  input wire [NT*POS_W-1:0] frm_pos;
  input wire [NT-1:0] frm_pos_found;
  input wire [NT-1:0] frm_active;
  input wire [NT-1:0] lregs_enable;

  // events for the lane counters and the global overflow counter
  output reg [NL*EVT_W-1:0] out_event;
  output reg [NL*SLOT_W-1:0] out_event_track;
  output reg out_overflow;

  // soft-bit stream
  output wire [AXIS_W-1:0] m_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire m_axis_tlast;
  output wire [TUSER_W-1:0] m_axis_tuser;

  integer t;
  integer lane;
  integer pop_lane;
  integer track;
  integer slot;
  genvar idx;

  // lane and slot of each global track
  wire [LANE_W-1:0] out_idx_lane[0:(1<<IDX_W)-1];
  wire [SLOT_W-1:0] out_idx_slot[0:(1<<IDX_W)-1];

  generate
    for (idx = 0; idx < (1 << IDX_W); idx = idx + 1) begin : g_idx
      if (idx < NT) begin : g_track
        localparam integer LANE_OF = idx / TPL;
        localparam integer SLOT_OF = idx - LANE_OF * TPL;
        assign out_idx_lane[idx] = LANE_OF[LANE_W-1:0];
        assign out_idx_slot[idx] = SLOT_OF[SLOT_W-1:0];
      end else begin : g_none
        assign out_idx_lane[idx] = {LANE_W{1'b0}};
        assign out_idx_slot[idx] = {SLOT_W{1'b0}};
      end
    end
  endgenerate

  // track vectors padded to every index of the TUSER field
  function [NT_PAD-1:0] pad_tracks;
    input [NT-1:0] vector;
    integer bit_index;
    begin
      pad_tracks = {NT_PAD{1'b0}};
      for (bit_index = 0; bit_index < NT; bit_index = bit_index + 1) begin
        pad_tracks[bit_index] = vector[bit_index];
      end
    end
  endfunction

  // lowest set bit of a track vector
  function [IDX_W:0] first_set;
    input [NT_PAD-1:0] vector;
    integer bit_index;
    begin
      first_set = {(IDX_W + 1) {1'b0}};
      for (bit_index = NT - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          first_set = {1'b1, bit_index[IDX_W-1:0]};
        end
      end
    end
  endfunction

  // scheduler state
  reg [MODE_W-1:0] out_mode;
  reg [ROW_W-1:0] out_row;
  reg [ROW_W-1:0] out_next_row;
  reg [1:0] out_settle;
  reg [NT-1:0] out_member;
  reg [NT_PAD-1:0] out_send_mask;
  reg [NT_PAD-1:0] out_remain;
  reg [NT-1:0] out_hold;
  reg out_row_ovf;
  reg out_ovf_pend;
  reg out_abort_req;
  reg out_disc_valid;
  reg [ROW_W-1:0] out_disc_lo;
  reg [ROW_W-1:0] out_disc_hi;

  // issue state
  reg [IDX_W-1:0] out_next_idx;
  reg out_next_any;
  reg [IDX_W-1:0] out_cur_idx;
  reg [BEAT_W-1:0] out_cur_beat;
  reg out_cur_busy;
  reg out_cur_fill;
  reg [META_W-1:0] out_cur_meta;
  reg [ROW_W-1:0] out_cur_row;
  reg [CREDIT_W-1:0] out_credits;
  wire out_credit_back;

  // read pipeline, p1 leaves with the read request and p3 meets the data
  reg out_valid_p1;
  reg out_valid_p2;
  reg out_valid_p3;
  reg [LANE_W-1:0] out_lane_p1;
  reg [LANE_W-1:0] out_lane_p2;
  reg [LANE_W-1:0] out_lane_p3;
  reg out_fill_p1;
  reg out_fill_p2;
  reg out_fill_p3;
  reg [TUSER_W-1:0] out_user_p1;
  reg [TUSER_W-1:0] out_user_p2;
  reg [TUSER_W-1:0] out_user_p3;

  // Row base of each track. A track that joins while the rows already started
  // lie more than the skew limit beyond the pass's first row would only lag,
  // so it is taken to start a new sector and its rows count from the next
  // row. Otherwise it is a skewed track of the same sector and counts from
  // the first row.
  reg [NT*ROW_W-1:0] out_base;
  reg [NT-1:0] out_rebase;
  reg out_pass_found;
  reg [ROW_W-1:0] out_pass_row;
  wire [ROW_W-1:0] out_pass_rows = out_next_row - out_pass_row;
  wire [ROW_W+CW_BIT_W-1:0] out_started_bits = {out_pass_rows, {CW_BIT_W{1'b0}}};
  wire [ROW_W+CW_BIT_W-1:0] out_join_bits = {
    {(ROW_W + CW_BIT_W - SKEW_LIMIT_W) {1'b0}}, ctrl_out_cfg[SKEW_LIMIT_W-1:0]
  };
  wire out_new_sector = out_started_bits > out_join_bits;
  wire [NT-1:0] out_rebase_want;
  wire [NT-1:0] out_rebase_take;

  // registered track status
  wire [NT-1:0] out_st_enable;
  wire [NT-1:0] out_st_active;
  wire [NT-1:0] out_st_found;
  wire [NT-1:0] out_st_has;
  wire [NT-1:0] out_st_full;
  wire [NT-1:0] out_st_equal;
  wire [NT-1:0] out_st_below;
  wire [NT-1:0] out_st_lag;
  wire [NT-1:0] out_st_before;
  wire [POS_W-1:0] out_st_lead_pos;
  wire out_st_lead_live;

  rft_out_status #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .out_next_row(out_next_row),
      .out_skew_limit(ctrl_out_cfg[SKEW_LIMIT_W-1:0]),
      .out_base(out_base),
      .seg_count(seg_count),
      .seg_head_row(seg_head_row),
      .frm_pos(frm_pos),
      .frm_pos_found(frm_pos_found),
      .frm_active(frm_active),
      .lregs_enable(lregs_enable),
      .out_st_enable(out_st_enable),
      .out_st_active(out_st_active),
      .out_st_found(out_st_found),
      .out_st_has(out_st_has),
      .out_st_full(out_st_full),
      .out_st_equal(out_st_equal),
      .out_st_below(out_st_below),
      .out_st_lag(out_st_lag),
      .out_st_before(out_st_before),
      .out_st_lead_pos(out_st_lead_pos),
      .out_st_lead_live(out_st_lead_live)
  );

  // Segments of the sector that a track has left. A track joins only after
  // its framing went inactive, which waits until the last segment is counted,
  // and the next sector's first segment is a codeword away, so at the join
  // the ring holds exactly the old sector's segments. They stay at the head
  // of the ring and keep the old base until the last of them is popped.
  wire [NT-1:0] out_live = out_st_enable & out_st_active;
  wire [NT-1:0] out_join = out_live & ~out_member;
  wire [NT-1:0] out_found_join = out_join & out_st_found;
  reg [NT*SEG_COUNT_W-1:0] out_old_left;
  reg [NT*SEG_COUNT_W-1:0] out_old_next;
  reg [NT-1:0] out_old_any;

  // A track that joins again while old segments are left holds a middle
  // sector behind them, which takes a base of its own once they are gone.
  // Its segments then become the old ones and the base of the newest sector
  // stays due.
  reg [NT*SEG_COUNT_W-1:0] out_mid_left;
  reg [NT*SEG_COUNT_W-1:0] out_mid_next;
  reg [NT-1:0] out_mid_any;
  wire [NT-1:0] out_mid_shift;
  reg [NT-1:0] out_old_keep;
  reg [NT-1:0] out_pop_now;

  // The new sector of a track that joined behind old segments, or that was
  // in a row since R last returned to 0, must follow its own earlier rows, so
  // it takes a new sector's base whatever the skew limit.
  reg [NT-1:0] out_in_pass;
  reg [NT-1:0] out_behind_old;

  // A track whose base is due and whose old segments are gone is fresh. Its
  // head belongs to the new sector, so it is neither sent nor dropped before
  // the new base is taken, and it holds back the next row until then.
  wire [NT-1:0] out_fresh = out_rebase_want & ~out_old_any;

  // Segments of the row being sent stay in their rings until read, and every
  // other segment below the next row is dropped. A fresh track that still
  // owes the row its TIMEOUT segment is stuck in the row as well.
  wire [NT-1:0] out_stuck = out_remain[NT-1:0] & (out_hold | out_fresh);

  // what each track gives to the row, nothing to a row before its base
  wire [NT-1:0] out_drop = out_st_has & (~out_st_enable | out_st_below) & ~out_hold &
      ~(out_fresh & out_st_enable);
  wire [NT-1:0] out_send = out_st_enable & out_st_has & out_st_equal & ~out_st_before;
  wire [NT-1:0] out_fill = ((out_st_enable & out_st_has & ~out_st_equal & ~out_st_below) |
      (~out_st_enable & ~out_st_has & out_member) | (out_live & ~out_st_has & out_st_lag)) &
      ~out_st_before;
  wire [NT-1:0] out_wait = (out_live & ~out_st_has & ~out_st_lag & ~out_st_before) | out_fresh;
  wire [NT-1:0] out_full = out_live & out_st_full;

  // A full ring that is stuck in the row being sent can only be freed by
  // cutting that row. Any other full ring is freed by discarding the next
  // row, whose segments are then dropped, except a fresh one, which takes
  // its base first.
  wire [NT-1:0] out_full_unread = out_full & out_stuck;
  wire [NT-1:0] out_full_free = out_full & ~out_hold & ~out_fresh;

  wire out_settled = out_settle == 2'd0;
  wire out_eval_ok = out_mode == MODE_EVAL && out_settled;
  wire out_any_drop = |out_drop;
  wire out_any_full = |out_full;
  wire out_any_cut = |out_full_unread;
  wire out_any_free = |out_full_free;
  wire out_any_wait = |out_wait;
  wire out_any_go = |(out_send | out_fill);
  wire out_ovf_ok = out_settled && !out_any_drop && !out_abort_req;

  wire out_do_drop = out_settled && out_any_drop;
  wire out_cut_detect = out_mode != MODE_EVAL && out_ovf_ok && out_any_cut;
  wire out_do_discard = out_ovf_ok && !out_any_cut && out_any_free;
  wire out_do_latch = out_eval_ok && !out_any_drop && !out_any_full && !out_any_wait && out_any_go;
  wire out_do_idle = out_eval_ok && !out_any_drop && !out_any_full && !out_any_wait &&
      !out_any_go && (out_row != {ROW_W{1'b0}} || out_disc_valid);

  // A joining track takes its new base once its old segments have left and
  // it has no segment in the row being sent, so a segment already in the row
  // keeps its TUSER row. The join cycle itself never takes, because the old
  // count is only registered then, and this holds for a track that joins
  // again while its base is still due as well.
  assign out_rebase_want = out_rebase | out_join;

  // one track takes its base per cycle, the lowest one due
  wire [NT-1:0] out_take_due = out_rebase & ~out_join & ~out_old_any & ~out_remain[NT-1:0] &
      ~out_hold;
  assign out_rebase_take = out_take_due & ~(out_take_due - 1'b1);

  // The base is written in the cycle after the take, because the choice of
  // the track and the base arithmetic do not fit one cycle. The take
  // restarts the settling, and that covers the extra cycle.
  reg [NT-1:0] out_take_s1;
  reg out_take_behind_s1;

  // The middle sector's segments become old together with the write of its
  // base, so the base never moves while old segments are counted. When R
  // returns to 0 the middle sector's base stays due.
  assign out_mid_shift = out_take_s1 & out_mid_any;
  wire [NT-1:0] out_idle_due = out_mid_any | (out_join & out_old_any);

  // position of the track that writes its base
  reg [POS_W-1:0] out_take_pos;
  integer take_track;

  always @(*) begin
    out_take_pos = {POS_W{1'b0}};
    for (take_track = 0; take_track < NT; take_track = take_track + 1) begin
      if (out_take_s1[take_track]) begin
        out_take_pos = frm_pos[take_track*POS_W+:POS_W];
      end
    end
  end

  // The base of a new sector lines the track up with the leader, rounded to
  // the nearest row, so that a track that starts behind a backlog of rows
  // does not lag. It is never below the next row, so nothing of it is late.
  wire [POS_W:0] out_lead_gap = {1'b0, out_st_lead_pos} - {1'b0, out_take_pos} + HALF_ROW;
  wire [ROW_W-1:0] out_lead_base = out_lead_gap[POS_W-1:CW_BIT_W];
  wire out_lead_later = out_st_lead_live && !out_lead_gap[POS_W] && out_lead_base > out_next_row;
  wire [ROW_W-1:0] out_new_base = out_lead_later ? out_lead_base : out_next_row;
  wire [ROW_W-1:0] out_take_base = out_new_sector || out_take_behind_s1 ? out_new_base :
      out_pass_row;

  // old segments, counted at the join less a pop in flight
  integer old_lane;
  integer old_slot;
  integer old_track;

  always @(*) begin
    for (old_lane = 0; old_lane < NL; old_lane = old_lane + 1) begin
      for (old_slot = 0; old_slot < TPL; old_slot = old_slot + 1) begin
        old_track = old_lane * TPL + old_slot;
        out_pop_now[old_track] = seg_pop[old_lane] &&
            seg_pop_track[old_lane*SLOT_W+:SLOT_W] == old_slot[SLOT_W-1:0] &&
            seg_count[old_track*SEG_COUNT_W+:SEG_COUNT_W] != {SEG_COUNT_W{1'b0}};
        out_old_any[old_track] = out_old_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] !=
            {SEG_COUNT_W{1'b0}};
        out_mid_any[old_track] = out_mid_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] !=
            {SEG_COUNT_W{1'b0}};
        out_old_keep[old_track] = seg_count[old_track*SEG_COUNT_W+:SEG_COUNT_W] !=
            {{(SEG_COUNT_W - 1) {1'b0}}, out_pop_now[old_track]};
        if (out_join[old_track] && out_old_any[old_track]) begin
          out_old_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              out_old_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              {{(SEG_COUNT_W - 1) {1'b0}}, out_pop_now[old_track]};
          out_mid_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              seg_count[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              out_old_left[old_track*SEG_COUNT_W+:SEG_COUNT_W];
        end else if (out_join[old_track]) begin
          out_old_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              seg_count[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              {{(SEG_COUNT_W - 1) {1'b0}}, out_pop_now[old_track]};
          out_mid_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] = {SEG_COUNT_W{1'b0}};
        end else if (out_mid_shift[old_track]) begin
          out_old_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              out_mid_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              {{(SEG_COUNT_W - 1) {1'b0}}, out_pop_now[old_track]};
          out_mid_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] = {SEG_COUNT_W{1'b0}};
        end else begin
          out_old_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              out_old_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              {{(SEG_COUNT_W - 1) {1'b0}}, out_old_any[old_track] && out_pop_now[old_track]};
          out_mid_next[old_track*SEG_COUNT_W+:SEG_COUNT_W] =
              out_mid_left[old_track*SEG_COUNT_W+:SEG_COUNT_W] -
              {{(SEG_COUNT_W - 1) {1'b0}}, !out_old_any[old_track] && out_pop_now[old_track] &&
              out_mid_any[old_track]};
        end
      end
    end
  end

  // full rings that caused this cycle's cut or discard
  wire [NT-1:0] out_ovf_cause = out_cut_detect ? out_full_unread : out_full_free;

  // lowest dropping and lowest full slot of each lane
  reg [NL-1:0] out_lane_drop;
  reg [NL*SLOT_W-1:0] out_lane_drop_slot;
  reg [NL-1:0] out_lane_late;
  reg [NL-1:0] out_lane_full;
  reg [NL*SLOT_W-1:0] out_lane_full_slot;
  reg [ROW_W-1:0] out_drop_row;

  always @(*) begin
    for (lane = 0; lane < NL; lane = lane + 1) begin
      out_lane_drop[lane] = 1'b0;
      out_lane_drop_slot[lane*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      out_lane_full[lane] = 1'b0;
      out_lane_full_slot[lane*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      out_drop_row = {ROW_W{1'b0}};
      out_lane_late[lane] = 1'b0;
      for (slot = TPL - 1; slot >= 0; slot = slot - 1) begin
        if (out_drop[lane*TPL+slot]) begin
          out_lane_drop[lane] = 1'b1;
          out_lane_drop_slot[lane*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
          out_drop_row = seg_head_row[(lane*TPL+slot)*ROW_W+:ROW_W] +
              out_base[(lane*TPL+slot)*ROW_W+:ROW_W];
          out_lane_late[lane] = out_st_enable[lane*TPL+slot];
        end
        if (out_ovf_cause[lane*TPL+slot]) begin
          out_lane_full[lane] = 1'b1;
          out_lane_full_slot[lane*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
        end
      end

      // segments of discarded rows are dropped without an event
      if (out_disc_valid && out_drop_row >= out_disc_lo && out_drop_row < out_disc_hi) begin
        out_lane_late[lane] = 1'b0;
      end
    end
  end

  // side information at the head of the next track, zero past the last track
  reg [META_W-1:0] out_head_meta;
  integer meta_track;

  always @(*) begin
    out_head_meta = {META_W{1'b0}};
    for (meta_track = 0; meta_track < NT; meta_track = meta_track + 1) begin
      if (out_next_idx == meta_track[IDX_W-1:0]) begin
        out_head_meta = seg_head_meta[meta_track*META_W+:META_W];
      end
    end
  end

  // issue of one beat per cycle, a segment only with room for all its beats
  wire out_credit_ok = out_credits >= CREDITS_SEG;
  wire out_sending = out_mode == MODE_SEND;
  wire out_start = out_sending && !out_cur_busy && out_next_any && out_credit_ok &&
      !out_abort_req && !out_cut_detect;
  wire out_cont = out_sending && out_cur_busy;
  wire out_issue = out_start || out_cont;
  wire out_abort = out_sending && !out_cur_busy && out_abort_req && out_next_any;
  wire out_row_end = out_sending && !out_cur_busy && (!out_next_any || out_abort_req);
  wire [IDX_W-1:0] out_issue_idx = out_start ? out_next_idx : out_cur_idx;
  wire [BEAT_W-1:0] out_issue_beat = out_start ? BEAT_FIRST : out_cur_beat;
  wire out_issue_fill = out_start ? !out_send_mask[out_next_idx] : out_cur_fill;
  wire [META_W-1:0] out_issue_meta = out_start ? out_head_meta : out_cur_meta;
  wire [LANE_W-1:0] out_issue_lane = out_idx_lane[out_issue_idx];
  wire [SLOT_W-1:0] out_issue_slot = out_idx_slot[out_issue_idx];
  wire out_issue_last = out_issue_beat == BEAT_LAST;
  wire out_issue_pop = out_issue && out_issue_last && !out_issue_fill;
  wire [IDX_W:0] out_first = first_set(out_remain);

  // side information of the beat, with the row counted from the track's base
  wire [NT_PAD*ROW_W-1:0] out_base_pad = {{((NT_PAD - NT) * ROW_W) {1'b0}}, out_base};
  // The row is formed from the next track before the start is known, so the
  // subtraction stays off the path through the row decisions into the start.
  wire [ROW_W-1:0] out_next_base = out_base_pad[out_next_idx*ROW_W+:ROW_W];
  wire [ROW_W-1:0] out_next_user_row = out_row - out_next_base;
  wire [ROW_W-1:0] out_issue_row = out_start ? out_next_user_row : out_cur_row;
  reg [TUSER_W-1:0] out_issue_user;

  always @(*) begin
    out_issue_user = {TUSER_W{1'b0}};
    out_issue_user[TU_TRACK_LSB+:GTRK_W] = out_issue_idx;
    out_issue_user[TU_ROW_LSB+:ROW_W] = out_issue_row;
    out_issue_user[TU_BEAT_LSB+:BEAT_W] = out_issue_beat;
    out_issue_user[TU_OVERFLOW] = out_row_ovf;
    if (out_issue_fill) begin
      out_issue_user[TU_ERASE_LSB+:QUARTERS] = {QUARTERS{1'b1}};
      out_issue_user[TU_PARITY_LSB+:PAR_W] = PAR_NONE;
      out_issue_user[TU_TIMEOUT] = 1'b1;
    end else begin
      out_issue_user[TU_ERASE_LSB+:QUARTERS] = out_issue_meta[META_ERASE_LSB+:QUARTERS];
      out_issue_user[TU_PARITY_LSB+:PAR_W] = out_issue_meta[META_PARITY_LSB+:PAR_W];
      out_issue_user[TU_SYNC] = out_issue_meta[META_SYNC];
      out_issue_user[TU_RESYNC] = out_issue_meta[META_RESYNC];
      out_issue_user[TU_UNSYNC] = out_issue_meta[META_UNSYNC];
    end
  end

  // row scheduling, a cut takes the row being sent and a discard the next one
  wire [ROW_W-1:0] out_row_next = out_row + 1'b1;
  wire [ROW_W-1:0] out_next_row_inc = out_next_row + 1'b1;
  wire [ROW_W-1:0] out_next_row_new = out_do_discard ? out_next_row_inc : out_next_row;
  wire             out_disc_now = out_do_discard || out_abort;
  wire [ROW_W-1:0] out_disc_row = out_abort ? out_row : out_next_row;
  wire [ROW_W-1:0] out_disc_row_next = out_disc_row + 1'b1;

  reg  [ROW_W-1:0] out_next_row_d;

  always @(*) begin
    if (out_do_latch) begin
      out_next_row_d = out_row_next;
    end else if (out_do_idle) begin
      out_next_row_d = {ROW_W{1'b0}};
    end else if (out_do_discard) begin
      out_next_row_d = out_next_row_inc;
    end else begin
      out_next_row_d = out_next_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mode <= MODE_EVAL;
      out_row <= {ROW_W{1'b0}};
      out_next_row <= {ROW_W{1'b0}};
      out_pass_found <= 1'b0;
      out_pass_row <= {ROW_W{1'b0}};
      out_settle <= 2'd0;
      out_member <= {NT{1'b0}};
      out_base <= {(NT * ROW_W) {1'b0}};
      out_rebase <= {NT{1'b0}};
      out_take_s1 <= {NT{1'b0}};
      out_take_behind_s1 <= 1'b0;
      out_old_left <= {(NT * SEG_COUNT_W) {1'b0}};
      out_mid_left <= {(NT * SEG_COUNT_W) {1'b0}};
      out_behind_old <= {NT{1'b0}};
      out_in_pass <= {NT{1'b0}};
      out_send_mask <= {NT_PAD{1'b0}};
      out_remain <= {NT_PAD{1'b0}};
      out_hold <= {NT{1'b0}};
      out_row_ovf <= 1'b0;
      out_ovf_pend <= 1'b0;
      out_abort_req <= 1'b0;
      out_disc_valid <= 1'b0;
      out_disc_lo <= {ROW_W{1'b0}};
      out_disc_hi <= {ROW_W{1'b0}};
      out_next_idx <= {IDX_W{1'b0}};
      out_next_any <= 1'b0;
    end else begin
      // status settles after every pop and row change
      if (out_do_drop || out_disc_now || out_do_idle || out_do_latch || out_row_end ||
          out_issue_pop || (|out_rebase_take)) begin
        out_settle <= SETTLE_CYCLES;
      end else if (!out_settled) begin
        out_settle <= out_settle - 1'b1;
      end

      // A disabled track stays a member until the next row starts. A track
      // that is enabled but inactive has ended its sector and is owed nothing.
      out_member <= out_do_latch ? out_live :
          (out_member & ~(out_st_enable & ~out_st_active)) | out_live;
      {out_next_any, out_next_idx} <= out_first;
      out_rebase <= out_do_idle ? out_idle_due : (out_rebase_want & ~out_rebase_take &
          ~(out_st_enable & ~out_st_active & ~out_old_any & ~out_mid_any)) | out_mid_shift;
      out_old_left <= out_old_next;
      out_mid_left <= out_mid_next;
      out_take_s1 <= out_rebase_take;
      out_take_behind_s1 <= |(out_rebase_take & out_behind_old);
      out_behind_old <= out_do_idle ? out_idle_due :
          (out_behind_old & ~out_rebase_take) | (out_join & (out_old_keep | out_in_pass)) |
          out_mid_shift;
      out_in_pass <= out_do_idle ? {NT{1'b0}} :
          out_in_pass | ({NT{out_do_latch}} & (out_send | out_fill));
      for (track = 0; track < NT; track = track + 1) begin
        if (out_do_idle) begin
          out_base[track*ROW_W+:ROW_W] <= {ROW_W{1'b0}};
        end else if (out_take_s1[track]) begin
          out_base[track*ROW_W+:ROW_W] <= out_take_base;
        end
      end

      if (out_do_latch) begin
        out_send_mask <= pad_tracks(out_send);
        out_remain <= pad_tracks(out_send | out_fill);
        out_row_ovf <= out_ovf_pend;
        out_ovf_pend <= 1'b0;
        out_mode <= MODE_PRIME;
      end else if (out_mode == MODE_PRIME) begin
        out_mode <= MODE_SEND;
      end else if (out_row_end) begin
        out_remain <= {NT_PAD{1'b0}};
      end else if (out_start) begin
        out_remain[out_next_idx] <= 1'b0;
      end

      for (track = 0; track < NT; track = track + 1) begin
        if (out_do_latch) begin
          out_hold[track] <= out_send[track];
        end else if (out_row_end || (out_issue_pop && out_issue_idx == track[IDX_W-1:0])) begin
          out_hold[track] <= 1'b0;
        end
      end

      // a full ring holds the unread rest of the stuck row, so the rest is cut
      if (out_cut_detect) begin
        out_abort_req <= 1'b1;
      end else if (out_row_end) begin
        out_abort_req <= 1'b0;
      end

      out_next_row <= out_next_row_d;

      // Rows started before any found track joined the pass hold flywheeled
      // tracks only. The first found track takes the next row as the pass's
      // first row, so that those rows never make its segments late.
      if (out_do_idle) begin
        out_pass_found <= |out_found_join;
        out_pass_row   <= {ROW_W{1'b0}};
      end else if (!out_pass_found && (|out_found_join)) begin
        out_pass_found <= 1'b1;
        out_pass_row   <= out_next_row_d;
      end

      if (out_row_end) begin
        out_mode <= MODE_EVAL;
        out_row  <= out_next_row_new;
      end else if (out_do_idle) begin
        out_row <= {ROW_W{1'b0}};
      end else if (out_do_discard && out_mode == MODE_EVAL) begin
        out_row <= out_next_row_inc;
      end

      // discarded rows and the flag of the next row sent
      if (out_disc_now) begin
        out_ovf_pend <= 1'b1;
        if (out_disc_valid && out_disc_row == out_disc_hi) begin
          out_disc_hi <= out_disc_row_next;
        end else if (out_disc_valid && out_disc_row_next == out_disc_lo) begin
          out_disc_lo <= out_disc_row;
        end else begin
          out_disc_lo <= out_disc_row;
          out_disc_hi <= out_disc_row_next;
          out_disc_valid <= 1'b1;
        end
      end else if (out_do_idle) begin
        out_disc_valid <= 1'b0;
      end
    end
  end

  // current segment and credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cur_idx  <= {IDX_W{1'b0}};
      out_cur_beat <= BEAT_FIRST;
      out_cur_busy <= 1'b0;
      out_cur_fill <= 1'b0;
      out_cur_meta <= {META_W{1'b0}};
      out_cur_row  <= {ROW_W{1'b0}};
      out_credits  <= CREDITS_FULL;
    end else begin
      if (out_start) begin
        out_cur_idx  <= out_next_idx;
        out_cur_fill <= out_issue_fill;
        out_cur_meta <= out_issue_meta;
        out_cur_row  <= out_issue_row;
        out_cur_beat <= out_issue_beat + 1'b1;
        out_cur_busy <= 1'b1;
      end else if (out_cont) begin
        out_cur_beat <= out_cur_beat + 1'b1;
        out_cur_busy <= !out_issue_last;
      end
      out_credits <= out_credits - {{(CREDIT_W - 1) {1'b0}}, out_issue} +
          {{(CREDIT_W - 1) {1'b0}}, out_credit_back};
    end
  end

  // A lane pops one segment per cycle, so a drop waits while the lane pops the
  // segment that has just been read.
  reg [NL-1:0] out_lane_issue_pop;
  reg [NL-1:0] out_lane_drop_go;

  always @(*) begin
    for (pop_lane = 0; pop_lane < NL; pop_lane = pop_lane + 1) begin
      out_lane_issue_pop[pop_lane] = out_issue_pop && out_issue_lane == pop_lane[LANE_W-1:0];
      out_lane_drop_go[pop_lane] = out_do_drop && out_lane_drop[pop_lane] &&
          !out_lane_issue_pop[pop_lane];
    end
  end

  // lane requests, pops and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_req <= {NL{1'b0}};
      seg_rd_track <= {(NL * SLOT_W) {1'b0}};
      seg_rd_beat <= {(NL * BEAT_W) {1'b0}};
      seg_pop <= {NL{1'b0}};
      seg_pop_track <= {(NL * SLOT_W) {1'b0}};
      out_overflow <= 1'b0;
    end else begin
      out_overflow <= out_disc_now;
      for (t = 0; t < NL; t = t + 1) begin
        seg_rd_req[t] <= out_issue && !out_issue_fill && out_issue_lane == t[LANE_W-1:0];
        seg_rd_track[t*SLOT_W+:SLOT_W] <= out_issue_slot;
        seg_rd_beat[t*BEAT_W+:BEAT_W] <= out_issue_beat;
        if (out_lane_issue_pop[t]) begin
          seg_pop[t] <= 1'b1;
          seg_pop_track[t*SLOT_W+:SLOT_W] <= out_issue_slot;
        end else begin
          seg_pop[t] <= out_lane_drop_go[t];
          seg_pop_track[t*SLOT_W+:SLOT_W] <= out_lane_drop_slot[t*SLOT_W+:SLOT_W];
        end
      end
    end
  end

  // event queues per track
  integer queue_track;
  integer queue_lane;
  integer queue_slot;
  integer event_track;
  integer event_lane;
  integer event_slot;
  reg [SLOT_W-1:0] out_event_slot;
  reg [NT*LATE_Q_W-1:0] out_late_q;
  reg [NT*OVF_Q_W-1:0] out_ovf_q;
  reg [NT-1:0] out_late_add;
  reg [NT-1:0] out_ovf_add;
  reg [NT-1:0] out_late_send;
  reg [NT-1:0] out_ovf_send;

  always @(*) begin
    for (queue_lane = 0; queue_lane < NL; queue_lane = queue_lane + 1) begin
      for (queue_slot = 0; queue_slot < TPL; queue_slot = queue_slot + 1) begin
        queue_track = queue_lane * TPL + queue_slot;
        out_late_add[queue_track] = out_lane_drop_go[queue_lane] && out_lane_late[queue_lane] &&
            out_lane_drop_slot[queue_lane*SLOT_W+:SLOT_W] == queue_slot[SLOT_W-1:0];
        out_ovf_add[queue_track] = (out_do_discard || out_cut_detect) &&
            out_lane_full[queue_lane] &&
            out_lane_full_slot[queue_lane*SLOT_W+:SLOT_W] == queue_slot[SLOT_W-1:0];
        out_late_send[queue_track] = out_event_slot == queue_slot[SLOT_W-1:0] &&
            out_late_q[queue_track*LATE_Q_W+:LATE_Q_W] != {LATE_Q_W{1'b0}};
        out_ovf_send[queue_track] = out_event_slot == queue_slot[SLOT_W-1:0] &&
            out_ovf_q[queue_track*OVF_Q_W+:OVF_Q_W] != {OVF_Q_W{1'b0}};
      end
    end
  end

  // A lane's counters merge two events of one code that reach them within a
  // frame, so each track sends at most one of each code in its own turn.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event_slot <= {SLOT_W{1'b0}};
      out_late_q <= {(NT * LATE_Q_W) {1'b0}};
      out_ovf_q <= {(NT * OVF_Q_W) {1'b0}};
      out_event <= {(NL * EVT_W) {1'b0}};
      out_event_track <= {(NL * SLOT_W) {1'b0}};
    end else begin
      out_event_slot <= out_event_slot + 1'b1;
      for (event_track = 0; event_track < NT; event_track = event_track + 1) begin
        out_late_q[event_track*LATE_Q_W+:LATE_Q_W] <= out_late_q[event_track*LATE_Q_W+:LATE_Q_W] +
            {{(LATE_Q_W - 1) {1'b0}}, out_late_add[event_track]} -
            {{(LATE_Q_W - 1) {1'b0}}, out_late_send[event_track]};
        out_ovf_q[event_track*OVF_Q_W+:OVF_Q_W] <= out_ovf_q[event_track*OVF_Q_W+:OVF_Q_W] +
            {{(OVF_Q_W - 1) {1'b0}}, out_ovf_add[event_track]} -
            {{(OVF_Q_W - 1) {1'b0}}, out_ovf_send[event_track]};
      end
      for (event_lane = 0; event_lane < NL; event_lane = event_lane + 1) begin
        out_event[event_lane*EVT_W+:EVT_W] <= {EVT_W{1'b0}};
        out_event_track[event_lane*SLOT_W+:SLOT_W] <= out_event_slot;
        for (event_slot = 0; event_slot < TPL; event_slot = event_slot + 1) begin
          if (out_event_slot == event_slot[SLOT_W-1:0]) begin
            out_event[event_lane*EVT_W+EVT_LATE_DROP] <= out_late_send[event_lane*TPL+event_slot];
            out_event[event_lane*EVT_W+EVT_OVERFLOW]  <= out_ovf_send[event_lane*TPL+event_slot];
          end
        end
      end
    end
  end

  // read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_p1 <= 1'b0;
      out_valid_p2 <= 1'b0;
      out_valid_p3 <= 1'b0;
      out_lane_p1  <= {LANE_W{1'b0}};
      out_lane_p2  <= {LANE_W{1'b0}};
      out_lane_p3  <= {LANE_W{1'b0}};
      out_fill_p1  <= 1'b0;
      out_fill_p2  <= 1'b0;
      out_fill_p3  <= 1'b0;
      out_user_p1  <= {TUSER_W{1'b0}};
      out_user_p2  <= {TUSER_W{1'b0}};
      out_user_p3  <= {TUSER_W{1'b0}};
    end else begin
      out_valid_p1 <= out_issue;
      out_valid_p2 <= out_valid_p1;
      out_valid_p3 <= out_valid_p2;
      out_lane_p1  <= out_issue_lane;
      out_lane_p2  <= out_lane_p1;
      out_lane_p3  <= out_lane_p2;
      out_fill_p1  <= out_issue_fill;
      out_fill_p2  <= out_fill_p1;
      out_fill_p3  <= out_fill_p2;
      out_user_p1  <= out_issue_user;
      out_user_p2  <= out_user_p1;
      out_user_p3  <= out_user_p2;
    end
  end

  // read data of the lane, zero for a lane that is not built
  reg [AXIS_W-1:0] out_lane_data_p3;
  integer data_lane;

  always @(*) begin
    out_lane_data_p3 = {AXIS_W{1'b0}};
    for (data_lane = 0; data_lane < NL; data_lane = data_lane + 1) begin
      if (out_lane_p3 == data_lane[LANE_W-1:0]) begin
        out_lane_data_p3 = seg_rd_data[data_lane*AXIS_W+:AXIS_W];
      end
    end
  end

  wire [AXIS_W-1:0] out_data_p3 = out_fill_p3 ? {AXIS_W{1'b0}} : out_lane_data_p3;

  rft_out_stream #(
      .DEPTH(FIFO_DEPTH)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .out_wr_valid(out_valid_p3),
      .out_wr_data(out_data_p3),
      .out_wr_user(out_user_p3),
      .out_wr_last(out_user_p3[TU_BEAT_LSB+:BEAT_W] == BEAT_LAST),
      .out_credit(out_credit_back),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

endmodule

// Framing track state: the next state of one track for one decision, with
// the codeword word and the events it produces. Stage 3 of rft_frm calls it
// once per cycle for the track in that slot, so every test on the track's
// position has been prepared one stage earlier.
module rft_frm_track (
    state,
    dec_valid,
    dec_bit,
    dec_flags,
    track_enable,
    track_arm,
    qual_on,
    fresh_next,
    slip,
    pre,
    match,
    sync_end,
    train_none,
    cw_none,
    train_last,
    in_win,
    in_widest,
    win_last,
    early,
    mark_row,
    on_time,
    los_hit,
    mark_last,
    row_last,
    grp_wrap,
    mark_due,
    next_state,
    out_valid,
    out_flags,
    out_bitpos,
    out_row,
    out_parity,
    out_event,
    in_train
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_frm.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ST_W-1:0] state;
  input wire dec_valid;
  input wire dec_bit;
  input wire [FLAG_W-1:0] dec_flags;
  input wire track_enable;
  input wire track_arm;
  input wire qual_on;
  input wire [LEN_W-1:0] fresh_next;
  input wire slip;
  input wire pre;
  input wire match;

  // position tests of stage 2
  input wire sync_end;
  input wire train_none;
  input wire cw_none;
  input wire train_last;
  input wire in_win;
  input wire in_widest;
  input wire win_last;
  input wire early;
  input wire [ROW_W-1:0] mark_row;
  input wire on_time;
  input wire los_hit;
  input wire mark_last;
  input wire row_last;
  input wire grp_wrap;
  input wire mark_due;

  output reg [ST_W-1:0] next_state;
  output reg out_valid;
  output reg [FLAG_W-1:0] out_flags;
  output reg [CW_BIT_W-1:0] out_bitpos;
  output reg [ROW_W-1:0] out_row;
  output reg [PAR_W-1:0] out_parity;
  output reg [EVT_W-1:0] out_event;
  output reg in_train;

  reg [MODE_W-1:0] mode;
  reg found;
  reg los;
  reg resync_next;
  reg resync_cur;
  reg closed;
  reg parity;
  reg [FLAG_W-1:0] carry;
  reg [ROW_W-1:0] row;
  reg [CW_BIT_W-1:0] bitpos;
  reg [CNT_FIELD_W-1:0] cnt;
  reg [M_W-1:0] grp;
  reg [MISS_W-1:0] miss;
  reg has_pos;
  reg find;
  reg parity_sum;
  reg [TRAIN_LFSR_W-1:0] lfsr;

  always @(*) begin
    mode = state[F_MODE+:MODE_W];
    found = state[F_FOUND];
    los = state[F_LOS];
    resync_next = state[F_RESYNC_NEXT];
    resync_cur = state[F_RESYNC_CUR];
    closed = state[F_CLOSED];
    parity = state[F_PARITY];
    carry = state[F_CARRY+:FLAG_W];
    row = state[F_ROW+:ROW_W];
    bitpos = state[F_BITPOS+:CW_BIT_W];
    cnt = state[F_CNT+:CNT_FIELD_W];
    grp = state[F_GRP+:M_W];
    miss = state[F_MISS+:MISS_W];
    lfsr = state[F_LFSR+:TRAIN_LFSR_W];
    in_train = 1'b0;
    has_pos = mode == MODE_TRAIN || mode == MODE_DATA || mode == MODE_MARK;
    find = 1'b0;
    parity_sum = parity ^ dec_bit;

    next_state = state;
    out_valid = 1'b0;
    out_flags = {FLAG_W{1'b0}};
    out_bitpos = {CW_BIT_W{1'b0}};
    out_row = {ROW_W{1'b0}};
    out_parity = PAR_NONE;
    out_event = {EVT_W{1'b0}};

    if (!track_enable || track_arm) begin
      // disable and arming reset the track, the arm slot's decision is dropped
      mode = track_enable ? MODE_SEARCH : MODE_IDLE;
      found = 1'b0;
      los = 1'b0;
      resync_next = 1'b0;
      resync_cur = 1'b0;
      closed = 1'b0;
      parity = 1'b0;
      carry = {FLAG_W{1'b0}};
      row = {ROW_W{1'b0}};
      bitpos = {CW_BIT_W{1'b0}};
      cnt = {CNT_FIELD_W{1'b0}};
      grp = {M_W{1'b0}};
      miss = {MISS_W{1'b0}};
      next_state[F_FRESH+:LEN_W] = {LEN_W{1'b0}};
      next_state[F_PRE_WAIT] = track_enable & qual_on;
    end else if (mode == MODE_TAIL) begin
      // tail counts slots, with or without decisions
      if (cnt == TAIL_LAST) begin
        mode = MODE_IDLE;
        cnt  = {CNT_FIELD_W{1'b0}};
      end else begin
        cnt = cnt + 1'b1;
      end
    end else if (dec_valid && mode != MODE_IDLE) begin
      next_state[F_FRESH+:LEN_W] = fresh_next;

      // slip drops the position found so far
      if (slip && has_pos) begin
        found = 1'b0;
      end

      case (mode)
        MODE_SEARCH: begin
          cnt = cnt + 1'b1;
          if (pre) begin
            // the count restarts at the last preamble bit
            cnt = PRE_END_POS[CNT_FIELD_W-1:0];
            next_state[F_PRE_WAIT] = 1'b0;
          end else if (match || sync_end) begin
            out_event[EVT_SYNC_FOUND] = match;
            out_event[EVT_SYNC_MISS] = !match;
            found = match;
            los = 1'b0;
            resync_next = 1'b0;
            closed = 1'b0;
            carry = {FLAG_W{1'b0}};
            row = {ROW_W{1'b0}};
            bitpos = {CW_BIT_W{1'b0}};
            cnt = {CNT_FIELD_W{1'b0}};
            grp = {M_W{1'b0}};
            miss = {MISS_W{1'b0}};
            lfsr = TRAIN_LFSR_SEED;
            if (!train_none) begin
              mode = MODE_TRAIN;
            end else if (cw_none) begin
              mode = MODE_TAIL;
            end else begin
              mode = MODE_DATA;
            end
          end
        end

        MODE_TRAIN: begin
          in_train = 1'b1;
          lfsr = {lfsr[TRAIN_LFSR_W-2:0], lfsr[TRAIN_LFSR_W-1] ^ lfsr[TRAIN_LFSR_W-2]};
          carry = carry | dec_flags;
          if (train_last) begin
            cnt  = {CNT_FIELD_W{1'b0}};
            mode = cw_none ? MODE_TAIL : MODE_DATA;
          end else begin
            cnt = cnt + 1'b1;
          end
        end

        default: begin
          // resync window, at most one decision per mark
          if (!in_widest) begin
            closed = 1'b0;
          end
          find = in_win && !closed && match;

          if (find) begin
            out_event[EVT_RESYNC_FOUND] = 1'b1;
            if (!state[F_FOUND] || !on_time) begin
              resync_next = 1'b1;
            end
            found = 1'b1;
            los = 1'b0;
            miss = {MISS_W{1'b0}};
            closed = 1'b1;
            carry = carry | dec_flags;
            if (early) begin
              row = mark_row;
            end
            mode = MODE_DATA;
            bitpos = {CW_BIT_W{1'b0}};
            cnt = {CNT_FIELD_W{1'b0}};
            grp = {M_W{1'b0}};
          end else begin
            if (in_win && !closed && win_last) begin
              out_event[EVT_RESYNC_MISS] = 1'b1;
              closed = 1'b1;
              if (miss != {MISS_W{1'b1}}) begin
                miss = miss + 1'b1;
              end
              if (los_hit) begin
                out_event[EVT_LOSS_OF_SYNC] = 1'b1;
                los = 1'b1;
                found = 1'b0;
              end
            end

            if (mode == MODE_MARK) begin
              carry = carry | dec_flags;
              if (mark_last) begin
                mode = MODE_DATA;
                cnt  = {CNT_FIELD_W{1'b0}};
              end else begin
                cnt = cnt + 1'b1;
              end
            end else begin
              // codeword bit
              if (bitpos == {CW_BIT_W{1'b0}}) begin
                resync_cur  = resync_next;
                resync_next = 1'b0;
                parity_sum  = dec_bit;
              end
              out_valid = 1'b1;
              out_flags = dec_flags | carry;
              out_bitpos = bitpos;
              out_row = row;
              carry = {FLAG_W{1'b0}};
              parity = parity_sum;

              if (bitpos == BIT_LAST) begin
                if (found) begin
                  out_parity = parity_sum ? PAR_FAIL : PAR_OK;
                  out_event[EVT_PARITY_FAIL] = parity_sum;
                end
                row = row + 1'b1;
                bitpos = {CW_BIT_W{1'b0}};
                grp = grp_wrap ? {M_W{1'b0}} : grp + 1'b1;
                if (row_last) begin
                  mode = MODE_TAIL;
                  cnt  = {CNT_FIELD_W{1'b0}};
                end else if (mark_due) begin
                  mode = MODE_MARK;
                  cnt  = {CNT_FIELD_W{1'b0}};
                end
              end else begin
                bitpos = bitpos + 1'b1;
              end
            end
          end
        end
      endcase
    end

    next_state[F_MODE+:MODE_W] = mode;
    next_state[F_FOUND] = found;
    next_state[F_LOS] = los;
    next_state[F_RESYNC_NEXT] = resync_next;
    next_state[F_RESYNC_CUR] = resync_cur;
    next_state[F_CLOSED] = closed;
    next_state[F_PARITY] = parity;
    next_state[F_CARRY+:FLAG_W] = carry;
    next_state[F_ROW+:ROW_W] = row;
    next_state[F_BITPOS+:CW_BIT_W] = bitpos;
    next_state[F_CNT+:CNT_FIELD_W] = cnt;
    next_state[F_GRP+:M_W] = grp;
    next_state[F_MISS+:MISS_W] = miss;
    next_state[F_LFSR+:TRAIN_LFSR_W] = lfsr;
  end

endmodule

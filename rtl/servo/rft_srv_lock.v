// LOCK step of a frame visit: the placement of a new burst, the kind and
// number of a stripe for the frame sums, the frame close with its verdict
// and the run of bad frames, and at a good close the pitch update and the
// LPOS bit. A frame is good when each position was placed once and no
// placement, stripe or burst end marked it bad, so a burst of the wrong size
// marks the frame bad when it ends.
module rft_srv_lock (
    lock_active,
    lock_stripe,
    lock_pend,
    lock_join,
    lock_start,
    lock_burst_end,
    lock_open_after,
    lock_reverse,
    lock_size,
    lock_size_up,
    lock_extra,
    lock_short,
    lock_stray,
    lock_place,
    lock_late,
    lock_seen,
    lock_valid,
    lock_position,
    lock_bad,
    lock_run,
    lock_loss_count,
    lock_pitch,
    lock_pitch_sum,
    lock_lpos_sum,
    lock_lpos_thr,
    lock_sum_enable,
    lock_sum_kind,
    lock_sum_number,
    lock_close,
    lock_good,
    lock_loss,
    lock_clear,
    lock_first_load,
    lock_seen_next,
    lock_valid_next,
    lock_position_next,
    lock_bad_next,
    lock_run_next,
    lock_pitch_load,
    lock_pitch_next,
    lock_lpos_bit,
    lock_lpos_erased
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = SRV_ACC_W;
  localparam integer PKW = SRV_PITCH_W - 1;
  localparam integer LCW = SRV_SHIFT_W;
  localparam integer LTW = SRV_LPOS_THR_W;
  localparam integer SIZE_W = 3;
  localparam integer PROD_W = PKW + LTW;

  localparam [SIZE_W-1:0] SIZE_ONE = 3'd1;
  localparam [SIZE_W-1:0] SIZE_FIVE = 3'd5;
  localparam [SIZE_W-1:0] SIZE_FOUR = 3'd4;
  localparam [LCW-1:0] RUN_MAX = {LCW{1'b1}};
  localparam [LCW-1:0] RUN_ONE = 4'd1;

  input wire lock_active;
  input wire lock_stripe;
  input wire lock_pend;
  input wire lock_join;
  input wire lock_start;
  input wire lock_burst_end;
  input wire lock_open_after;
  input wire lock_reverse;
  input wire [SIZE_W-1:0] lock_size;
  input wire [SIZE_W-1:0] lock_size_up;
  input wire lock_extra;
  input wire lock_short;
  input wire lock_stray;
  input wire [1:0] lock_place;
  input wire lock_late;
  input wire [3:0] lock_seen;
  input wire lock_valid;
  input wire [1:0] lock_position;
  input wire lock_bad;
  input wire [LCW-1:0] lock_run;
  input wire [LCW-1:0] lock_loss_count;
  input wire [PKW-1:0] lock_pitch;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] lock_pitch_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AW-1:0] lock_lpos_sum;
  input wire [LTW-1:0] lock_lpos_thr;
  output wire lock_sum_enable;
  output wire [1:0] lock_sum_kind;
  output wire [SIZE_W-1:0] lock_sum_number;
  output wire lock_close;
  output wire lock_good;
  output wire lock_loss;
  output wire lock_clear;
  output wire lock_first_load;
  output reg [3:0] lock_seen_next;
  output reg lock_valid_next;
  output reg [1:0] lock_position_next;
  output wire lock_bad_next;
  output reg [LCW-1:0] lock_run_next;
  output wire lock_pitch_load;
  output wire [PKW-1:0] lock_pitch_next;
  output wire lock_lpos_bit;
  output wire lock_lpos_erased;

  // Burst size of a position: five for A and B, four for C and D
  function [SIZE_W-1:0] nominal_size;
    /* verilator lint_off UNUSEDSIGNAL */
    input [1:0] burst_kind;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      nominal_size = burst_kind[1] ? SIZE_FOUR : SIZE_FIVE;
    end
  endfunction

  // stripe number of a joining stripe, and of the first stripe at placement
  wire [1:0] kind = lock_position ^ {2{lock_reverse}};
  wire [SIZE_W-1:0] nominal = nominal_size(kind);
  wire beyond = lock_size_up > nominal;
  wire [SIZE_W-1:0] number = lock_reverse ? nominal - lock_size_up + SIZE_ONE : lock_size_up;
  wire [1:0] place_kind = lock_place ^ {2{lock_reverse}};
  wire [SIZE_W-1:0] place_number = lock_reverse ? nominal_size(place_kind) : SIZE_ONE;

  // placement, joining stripe and burst end
  wire place_now = lock_active && lock_pend;
  wire place_ok = place_now && !lock_stray && !lock_seen[lock_place];
  wire join_valid = lock_active && lock_join && lock_valid;
  wire end_valid = lock_active && lock_burst_end && lock_valid;
  wire end_good = lock_size == nominal && !lock_extra;

  // weights of the stripe in the frame sums
  wire sum_enable = place_ok || (join_valid && !beyond);
  wire [1:0] sum_kind = place_now ? place_kind : kind;
  wire [SIZE_W-1:0] sum_number = place_now ? place_number : number;

  assign lock_sum_enable = sum_enable;
  assign lock_sum_kind   = sum_kind;
  assign lock_sum_number = sum_number;

  // frame verdict and close
  wire bad_now = lock_bad || (place_now && !place_ok) ||
      (join_valid && (beyond || lock_short)) || (end_valid && !end_good);
  assign lock_close = lock_active && ((end_valid && lock_position == 2'd3) ||
      (!lock_stripe && !lock_pend && !lock_open_after && lock_late));
  assign lock_good = lock_seen == 4'hF && !bad_now;
  assign lock_bad_next = bad_now && !lock_close;

  wire [LCW-1:0] run_up = (lock_run == RUN_MAX) ? RUN_MAX : lock_run + RUN_ONE;
  wire [LCW-1:0] loss_limit = (lock_loss_count == {LCW{1'b0}}) ? RUN_ONE : lock_loss_count;
  assign lock_loss = lock_close && !lock_good && run_up >= loss_limit;

  // A frame's sums start from zero at its first stripe, and a loss leaves
  // them zero for the close word.
  assign lock_clear = lock_active && (lock_seen == 4'h0 || lock_loss);
  assign lock_first_load = place_ok && lock_place == 2'd0;

  always @* begin
    lock_seen_next = lock_seen;
    lock_valid_next = lock_valid;
    lock_position_next = lock_position;
    lock_run_next = lock_run;
    if (place_now) begin
      lock_valid_next = place_ok;
      lock_position_next = lock_place;
      if (!lock_stray) lock_seen_next[lock_place] = 1'b1;
    end
    if (lock_start) lock_valid_next = 1'b0;
    if (lock_close) begin
      lock_seen_next  = 4'h0;
      lock_valid_next = 1'b0;
      lock_run_next   = lock_good ? {LCW{1'b0}} : run_up;
    end
  end

  // pitch tracked from stripes 1 and 5 of A and B: P + ((I - P) >>> 1) is
  // the floor of the mean of P and I
  wire [PKW-1:0] pitch_mean = lock_pitch_sum[AW-1:3];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PKW:0] pitch_sum = {1'b0, pitch_mean} + {1'b0, lock_pitch};
  /* verilator lint_on UNUSEDSIGNAL */
  assign lock_pitch_load = lock_close && lock_good;
  assign lock_pitch_next = pitch_sum[PKW:1];

  // LPOS bit, against the pitch before the close updates it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] lpos_prod = lock_pitch * lock_lpos_thr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PKW-1:0] lpos_limit = lpos_prod[PROD_W-1:LTW];
  wire [AW-1:0] lpos_mag = lock_lpos_sum[AW-1] ? -lock_lpos_sum : lock_lpos_sum;
  wire lpos_weak = lpos_mag < {{(AW - PKW) {1'b0}}, lpos_limit};
  wire lpos_one = !lock_lpos_sum[AW-1] && lock_lpos_sum != {AW{1'b0}};

  assign lock_lpos_bit = lock_close && lock_good && lpos_one;
  assign lock_lpos_erased = lock_close && (!lock_good || lpos_weak);

endmodule

// SEARCH step of a frame visit: the interval history that sets the pitch,
// and the match of the closed bursts against the 5-5-4-4 pattern. The match
// counts how many bursts at the end of the sequence fit the start of the
// pattern, as a string search does, and keeps the first stripe of the run's
// first and second burst and one key time: stripe 1 of C forward, or in
// reverse the last stripe of the second burst. On a match the group gives
// the frame period T.
module rft_srv_search (
    search_active,
    search_stripe,
    search_have,
    search_burst_end,
    search_reverse,
    search_size,
    search_extra,
    search_interval,
    search_history,
    search_count,
    search_match,
    search_start,
    search_key,
    search_last,
    search_enter,
    search_push,
    search_count_next,
    search_match_next,
    search_second_load,
    search_start_load,
    search_start_move,
    search_key_load,
    search_period,
    search_pitch_load,
    search_pitch
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TW = SRV_STRIPE_W;
  localparam integer PKW = SRV_PITCH_W - 1;
  localparam integer HIST_W = SRV_HIST_W;
  localparam integer HIST_KEPT = SRV_HIST_LEN - 1;
  localparam integer HIST_SHIFT = SRV_STRIPE_FRAC - 3;
  localparam integer HCOUNT_W = 4;
  localparam integer SIZE_W = 3;

  localparam [HCOUNT_W-1:0] HIST_FULL = SRV_HIST_LEN[HCOUNT_W-1:0];
  localparam [SIZE_W-1:0] SIZE_FIVE = 3'd5;
  localparam [SIZE_W-1:0] SIZE_FOUR = 3'd4;

  input wire search_active;
  input wire search_stripe;
  input wire search_have;
  input wire search_burst_end;
  input wire search_reverse;
  input wire [SIZE_W-1:0] search_size;
  input wire search_extra;
  input wire [HIST_W-1:0] search_interval;
  input wire [HIST_KEPT*HIST_W-1:0] search_history;
  input wire [HCOUNT_W-1:0] search_count;
  input wire [1:0] search_match;
  input wire [TW-1:0] search_start;
  input wire [TW-1:0] search_key;
  input wire [TW-1:0] search_last;
  output wire search_enter;
  output wire search_push;
  output wire [HCOUNT_W-1:0] search_count_next;
  output wire [1:0] search_match_next;
  output wire search_second_load;
  output wire search_start_load;
  output wire search_start_move;
  output wire search_key_load;
  output wire [TW-1:0] search_period;
  output wire search_pitch_load;
  output wire [PKW-1:0] search_pitch;

  // Unsigned minimum of two history entries
  function [HIST_W-1:0] hist_min;
    input [HIST_W-1:0] a;
    input [HIST_W-1:0] b;
    begin
      hist_min = (b < a) ? b : a;
    end
  endfunction

  // closing burst against the pattern
  // The pattern is X X Y Y, 5 5 4 4 forward and 4 4 5 5 in reverse, and a
  // burst with an extra stripe fits neither.
  wire burst_x = !search_extra && search_size == (search_reverse ? SIZE_FOUR : SIZE_FIVE);
  wire burst_y = !search_extra && search_size == (search_reverse ? SIZE_FIVE : SIZE_FOUR);
  wire match_hit = search_match == 2'd3 && burst_y;
  reg [1:0] run_next;

  always @* begin
    case (search_match)
      2'd0: run_next = burst_x ? 2'd1 : 2'd0;
      2'd1: run_next = burst_x ? 2'd2 : 2'd0;
      2'd2: run_next = burst_y ? 2'd3 : burst_x ? 2'd2 : 2'd0;
      default: run_next = burst_x ? 2'd1 : 2'd0;
    endcase
  end

  // times kept for the match: the run's first burst starts anew, or moves
  // on to its second burst when X X X keeps a run of two
  wire start_new = run_next == 2'd1;
  wire start_move = search_match == 2'd2 && run_next == 2'd2;
  wire second_new = run_next == 2'd2;
  wire key_new = search_reverse ? run_next == 2'd2 : run_next == 2'd3;

  assign search_enter = search_active && search_burst_end && match_hit;

  // The stripe that ends the matched group is not an interval of SEARCH.
  assign search_push  = search_active && search_stripe && search_have && !search_enter;

  // history: smallest of the seven kept intervals and the new one
  wire [HIST_W-1:0] min_01 = hist_min(search_history[0+:HIST_W], search_history[HIST_W+:HIST_W]);
  wire [HIST_W-1:0] min_23 = hist_min(
      search_history[2*HIST_W+:HIST_W], search_history[3*HIST_W+:HIST_W]
  );
  wire [HIST_W-1:0] min_45 = hist_min(
      search_history[4*HIST_W+:HIST_W], search_history[5*HIST_W+:HIST_W]
  );
  wire [HIST_W-1:0] min_6n = hist_min(search_history[6*HIST_W+:HIST_W], search_interval);
  wire [HIST_W-1:0] min_03 = hist_min(min_01, min_23);
  wire [HIST_W-1:0] min_4n = hist_min(min_45, min_6n);
  wire [HIST_W-1:0] min_all = hist_min(min_03, min_4n);
  wire [HCOUNT_W-1:0] count_up = (search_count == HIST_FULL) ? HIST_FULL : search_count + 4'd1;

  assign search_count_next = search_push ? count_up : search_count;
  assign search_pitch_load = search_push && count_up == HIST_FULL;
  assign search_pitch = {min_all, {HIST_SHIFT{1'b0}}};

  // half the frame period of the group, from stripe 1 of A and C
  // The doubled period is taken modulo the stamp, so the top bit drops out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW-1:0] half_period = search_reverse ? search_last - search_key : search_key - search_start;
  /* verilator lint_on UNUSEDSIGNAL */
  assign search_period = {half_period[TW-2:0], 1'b0};

  assign search_match_next = search_burst_end ? run_next : search_match;
  assign search_second_load = search_active && search_burst_end && second_new;
  assign search_start_load = search_active && search_burst_end && start_new;
  assign search_start_move = search_active && search_burst_end && start_move;
  assign search_key_load = search_active && search_burst_end && key_new;

endmodule

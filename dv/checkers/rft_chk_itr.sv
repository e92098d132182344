// Invariants of the timing recovery, bound into rft_itr
module rft_chk_itr #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic clk,
    input logic rst_n,

    // unit ports
    input logic [ 1:0] agc_track,
    input logic        itr_valid,
    input logic [ 1:0] itr_track,
    input logic [ 9:0] itr_sample,
    input logic [ 3:0] itr_flags,
    input logic [15:0] itr_event,
    input logic [ 1:0] itr_event_track,

    // stage 1 and the NCO ring
    input logic        itr_valid_s1,
    input logic        itr_enable_s1,
    input logic [23:0] itr_period_s1,
    input logic        itr_run_r1,
    input logic [23:0] itr_acc_r1,
    input logic        itr_go_r2,
    input logic [26:0] itr_q1_s2,
    input logic [26:0] itr_q2_s2,
    input logic [ 2:0] itr_cur_s2_vec,
    input logic [ 1:0] itr_prev_s2_vec,
    input logic        itr_go_r3,
    input logic        itr_backlog_r3,
    input logic        itr_late_r3,
    input logic        itr_cur_r3,
    input logic        itr_lost_r3,
    input logic        itr_send_s3,
    input logic        itr_backlog_s3,
    input logic        itr_drop_s3,

    // timing loop
    input logic                          itr_loop_en_s1,
    input logic                          itr_restart_s1,
    input logic                          itr_err_on_s1,
    input logic                          itr_err_frozen_s1,
    input logic                          itr_hold_s1,
    input logic [                  23:0] itr_period_use_s1,
    input logic [                  20:0] itr_loop_p_s1,
    input logic                          itr_loop_slip_s3,
    input logic                          itr_act_r2,
    input logic                          itr_win_on_r2,
    input logic                          itr_frozen_r2,
    input logic [                  15:0] itr_drift_r2,
    input logic [                  23:0] itr_sum_r2,
    input logic [                  23:0] itr_half_r2,
    input logic [TRACKS_PER_LANE*24-1:0] itr_freq_state
);

  localparam int LATENCY = 8;
  localparam int EVT_SLIP = 4;
  localparam int FLAG_SLIP = 2;
  localparam int FRAC = 21;
  localparam logic [23:0] PERIOD_MIN = 24'h2028F6;
  localparam logic [23:0] PERIOD_MAX = 24'hA00000;
  localparam logic [15:0] EVT_SLIP_BIT = 16'(1) << EVT_SLIP;

  // cycles since reset, so that $past never reaches into reset
  int unsigned cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= 0;
    else if (cycles < LATENCY + 1) cycles <= cycles + 1;
  end
  wire history_ok = cycles > LATENCY;

  // strobe bookkeeping of one frame: what was owed and what happened to it
  wire [2:0] owed = 3'(itr_backlog_r3) + 3'(itr_late_r3) + 3'(itr_cur_r3) + 3'(itr_lost_r3);
  wire [2:0] kept = 3'(itr_send_s3) + 3'(itr_backlog_s3);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // output words
  a_out_from_enabled_word :
  assert property (history_ok && itr_valid |-> $past(itr_valid_s1 && itr_enable_s1, LATENCY - 1))
  else $error("itr word without a valid word of an enabled track two frames earlier");

  a_out_track :
  assert property (history_ok |-> itr_track == $past(agc_track, LATENCY))
  else $error("itr_track is not the slot of the input word two frames earlier");

  a_out_slot_range :
  assert property (itr_valid |-> int'(itr_track) < TRACKS_PER_LANE)
  else $error("itr word in a slot without a track");

  a_out_idle_zero :
  assert property (!itr_valid |-> itr_sample == '0 && itr_flags == '0)
  else $error("itr word with valid low carries data");

  // events
  a_event_only_slip :
  assert property ((itr_event & ~EVT_SLIP_BIT) == '0)
  else $error("itr raised an event other than EVT_SLIP");

  a_event_track :
  assert property (itr_event_track == itr_track)
  else $error("itr_event_track differs from the slot");

  a_event_flags_word :
  assert property (itr_event[EVT_SLIP] && itr_valid |-> itr_flags[FLAG_SLIP])
  else $error("word of a dropping frame without FLAG_SLIP");

  // the register block only passes legal periods
  a_period_legal :
  assert property (itr_valid_s1 && itr_enable_s1 |->
      itr_period_s1 >= PERIOD_MIN && itr_period_s1 <= PERIOD_MAX)
  else $error("TRK_BIT_PERIOD outside the legal range");

  // NCO: the next strobe stays within 0 to 7 samples of the history, which
  // also shows that the fourth candidate of a frame is never due
  a_acc_range :
  assert property (itr_run_r1 |-> itr_acc_r1[23:FRAC] != 3'b111)
  else $error("NCO accumulator out of range");

  // with a legal period at most one strobe of each kind is due, and only
  // the first can lie beyond the history
  a_one_current :
  assert property (itr_go_r2 |-> $onehot0(itr_cur_s2_vec))
  else $error("two current-interval strobes in one frame");

  a_one_late :
  assert property (itr_go_r2 |-> $onehot0(itr_prev_s2_vec))
  else $error("two late strobes in one frame");

  a_second_not_lost :
  assert property (itr_go_r2 |-> $signed(itr_q1_s2) >= -(27'sd2 <<< FRAC))
  else $error("second strobe of a frame lies beyond the history");

  a_third_current :
  assert property (itr_go_r2 |-> $signed(itr_q2_s2) >= -(27'sd1 <<< FRAC))
  else $error("third strobe of a frame lies before the current interval");

  // every owed strobe is sent, kept as the backlog or dropped, and a slip is
  // reported exactly when one is dropped
  a_backlog_only_with_word :
  assert property (itr_go_r3 && itr_backlog_s3 |-> itr_send_s3)
  else $error("backlog kept in a frame that sends nothing");

  a_backlog_current_only :
  assert property (itr_go_r3 && itr_backlog_s3 |-> itr_cur_r3)
  else $error("backlog holds a strobe that is not in the current interval");

  a_slip_exact :
  assert property (itr_go_r3 |-> itr_drop_s3 == (owed > kept))
  else $error("slip reported %0d, owed %0d, sent or kept %0d", itr_drop_s3, owed, kept);

  a_slip_no_frame :
  assert property (!itr_go_r3 |-> !itr_drop_s3 && itr_backlog_s3 == itr_backlog_r3)
  else $error("strobe state changed in a frame without a word");

  a_slip_event :
  assert property (history_ok && $past(
      itr_go_r3 && (itr_drop_s3 || itr_loop_slip_s3), LATENCY - 3
  ) |-> itr_event[EVT_SLIP])
  else $error("dropped strobe or loop slip without EVT_SLIP");

  a_event_has_drop :
  assert property (history_ok && itr_event[EVT_SLIP] |-> $past(
      itr_go_r3 && (itr_drop_s3 || itr_loop_slip_s3), LATENCY - 3
  ))
  else $error("EVT_SLIP without a dropped strobe or a loop slip");

  // timing loop: the period of a frame stays legal, and the proportional
  // term acts only on a taken, unfrozen error
  a_loop_period_legal :
  assert property (itr_valid_s1 && itr_enable_s1 |->
      itr_period_use_s1 >= PERIOD_MIN && itr_period_use_s1 <= PERIOD_MAX)
  else $error("loop period %h outside the legal range", itr_period_use_s1);

  a_loop_p_source :
  assert property (itr_loop_p_s1 != '0 |-> itr_valid_s1 && itr_enable_s1 && itr_loop_en_s1 &&
      !itr_restart_s1 && itr_err_on_s1 && !itr_err_frozen_s1 && !itr_hold_s1)
  else $error("proportional term without a taken, unfrozen error");

  a_loop_slip_in_frame :
  assert property (itr_loop_slip_s3 |-> itr_go_r3)
  else $error("loop slip in a frame without a word");

  // a hold slip needs a frozen error and half a bit of drift, a window slip
  // half a bit of correction
  a_loop_slip_cause :
  assert property (itr_loop_slip_s3 |-> $past(
      itr_act_r2 && ((itr_frozen_r2 && itr_drift_r2[15]) || (itr_win_on_r2 && (
      (!itr_sum_r2[23] && itr_sum_r2 >= itr_half_r2) ||
      (itr_sum_r2[23] && $signed(
          itr_sum_r2
      ) <= -$signed(
          {1'b0, itr_half_r2}
      )))))
  ))
  else $error("loop slip without its cause");

  for (genvar track = 0; track < TRACKS_PER_LANE; track++) begin : g_freq_state
    a_freq_state_legal :
    assert property (itr_freq_state[track*24+:24] == '0 ||
        (itr_freq_state[track*24+:24] >= PERIOD_MIN && itr_freq_state[track*24+:24] <= PERIOD_MAX))
    else $error("loop period of track %0d outside the legal range", track);
  end

  // cover points
  c_skip :
  cover property (itr_go_r3 && !itr_send_s3);
  c_stuff :
  cover property (itr_go_r3 && itr_late_r3 && itr_cur_r3 && !itr_backlog_r3);
  c_backlog_sent :
  cover property (itr_go_r3 && itr_backlog_r3 && !itr_late_r3 && !itr_cur_r3);
  c_backlog_full_slip :
  cover property (itr_go_r3 && itr_backlog_r3 && itr_late_r3);
  c_lost :
  cover property (itr_go_r3 && itr_lost_r3);
  c_invalid_word :
  cover property (!itr_valid_s1 && itr_enable_s1);
  c_loop_window_slip :
  cover property (itr_loop_slip_s3 && !$past(itr_frozen_r2));
  c_loop_hold_slip :
  cover property (itr_loop_slip_s3 && $past(itr_frozen_r2));
  c_loop_period_min :
  cover property (itr_valid_s1 && itr_loop_en_s1 && itr_period_use_s1 == PERIOD_MIN);
  c_loop_period_max :
  cover property (itr_valid_s1 && itr_loop_en_s1 && itr_period_use_s1 == PERIOD_MAX);

endmodule

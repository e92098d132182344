// Strobe timing of the timing recovery: per-track NCO, seven-sample history,
// backlog and carried flags. All of it lives in rings of four registers, so a
// track's state passes the update logic once per frame. Stage 1 restarts the
// track and adds the phase adjustment and the loop's proportional term,
// stage 2 finds the strobes due in the frame and shifts or clears the
// history, and stage 3 picks the one interpolant the frame sends and keeps a
// stuff as the backlog.
module rft_itr_nco (
    clk,
    rst_n,
    itr_valid_s1,
    itr_enable_s1,
    itr_load_s1,
    itr_sample_s1,
    itr_flags_s1,
    itr_period_s1,
    itr_start_s1,
    itr_adjust_s1,
    itr_err_p_s1,
    itr_loop_on_s1,
    itr_restart_s1,
    itr_loop_slip_s3,
    itr_req_s4,
    itr_mu_s4,
    itr_flags_s4,
    itr_slip_s4,
    itr_taps_s3
);

  `include "rft_defs.vh"

  localparam integer MU_W = 12;
  localparam integer LOOP_P_W = PERIOD_FRAC;
  localparam integer HIST_LEN = 7;
  localparam integer HIST_W = HIST_LEN * X_W;
  localparam integer HFLAG_W = HIST_LEN * FLAG_W;
  localparam integer TAP_W = (HIST_LEN - 1) * X_W;
  localparam integer TFLAG_W = (HIST_LEN - 1) * FLAG_W;

  // time in units of 2^-PERIOD_FRAC samples
  localparam integer ACC_W = PERIOD_W;
  localparam integer ACC_INT_W = ACC_W - PERIOD_FRAC;
  localparam integer TIME_W = ACC_W + 2;
  localparam integer Q_W = ACC_W + 3;
  localparam integer Q_INT_W = Q_W - PERIOD_FRAC;
  localparam integer START_SHIFT = PERIOD_FRAC - PHASE_W;
  localparam integer MU_LSB = PERIOD_FRAC - MU_W;
  localparam integer TIME_INT_W = TIME_W - 1 - PERIOD_FRAC;

  // integer parts of the time values
  localparam [ACC_INT_W:0] RESTART_INT = 3;
  localparam [TIME_INT_W-1:0] TIME_INT_MAX = 7;
  localparam [TIME_W-1:0] TIME_SAT = {1'b0, TIME_INT_MAX - 1'b1, {PERIOD_FRAC{1'b1}}};
  // Lower limit of a - 1, which is -3 samples (two's complement).
  localparam [TIME_INT_W:0] TIME_INT_MIN = 5'b11101;
  localparam [TIME_W-1:0] TIME_FLOOR = {TIME_INT_MIN, {PERIOD_FRAC{1'b0}}};
  localparam [Q_INT_W-1:0] INT_CURRENT = {Q_INT_W{1'b1}};
  localparam [Q_INT_W-1:0] INT_PREVIOUS = {{(Q_INT_W - 1) {1'b1}}, 1'b0};

  // position limits of a strobe
  function [TIME_W-1:0] clamp_time;
    input [TIME_W-1:0] sum;
    begin
      if (!sum[TIME_W-1] && sum[TIME_W-2:PERIOD_FRAC] >= TIME_INT_MAX) clamp_time = TIME_SAT;
      else if (sum[TIME_W-1] && $signed(sum) < $signed(TIME_FLOOR)) clamp_time = TIME_FLOOR;
      else clamp_time = sum;
    end
  endfunction

  input wire clk;
  input wire rst_n;

  // word in stage 1
  input wire itr_valid_s1;
  input wire itr_enable_s1;
  input wire itr_load_s1;
  input wire [X_W-1:0] itr_sample_s1;
  input wire [FLAG_W-1:0] itr_flags_s1;
  input wire [PERIOD_W-1:0] itr_period_s1;
  input wire [PHASE_W-1:0] itr_start_s1;
  input wire [ADJ_W-1:0] itr_adjust_s1;
  input wire [LOOP_P_W-1:0] itr_err_p_s1;
  input wire itr_loop_on_s1;
  output wire itr_restart_s1;
  input wire itr_loop_slip_s3;

  // interpolant request in stage 4
  output reg itr_req_s4;
  output reg [MU_W-1:0] itr_mu_s4;
  output reg [FLAG_W-1:0] itr_flags_s4;
  output reg itr_slip_s4;

  // taps of the interpolant, to the interpolator's stage 3
  output wire [TAP_W-1:0] itr_taps_s3;

  // ring stage 1
  reg  [   ACC_W-1:0] itr_acc_r1;
  reg                 itr_run_r1;
  reg                 itr_backlog_r1;
  reg  [    MU_W-1:0] itr_backlog_mu_r1;
  reg  [  FLAG_W-1:0] itr_carry_r1;
  reg  [  HIST_W-1:0] itr_hist_r1;
  reg  [ HFLAG_W-1:0] itr_hflags_r1;

  // ring stage 2
  reg  [  TIME_W-1:0] itr_pos_r2;
  reg                 itr_go_r2;
  reg                 itr_run_r2;
  reg                 itr_backlog_r2;
  reg  [    MU_W-1:0] itr_backlog_mu_r2;
  reg  [  FLAG_W-1:0] itr_carry_r2;
  reg  [  HIST_W-1:0] itr_hist_r2;
  reg  [ HFLAG_W-1:0] itr_hflags_r2;
  reg  [     X_W-1:0] itr_sample_r2;
  reg  [  FLAG_W-1:0] itr_sflags_r2;
  reg                 itr_clear_r2;
  reg  [PERIOD_W-1:0] itr_period_r2;
  reg  [PERIOD_W-1:0] itr_period3_r2;

  // ring stage 3
  reg  [   ACC_W-1:0] itr_acc_r3;
  reg                 itr_go_r3;
  reg                 itr_run_r3;
  reg                 itr_backlog_r3;
  reg  [    MU_W-1:0] itr_backlog_mu_r3;
  reg  [  FLAG_W-1:0] itr_carry_r3;
  reg  [  HIST_W-1:0] itr_hist_r3;
  reg  [ HFLAG_W-1:0] itr_hflags_r3;
  reg                 itr_lost_r3;
  reg                 itr_late_r3;
  reg  [    MU_W-1:0] itr_late_mu_r3;
  reg                 itr_cur_r3;
  reg  [    MU_W-1:0] itr_cur_mu_r3;

  // ring stage 4
  reg  [   ACC_W-1:0] itr_acc_r4;
  reg                 itr_run_r4;
  reg                 itr_backlog_r4;
  reg  [    MU_W-1:0] itr_backlog_mu_r4;
  reg  [  FLAG_W-1:0] itr_carry_r4;
  reg  [  HIST_W-1:0] itr_hist_r4;
  reg  [ HFLAG_W-1:0] itr_hflags_r4;

  // stage 1: restart, history, phase adjustment
  wire                itr_go_s1 = itr_valid_s1 & itr_enable_s1;
  assign itr_restart_s1 = itr_go_s1 & (~itr_run_r1 | itr_load_s1);
  wire itr_run_s1 = itr_enable_s1 & (itr_run_r1 | itr_valid_s1);

  // We work one sample below acc, so the integer part of a due strobe is -1
  // in the current interval and -2 in the previous one. After a restart the
  // first strobe lies 1 + START after the run's first sample, so its oldest
  // tap is the cleared history.

  // The restart and the loop's gate arrive late, so the three candidate
  // positions are summed and clamped first and selected last. A restart
  // never carries a proportional term.
  wire [TIME_W-1:0] itr_base_restart_s1 = {1'b0, RESTART_INT, itr_start_s1, {START_SHIFT{1'b0}}};
  wire [TIME_W-1:0] itr_base_run_s1 = {
    {2'b00, itr_acc_r1[ACC_W-1:PERIOD_FRAC]} - 1'b1, itr_acc_r1[PERIOD_FRAC-1:0]
  };

  wire [TIME_W-1:0] itr_adjust_ext_s1 = {
    {(TIME_W - ADJ_W) {itr_adjust_s1[ADJ_W-1]}}, itr_adjust_s1
  };
  wire [TIME_W-1:0] itr_err_p_ext_s1 = {
    {(TIME_W - LOOP_P_W) {itr_err_p_s1[LOOP_P_W-1]}}, itr_err_p_s1
  };
  wire [TIME_W-1:0] itr_sum_restart_s1 = itr_base_restart_s1 + itr_adjust_ext_s1;
  wire [TIME_W-1:0] itr_sum_run_s1 = itr_base_run_s1 + itr_adjust_ext_s1;
  wire [TIME_W-1:0] itr_sum_loop_s1 = itr_base_run_s1 + itr_adjust_ext_s1 + itr_err_p_ext_s1;
  wire [TIME_W-1:0] itr_pos_restart_s1 = clamp_time(itr_sum_restart_s1);
  wire [TIME_W-1:0] itr_pos_run_s1 = clamp_time(itr_sum_run_s1);
  wire [TIME_W-1:0] itr_pos_loop_s1 = clamp_time(itr_sum_loop_s1);
  wire [TIME_W-1:0] itr_pos_s1 = itr_restart_s1 ? itr_pos_restart_s1 :
      (itr_loop_on_s1 ? itr_pos_loop_s1 : itr_pos_run_s1);

  // Three periods, for the fourth candidate of a frame. Only its low bits
  // are kept, because that candidate is only taken when it is below T.
  wire [PERIOD_W-1:0] itr_period3_s1 = itr_period_s1 + {itr_period_s1[PERIOD_W-2:0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_go_r2 <= 1'b0;
      itr_run_r2 <= 1'b0;
      itr_backlog_r2 <= 1'b0;
      itr_carry_r2 <= {FLAG_W{1'b0}};
      itr_clear_r2 <= 1'b0;
    end else begin
      itr_go_r2 <= itr_go_s1;
      itr_clear_r2 <= itr_restart_s1;
      itr_run_r2 <= itr_run_s1;
      itr_backlog_r2 <= itr_backlog_r1 & ~itr_restart_s1;
      if (itr_restart_s1) itr_carry_r2 <= itr_flags_s1;
      else if (itr_go_s1) itr_carry_r2 <= itr_carry_r1 | itr_flags_s1;
      else itr_carry_r2 <= itr_carry_r1;
    end
  end

  always @(posedge clk) begin
    itr_pos_r2 <= itr_go_s1 ? itr_pos_s1 : {2'b00, itr_acc_r1};
    itr_backlog_mu_r2 <= itr_backlog_mu_r1;
    itr_period_r2 <= itr_period_s1;
    itr_period3_r2 <= itr_period3_s1;
    itr_hist_r2 <= itr_hist_r1;
    itr_hflags_r2 <= itr_hflags_r1;
    itr_sample_r2 <= itr_sample_s1;
    itr_sflags_r2 <= itr_flags_s1;
  end

  // The history shifts and clears in stage 2, from registered controls, so
  // that its wide muxes do not load the valid and restart decisions of
  // stage 1, which lie on the path into the position adder.

  // stage 2: strobes due in the frame
  wire [Q_W-1:0] itr_q0_s2 = {{(Q_W - TIME_W) {itr_pos_r2[TIME_W-1]}}, itr_pos_r2};
  wire [Q_W-1:0] itr_q1_s2 = itr_q0_s2 + {3'b000, itr_period_r2};
  wire [Q_W-1:0] itr_q2_s2 = itr_q0_s2 + {2'b00, itr_period_r2, 1'b0};
  wire [ACC_W-1:0] itr_q3_s2 = itr_q0_s2[ACC_W-1:0] + itr_period3_r2;

  wire itr_due0_s2 = itr_q0_s2[Q_W-1];
  wire itr_due1_s2 = itr_q1_s2[Q_W-1];
  wire itr_due2_s2 = itr_q2_s2[Q_W-1];

  wire itr_cur0_s2 = itr_q0_s2[Q_W-1:PERIOD_FRAC] == INT_CURRENT;
  wire itr_cur1_s2 = itr_q1_s2[Q_W-1:PERIOD_FRAC] == INT_CURRENT;
  wire itr_cur2_s2 = itr_q2_s2[Q_W-1:PERIOD_FRAC] == INT_CURRENT;
  wire itr_prev0_s2 = itr_q0_s2[Q_W-1:PERIOD_FRAC] == INT_PREVIOUS;
  wire itr_prev1_s2 = itr_q1_s2[Q_W-1:PERIOD_FRAC] == INT_PREVIOUS;

  // With a legal period only the first strobe can lie beyond the history, at
  // most the first two can be late, and at most one of each kind is due.
  wire itr_lost_s2 = itr_due0_s2 & ~itr_cur0_s2 & ~itr_prev0_s2;
  wire itr_late_s2 = itr_prev0_s2 | itr_prev1_s2;
  wire itr_cur_s2 = itr_cur0_s2 | itr_cur1_s2 | itr_cur2_s2;

  wire [MU_W-1:0] itr_mu0_s2 = itr_q0_s2[PERIOD_FRAC-1:MU_LSB];
  wire [MU_W-1:0] itr_mu1_s2 = itr_q1_s2[PERIOD_FRAC-1:MU_LSB];
  wire [MU_W-1:0] itr_mu2_s2 = itr_q2_s2[PERIOD_FRAC-1:MU_LSB];

  wire [MU_W-1:0] itr_late_mu_s2 = itr_prev0_s2 ? itr_mu0_s2 : itr_mu1_s2;
  wire [MU_W-1:0] itr_cur_mu_s2 = itr_cur0_s2 ? itr_mu0_s2 :
      (itr_cur1_s2 ? itr_mu1_s2 : itr_mu2_s2);

  // the first strobe that is not yet due
  wire [ACC_W-1:0] itr_next_s2 =
      itr_due2_s2 ? itr_q3_s2 :
      itr_due1_s2 ? itr_q2_s2[ACC_W-1:0] :
      itr_due0_s2 ? itr_q1_s2[ACC_W-1:0] : itr_q0_s2[ACC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_go_r3 <= 1'b0;
      itr_run_r3 <= 1'b0;
      itr_backlog_r3 <= 1'b0;
      itr_carry_r3 <= {FLAG_W{1'b0}};
      itr_lost_r3 <= 1'b0;
      itr_late_r3 <= 1'b0;
      itr_cur_r3 <= 1'b0;
    end else begin
      itr_go_r3 <= itr_go_r2;
      itr_run_r3 <= itr_run_r2;
      itr_backlog_r3 <= itr_backlog_r2;
      itr_carry_r3 <= itr_carry_r2;
      itr_lost_r3 <= itr_go_r2 & itr_lost_s2;
      itr_late_r3 <= itr_go_r2 & itr_late_s2;
      itr_cur_r3 <= itr_go_r2 & itr_cur_s2;
    end
  end

  always @(posedge clk) begin
    itr_acc_r3 <= itr_go_r2 ? itr_next_s2 : itr_pos_r2[ACC_W-1:0];
    itr_backlog_mu_r3 <= itr_backlog_mu_r2;
    if (itr_clear_r2) begin
      itr_hist_r3   <= {itr_sample_r2, {TAP_W{1'b0}}};
      itr_hflags_r3 <= {itr_sflags_r2, {TFLAG_W{1'b0}}};
    end else if (itr_go_r2) begin
      itr_hist_r3   <= {itr_sample_r2, itr_hist_r2[HIST_W-1:X_W]};
      itr_hflags_r3 <= {itr_sflags_r2, itr_hflags_r2[HFLAG_W-1:FLAG_W]};
    end else begin
      itr_hist_r3   <= itr_hist_r2;
      itr_hflags_r3 <= itr_hflags_r2;
    end
    itr_late_mu_r3 <= itr_late_mu_s2;
    itr_cur_mu_r3  <= itr_cur_mu_s2;
  end

  // stage 3: one interpolant per frame, in the order backlog, late, current
  wire itr_send_s3 = itr_go_r3 & (itr_backlog_r3 | itr_late_r3 | itr_cur_r3);
  wire itr_older_s3 = itr_backlog_r3 | itr_late_r3;
  wire [MU_W-1:0] itr_mu_s3 = itr_backlog_r3 ? itr_backlog_mu_r3 :
      (itr_late_r3 ? itr_late_mu_r3 : itr_cur_mu_r3);

  // a stuff waits one frame unless the backlog is already full
  wire itr_stuff_s3 = itr_cur_r3 & (itr_backlog_r3 | itr_late_r3);
  wire itr_drop_s3 = itr_lost_r3 | (itr_backlog_r3 & itr_late_r3);
  wire itr_slip_s3 = itr_drop_s3 | itr_loop_slip_s3;
  wire itr_backlog_s3 = itr_go_r3 ? itr_stuff_s3 : itr_backlog_r3;

  wire [FLAG_W-1:0] itr_slip_flag_s3 = {{(FLAG_W - 1) {1'b0}}, itr_slip_s3} << FLAG_SLIP;
  wire [FLAG_W-1:0] itr_carry_s3 = itr_carry_r3 | itr_slip_flag_s3;

  assign itr_taps_s3 = itr_older_s3 ? itr_hist_r3[TAP_W-1:0] : itr_hist_r3[HIST_W-1:X_W];

  wire [TFLAG_W-1:0] itr_tap_flags_s3 = itr_older_s3 ?
      itr_hflags_r3[TFLAG_W-1:0] : itr_hflags_r3[HFLAG_W-1:FLAG_W];

  reg [FLAG_W-1:0] itr_tap_or_s3;
  integer tap;
  always @* begin
    itr_tap_or_s3 = {FLAG_W{1'b0}};
    for (tap = 0; tap < HIST_LEN - 1; tap = tap + 1) begin
      itr_tap_or_s3 = itr_tap_or_s3 | itr_tap_flags_s3[tap*FLAG_W+:FLAG_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_run_r4 <= 1'b0;
      itr_backlog_r4 <= 1'b0;
      itr_carry_r4 <= {FLAG_W{1'b0}};
      itr_req_s4 <= 1'b0;
      itr_flags_s4 <= {FLAG_W{1'b0}};
      itr_slip_s4 <= 1'b0;
    end else begin
      itr_run_r4 <= itr_run_r3;
      itr_backlog_r4 <= itr_backlog_s3;
      itr_carry_r4 <= itr_send_s3 ? {FLAG_W{1'b0}} : itr_carry_s3;
      itr_req_s4 <= itr_send_s3;
      itr_flags_s4 <= itr_send_s3 ? (itr_tap_or_s3 | itr_carry_s3) : {FLAG_W{1'b0}};
      itr_slip_s4 <= itr_slip_s3;
    end
  end

  always @(posedge clk) begin
    itr_acc_r4 <= itr_acc_r3;
    itr_backlog_mu_r4 <= itr_stuff_s3 ? itr_cur_mu_r3 : itr_backlog_mu_r3;
    itr_hist_r4 <= itr_hist_r3;
    itr_hflags_r4 <= itr_hflags_r3;
    itr_mu_s4 <= itr_mu_s3;
  end

  // stage 4 closes the ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_run_r1 <= 1'b0;
      itr_backlog_r1 <= 1'b0;
      itr_carry_r1 <= {FLAG_W{1'b0}};
    end else begin
      itr_run_r1 <= itr_run_r4;
      itr_backlog_r1 <= itr_backlog_r4;
      itr_carry_r1 <= itr_carry_r4;
    end
  end

  always @(posedge clk) begin
    itr_acc_r1 <= itr_acc_r4;
    itr_backlog_mu_r1 <= itr_backlog_mu_r4;
    itr_hist_r1 <= itr_hist_r4;
    itr_hflags_r1 <= itr_hflags_r4;
  end

endmodule

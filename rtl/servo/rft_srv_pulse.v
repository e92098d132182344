// Servo pulses and stripes. Each filtered sample tests the one before it as
// an extremum and hands the parabola's fraction to the shared divider. The
// fraction comes back in the head's next visit, when the pulse time is formed
// and paired with the open stripe, so a stripe word leaves one visit after
// the sample that found its closing pulse. Each word carries the count of
// the head's sample before it, so a stripe word names that sample. Per-head
// state rides in rings, in which only the flags that qualify the data are
// reset.
module rft_srv_pulse (
    clk,
    rst_n,
    cond_head,
    cond_active,
    cond_count,
    cond_y_valid,
    cond_y,
    cond_thr,
    cond_d,
    cond_restart,
    srv_reverse,
    frm_state,
    frm_pitch_int,
    div_frac_valid,
    div_frac_f,
    pulse_div_head,
    pulse_div_active,
    pulse_frac_valid,
    pulse_frac_num,
    pulse_frac_den,
    pulse_head,
    pulse_active,
    pulse_now,
    pulse_stripe_valid,
    pulse_stripe_time
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST_CNT_W = 2;
  localparam integer STATE_W = 2;

  // y against the threshold of its own word
  localparam integer SIDE_W = 2;
  localparam integer SIDE_OVER = 1;
  localparam integer SIDE_UNDER = 0;
  localparam integer P_W = SRV_Y_W + 1;
  localparam integer Q_W = SRV_Y_W + 2;
  localparam integer NUM_W = SRV_Y_W;
  localparam integer DEN_W = SRV_Y_W + 1;
  localparam integer OFS_W = 11;
  localparam integer THREE_P_W = SRV_PITCH_INIT_W + 2;
  localparam integer LIMIT_W = THREE_P_W + SRV_PULSE_FRAC - 2;
  localparam [HIST_CNT_W-1:0] HIST_FULL = 2'd2;

  // In SEARCH a stripe may span 256 samples, whatever the pitch.
  localparam [LIMIT_W-1:0] SEARCH_SPAN = 19'd16384;

  input wire clk;
  input wire rst_n;
  input wire [SRV_HEAD_W-1:0] cond_head;
  input wire cond_active;
  input wire [SRV_COUNT_W-1:0] cond_count;
  input wire cond_y_valid;
  input wire [SRV_Y_W-1:0] cond_y;
  input wire [SRV_THR_W-1:0] cond_thr;
  input wire [SRV_D_W-1:0] cond_d;
  input wire cond_restart;
  input wire [SRV_HEADS-1:0] srv_reverse;
  input wire [SRV_HEADS*STATE_W-1:0] frm_state;
  input wire [SRV_HEADS*SRV_PITCH_INIT_W-1:0] frm_pitch_int;
  input wire div_frac_valid;
  input wire [SRV_FRAC_Q_W-1:0] div_frac_f;
  output reg [SRV_HEAD_W-1:0] pulse_div_head;
  output reg pulse_div_active;
  output reg pulse_frac_valid;
  output reg [NUM_W-1:0] pulse_frac_num;
  output reg [DEN_W-1:0] pulse_frac_den;
  output reg [SRV_HEAD_W-1:0] pulse_head;
  output reg pulse_active;
  output wire [SRV_COUNT_W-1:0] pulse_now;
  output reg pulse_stripe_valid;
  output wire [SRV_STRIPE_W-1:0] pulse_stripe_time;

  // history ring, read in stage 1
  reg [HIST_CNT_W-1:0] pulse_hist_s4;
  reg [SRV_Y_W-1:0] pulse_y1_s4;
  reg [SRV_Y_W-1:0] pulse_y2_s4;
  reg [SIDE_W-1:0] pulse_side_s4;

  // stage 1: extremum test on the previous filtered sample
  wire signed [P_W-1:0] pulse_y_w = $signed({cond_y[SRV_Y_W-1], cond_y});
  wire signed [P_W-1:0] pulse_y1_w = $signed({pulse_y1_s4[SRV_Y_W-1], pulse_y1_s4});
  wire signed [P_W-1:0] pulse_y2_w = $signed({pulse_y2_s4[SRV_Y_W-1], pulse_y2_s4});
  // Each filtered sample is held against the threshold of its own word, and
  // the result waits with it for the next sample.
  wire signed [P_W-1:0] pulse_thr_w = $signed({1'b0, cond_thr});
  wire signed [P_W-1:0] pulse_thr_neg_w = -pulse_thr_w;
  wire pulse_over_s0 = pulse_y_w > pulse_thr_w;
  wire pulse_under_s0 = pulse_y_w < pulse_thr_neg_w;

  wire pulse_test_s0 = cond_active && cond_y_valid && !cond_restart && (pulse_hist_s4 == HIST_FULL);
  wire pulse_max_s0 = pulse_side_s4[SIDE_OVER] && (pulse_y1_w > pulse_y2_w) && (pulse_y1_w >= pulse_y_w);
  wire pulse_min_s0 = pulse_side_s4[SIDE_UNDER] && (pulse_y1_w < pulse_y2_w) && (pulse_y1_w <= pulse_y_w);
  wire pulse_found_s0 = pulse_test_s0 && (pulse_max_s0 || pulse_min_s0);

  wire signed [P_W-1:0] pulse_p_s0 = pulse_y2_w - pulse_y_w;
  wire signed [Q_W-1:0] pulse_q_s0 = $signed(
      {pulse_y2_w[P_W-1], pulse_y2_w}
  ) + $signed(
      {pulse_y_w[P_W-1], pulse_y_w}
  ) - $signed(
      {pulse_y1_w, 1'b0}
  );
  // A window sum of eight samples stays within -2040 to 2040, so |p|
  // fits 12 bits and |q| 13 bits, and the top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_W-1:0] pulse_p_mag_s0 = pulse_p_s0[P_W-1] ? -pulse_p_s0 : pulse_p_s0;
  wire [Q_W-1:0] pulse_q_mag_s0 = pulse_q_s0[Q_W-1] ? -pulse_q_s0 : pulse_q_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pulse_dneg_s0 = pulse_p_s0[P_W-1] ^ pulse_q_s0[Q_W-1];

  // history update
  wire pulse_shift_s0 = cond_active && cond_y_valid;
  wire pulse_refill_s0 = cond_restart || (pulse_hist_s4 == {HIST_CNT_W{1'b0}});

  reg [HIST_CNT_W-1:0] pulse_hist_s1;
  reg [SRV_Y_W-1:0] pulse_y1_s1;
  reg [SRV_Y_W-1:0] pulse_y2_s1;
  reg [SIDE_W-1:0] pulse_side_s1;
  reg [HIST_CNT_W-1:0] pulse_hist_s2;
  reg [SRV_Y_W-1:0] pulse_y1_s2;
  reg [SRV_Y_W-1:0] pulse_y2_s2;
  reg [SIDE_W-1:0] pulse_side_s2;
  reg [HIST_CNT_W-1:0] pulse_hist_s3;
  reg [SRV_Y_W-1:0] pulse_y1_s3;
  reg [SRV_Y_W-1:0] pulse_y2_s3;
  reg [SIDE_W-1:0] pulse_side_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_hist_s1 <= {HIST_CNT_W{1'b0}};
      pulse_hist_s2 <= {HIST_CNT_W{1'b0}};
      pulse_hist_s3 <= {HIST_CNT_W{1'b0}};
      pulse_hist_s4 <= {HIST_CNT_W{1'b0}};
    end else begin
      if (!cond_active) pulse_hist_s1 <= {HIST_CNT_W{1'b0}};
      else if (pulse_shift_s0) pulse_hist_s1 <= pulse_refill_s0 ? 2'd1 : HIST_FULL;
      else pulse_hist_s1 <= pulse_hist_s4;
      pulse_hist_s2 <= pulse_hist_s1;
      pulse_hist_s3 <= pulse_hist_s2;
      pulse_hist_s4 <= pulse_hist_s3;
    end
  end

  // The samples and their sides are read only under a full history.
  always @(posedge clk) begin
    if (pulse_shift_s0) begin
      pulse_y1_s1   <= cond_y;
      pulse_y2_s1   <= pulse_y1_s4;
      pulse_side_s1 <= {pulse_over_s0, pulse_under_s0};
    end else begin
      pulse_y1_s1   <= pulse_y1_s4;
      pulse_y2_s1   <= pulse_y2_s4;
      pulse_side_s1 <= pulse_side_s4;
    end
    pulse_y1_s2   <= pulse_y1_s1;
    pulse_y2_s2   <= pulse_y2_s1;
    pulse_side_s2 <= pulse_side_s1;
    pulse_y1_s3   <= pulse_y1_s2;
    pulse_y2_s3   <= pulse_y2_s2;
    pulse_side_s3 <= pulse_side_s2;
    pulse_y1_s4   <= pulse_y1_s3;
    pulse_y2_s4   <= pulse_y2_s3;
    pulse_side_s4 <= pulse_side_s3;
  end

  // fraction request and the pulse waiting for it
  reg [SRV_COUNT_W-1:0] pulse_now_s1;
  reg [SRV_D_W-1:0] pulse_wait_d_s1;
  reg pulse_wait_max_s1;
  reg pulse_wait_dneg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_div_head   <= {SRV_HEAD_W{1'b0}};
      pulse_div_active <= 1'b0;
      pulse_frac_valid <= 1'b0;
    end else begin
      pulse_div_head   <= cond_head;
      pulse_div_active <= cond_active;
      pulse_frac_valid <= pulse_found_s0;
    end
  end

  // The count of an inactive word is cleared at the output.
  always @(posedge clk) begin
    pulse_frac_num <= pulse_p_mag_s0[NUM_W-1:0];
    pulse_frac_den <= pulse_q_mag_s0[DEN_W-1:0];
    pulse_now_s1 <= cond_count - 16'd1;
    pulse_wait_d_s1 <= cond_d;
    pulse_wait_max_s1 <= pulse_max_s0;
    pulse_wait_dneg_s1 <= pulse_dneg_s0;
  end

  // Waiting pulse ring, one visit long. The divider returns every fraction
  // in the next visit of its head, so its valid flag marks the waiting pulse.
  reg [SRV_D_W-1:0] pulse_wait_d_s2;
  reg pulse_wait_max_s2;
  reg pulse_wait_dneg_s2;
  reg [SRV_D_W-1:0] pulse_wait_d_s3;
  reg pulse_wait_max_s3;
  reg pulse_wait_dneg_s3;
  reg [SRV_D_W-1:0] pulse_wait_d_s4;
  reg pulse_wait_max_s4;
  reg pulse_wait_dneg_s4;
  reg [SRV_D_W-1:0] pulse_wait_d_s5;
  reg pulse_wait_max_s5;
  reg pulse_wait_dneg_s5;

  always @(posedge clk) begin
    pulse_wait_d_s2 <= pulse_wait_d_s1;
    pulse_wait_max_s2 <= pulse_wait_max_s1;
    pulse_wait_dneg_s2 <= pulse_wait_dneg_s1;
    pulse_wait_d_s3 <= pulse_wait_d_s2;
    pulse_wait_max_s3 <= pulse_wait_max_s2;
    pulse_wait_dneg_s3 <= pulse_wait_dneg_s2;
    pulse_wait_d_s4 <= pulse_wait_d_s3;
    pulse_wait_max_s4 <= pulse_wait_max_s3;
    pulse_wait_dneg_s4 <= pulse_wait_dneg_s3;
    pulse_wait_d_s5 <= pulse_wait_d_s4;
    pulse_wait_max_s5 <= pulse_wait_max_s4;
    pulse_wait_dneg_s5 <= pulse_wait_dneg_s4;
  end

  // stage 2: offset of the previous visit's pulse from its word's count
  wire [OFS_W-1:0] pulse_frac_ofs_s1 = {{(OFS_W - SRV_FRAC_Q_W) {1'b0}}, div_frac_f} << pulse_wait_d_s5;
  // The pulse's sample n_{k-1} is 2^D before n_k, the count this word
  // carries, and the moving sum's delay adds (2^D - 1) / 2.
  wire [OFS_W-1:0] pulse_delay_s1 = (11'd96 << pulse_wait_d_s5) - 11'd32;
  wire [OFS_W-1:0] pulse_ofs_s1 = (pulse_wait_dneg_s5 ? -pulse_frac_ofs_s1 : pulse_frac_ofs_s1) - pulse_delay_s1;
  wire pulse_time_valid_s1 = pulse_div_active && div_frac_valid;

  reg [SRV_HEAD_W-1:0] pulse_head_s2;
  reg pulse_active_s2;
  reg [SRV_COUNT_W-1:0] pulse_now_s2;
  reg pulse_time_valid_s2;
  reg pulse_time_max_s2;
  reg [OFS_W-1:0] pulse_ofs_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_head_s2 <= {SRV_HEAD_W{1'b0}};
      pulse_active_s2 <= 1'b0;
      pulse_time_valid_s2 <= 1'b0;
    end else begin
      pulse_head_s2 <= pulse_div_head;
      pulse_active_s2 <= pulse_div_active;
      pulse_time_valid_s2 <= pulse_time_valid_s1;
    end
  end

  always @(posedge clk) begin
    pulse_now_s2 <= pulse_now_s1;
    pulse_time_max_s2 <= pulse_wait_max_s5;
    pulse_ofs_s2 <= pulse_ofs_s1;
  end

  // The offset joins the count in the pairing stage, which has the time to
  // spare, so the register carries 11 bits instead of the time's 22.
  wire [SRV_PULSE_W-1:0] pulse_time_s2 = {pulse_now_s2, {SRV_PULSE_FRAC{1'b0}}} + {
    {(SRV_PULSE_W - OFS_W) {pulse_ofs_s2[OFS_W-1]}}, pulse_ofs_s2
  };

  // stage 3: stripe pairing. An entry holds the first pulse time while its
  // stripe is open, and the stripe time after a second pulse, which the
  // output reads from the ring two cycles later.
  reg pulse_open_s6;
  reg [SRV_STRIPE_W-1:0] pulse_held_s6;

  wire [SRV_PITCH_INIT_W-1:0] pulse_pitch_int_s2 = frm_pitch_int[pulse_head_s2*SRV_PITCH_INIT_W+:SRV_PITCH_INIT_W];
  wire [STATE_W-1:0] pulse_state_s2 = frm_state[pulse_head_s2*STATE_W+:STATE_W];
  // three quarters of the pitch in LOCK
  wire [THREE_P_W-1:0] pulse_three_p_s2 = {1'b0, pulse_pitch_int_s2, 1'b0} + {2'b00, pulse_pitch_int_s2};
  wire [LIMIT_W-1:0] pulse_limit_s2 = (pulse_state_s2 == SRV_ST_LOCK) ?
      {pulse_three_p_s2, {(SRV_PULSE_FRAC - 2) {1'b0}}} : SEARCH_SPAN;
  wire pulse_opener_s2 = pulse_time_max_s2 ^ srv_reverse[pulse_head_s2];
  wire [SRV_PULSE_W-1:0] pulse_t1_s2 = pulse_held_s6[SRV_PULSE_W-1:0];
  wire [SRV_PULSE_W-1:0] pulse_dt_s2 = pulse_time_s2 - pulse_t1_s2;
  wire pulse_dt_short_s2 = (pulse_dt_s2[SRV_PULSE_W-1:LIMIT_W] == {(SRV_PULSE_W - LIMIT_W) {1'b0}}) &&
      (pulse_dt_s2[LIMIT_W-1:0] <= pulse_limit_s2);
  wire pulse_close_s2 = pulse_active_s2 && pulse_time_valid_s2 && !pulse_opener_s2 && pulse_open_s6 && pulse_dt_short_s2;

  // stripe time, the mean of the two pulse times
  wire [SRV_STRIPE_W-1:0] pulse_stripe_s2 = {pulse_t1_s2, 1'b0} + {1'b0, pulse_dt_s2};

  reg pulse_open_next_s2;
  reg [SRV_STRIPE_W-1:0] pulse_held_next_s2;
  always @(*) begin
    pulse_open_next_s2 = pulse_open_s6;
    pulse_held_next_s2 = pulse_held_s6;
    if (!pulse_active_s2) begin
      pulse_open_next_s2 = 1'b0;
    end else if (pulse_time_valid_s2) begin
      pulse_open_next_s2 = pulse_opener_s2;
      pulse_held_next_s2 = pulse_opener_s2 ? {1'b0, pulse_time_s2} : pulse_stripe_s2;
    end
  end

  reg [SRV_HEAD_W-1:0] pulse_head_s3;
  reg pulse_active_s3;
  reg [SRV_COUNT_W-1:0] pulse_now_s3;
  reg pulse_close_s3;
  reg pulse_open_s3;
  reg [SRV_STRIPE_W-1:0] pulse_held_s3;
  reg pulse_open_s4;
  reg [SRV_STRIPE_W-1:0] pulse_held_s4;
  reg pulse_open_s5;
  reg [SRV_STRIPE_W-1:0] pulse_held_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_head_s3   <= {SRV_HEAD_W{1'b0}};
      pulse_active_s3 <= 1'b0;
      pulse_close_s3  <= 1'b0;
      pulse_open_s3   <= 1'b0;
      pulse_open_s4   <= 1'b0;
      pulse_open_s5   <= 1'b0;
      pulse_open_s6   <= 1'b0;
    end else begin
      pulse_head_s3   <= pulse_head_s2;
      pulse_active_s3 <= pulse_active_s2;
      pulse_close_s3  <= pulse_close_s2;
      pulse_open_s3   <= pulse_open_next_s2;
      pulse_open_s4   <= pulse_open_s3;
      pulse_open_s5   <= pulse_open_s4;
      pulse_open_s6   <= pulse_open_s5;
    end
  end

  // The held time is read only under the open flag or the stripe flag.
  always @(posedge clk) begin
    pulse_now_s3  <= pulse_now_s2;
    pulse_held_s3 <= pulse_held_next_s2;
    pulse_held_s4 <= pulse_held_s3;
    pulse_held_s5 <= pulse_held_s4;
    pulse_held_s6 <= pulse_held_s5;
  end

  // stage 4: output word
  reg [SRV_COUNT_W-1:0] pulse_now_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_head <= {SRV_HEAD_W{1'b0}};
      pulse_active <= 1'b0;
      pulse_stripe_valid <= 1'b0;
    end else begin
      pulse_head <= pulse_head_s3;
      pulse_active <= pulse_active_s3;
      pulse_stripe_valid <= pulse_close_s3;
    end
  end

  always @(posedge clk) begin
    pulse_now_s4 <= pulse_now_s3;
  end

  assign pulse_now = pulse_active ? pulse_now_s4 : {SRV_COUNT_W{1'b0}};
  assign pulse_stripe_time = pulse_stripe_valid ? pulse_held_s4 : {SRV_STRIPE_W{1'b0}};

endmodule

// Burst segmentation, pitch, frame sync, frame sums and smoothing length of
// the four servo heads. A head's state circles a four-stage ring, split into
// a control word with reset and a data word without, and the ring is the
// pipeline of its visit. Stage 0 restarts a head and forms the time
// differences and window tests of the visit (rft_srv_burst), stage 1 decides
// (rft_srv_search, rft_srv_lock) and writes the SEARCH fields, and stage 3
// adds the stripe into the frame sums and moves the frame timing and D on.
// rft_srv_close carries the close word to the ports and keeps the status.
// The data word passes stages 0 and 2 unchanged, which lets synthesis keep
// it in either polarity.
module rft_srv_frame (
    clk,
    rst_n,
    pulse_head,
    pulse_active,
    pulse_now,
    pulse_stripe_valid,
    pulse_stripe_time,
    srv_reverse,
    srv_pitch_init,
    srv_loss_count,
    srv_lpos_thr,
    frm_close,
    frm_close_head,
    frm_bad,
    frm_lock,
    frm_loss,
    frm_n1,
    frm_d1,
    frm_n2,
    frm_d2,
    frm_lpos_bit,
    frm_lpos_erased,
    frm_state,
    frm_d,
    frm_pitch,
    frm_pitch_int
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NH = SRV_HEADS;
  localparam integer HW = SRV_HEAD_W;
  localparam integer TW = SRV_STRIPE_W;
  localparam integer PW = SRV_PITCH_W;
  localparam integer PIW = SRV_PITCH_INIT_W;
  localparam integer PFRAC = SRV_STRIPE_FRAC;
  localparam integer PINT_W = SRV_PITCH_INIT_W;
  localparam integer AW = SRV_ACC_W;
  localparam integer CW = SRV_COUNT_W;
  localparam integer DW = SRV_D_W;
  localparam integer STW = 2;
  localparam integer LCW = SRV_SHIFT_W;
  localparam integer LTW = SRV_LPOS_THR_W;
  localparam integer HIST_W = SRV_HIST_W;
  localparam integer HIST_KEPT = SRV_HIST_LEN - 1;
  localparam integer HCOUNT_W = 4;
  localparam integer SIZE_W = 3;

  // P is set from PITCH_INIT << 7, from a 16-bit interval << 4 or as a mean
  // of P and S8 >> 3, so it stays below 2^20 and its top bit is not kept.
  localparam integer PKW = PW - 1;

  // D1, D2 and L are kept without their lowest bit: D1 and D2 take only
  // even weights, and L has the parity of S8.
  localparam integer HAW = AW - 1;

  // control word, with reset
  localparam integer C_ST = 0;
  localparam integer C_D = C_ST + STW;
  localparam integer C_HAVE = C_D + DW;
  localparam integer C_OPEN = C_HAVE + 1;
  localparam integer C_PEND = C_OPEN + 1;
  localparam integer C_EXTRA = C_PEND + 1;
  localparam integer C_SIZE = C_EXTRA + 1;
  localparam integer C_UNION = C_SIZE + SIZE_W;

  // control in LOCK: positions seen, the open burst's position, bad frame
  // and the run of bad frames
  localparam integer C_SEEN = C_UNION;
  localparam integer C_VALID = C_SEEN + 4;
  localparam integer C_POS = C_VALID + 1;
  localparam integer C_BAD = C_POS + 2;
  localparam integer C_RUN = C_BAD + 1;
  localparam integer CTL_W = C_RUN + LCW;

  // control in SEARCH: interval count and pattern run
  localparam integer C_COUNT = C_UNION;
  localparam integer C_MATCH = C_COUNT + HCOUNT_W;

  localparam integer CU_W = CTL_W - C_UNION;

  // data word, without reset. In LOCK, FIRST holds F0, the first stripe of
  // the position-0 burst, because a placement reads its burst's first stripe
  // from LAST.
  localparam integer D_P = 0;
  localparam integer D_LAST = D_P + PKW;
  localparam integer D_FIRST = D_LAST + TW;
  localparam integer D_UNION = D_FIRST + TW;

  // data in LOCK: frame timing and the six sums
  localparam integer D_T = D_UNION;
  localparam integer D_F = D_T + TW;
  localparam integer D_N1 = D_F + TW;
  localparam integer D_D1 = D_N1 + AW;
  localparam integer D_N2 = D_D1 + HAW;
  localparam integer D_D2 = D_N2 + AW;
  localparam integer D_L = D_D2 + HAW;
  localparam integer D_S8 = D_L + HAW;
  localparam integer DAT_W = D_S8 + AW;

  // data in SEARCH: the match times sit under T and F, which LOCK entry
  // writes from them, and the history and second start under the sums
  localparam integer D_KEY = D_T;
  localparam integer D_START = D_F;
  localparam integer D_HIST = D_N1;
  localparam integer D_SECOND = D_HIST + HIST_KEPT * HIST_W;

  localparam integer ACC_W = DAT_W - D_N1;

  localparam [SIZE_W-1:0] SIZE_MAX = {SIZE_W{1'b1}};
  localparam [SIZE_W-1:0] SIZE_ONE = 3'd1;
  localparam [DW-1:0] D_MAX = SRV_D_MAX[DW-1:0];
  localparam [DW-1:0] D_ONE = 2'd1;

  // smoothing length rule, on the integer pitch shifted by D
  localparam [PINT_W-1:0] D_RAISE = 13'd80;
  localparam [PINT_W-1:0] D_LOWER = 13'd32;
  localparam [PIW-1:0] D_INIT_1 = 13'd80;
  localparam [PIW-1:0] D_INIT_2 = 13'd160;
  localparam [PIW-1:0] D_INIT_3 = 13'd320;

  input wire clk;
  input wire rst_n;
  input wire [HW-1:0] pulse_head;
  input wire pulse_active;
  input wire [CW-1:0] pulse_now;
  input wire pulse_stripe_valid;
  input wire [TW-1:0] pulse_stripe_time;
  input wire [NH-1:0] srv_reverse;
  input wire [NH*PIW-1:0] srv_pitch_init;
  input wire [NH*LCW-1:0] srv_loss_count;
  input wire [NH*LTW-1:0] srv_lpos_thr;
  output wire frm_close;
  output wire [HW-1:0] frm_close_head;
  output wire frm_bad;
  output wire frm_lock;
  output wire frm_loss;
  output wire [AW-1:0] frm_n1;
  output wire [AW-1:0] frm_d1;
  output wire [AW-1:0] frm_n2;
  output wire [AW-1:0] frm_d2;
  output wire frm_lpos_bit;
  output wire frm_lpos_erased;
  output wire [NH*STW-1:0] frm_state;
  output wire [NH*DW-1:0] frm_d;
  output wire [NH*PW-1:0] frm_pitch;
  output wire [NH*PINT_W-1:0] frm_pitch_int;

  // One step of the smoothing length rule
  function [DW-1:0] d_step;
    input [DW-1:0] d;
    /* verilator lint_off UNUSEDSIGNAL */
    input [PKW-1:0] pitch;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [PINT_W-1:0] scaled;
    begin
      scaled = pitch[PKW-1:PFRAC] >> d;
      d_step = d;
      if (d < D_MAX && scaled >= D_RAISE) d_step = d + D_ONE;
      else if (d > 2'd0 && scaled < D_LOWER) d_step = d - D_ONE;
    end
  endfunction

  // ------------------------------------------------------------------ ring

  reg [CTL_W-1:0] ctl_s0;
  reg [CTL_W-1:0] ctl_s1;
  reg [CTL_W-1:0] ctl_s2;
  reg [CTL_W-1:0] ctl_s3;
  reg [CTL_W-1:0] ctl_next_s0;
  reg [CTL_W-1:0] ctl_next_s1;
  reg [CTL_W-1:0] ctl_next_s3;
  reg [DAT_W-1:0] dat_s0;
  reg [DAT_W-1:0] dat_s1;
  reg [DAT_W-1:0] dat_s2;
  reg [DAT_W-1:0] dat_s3;
  reg [DAT_W-1:0] dat_next_s1;
  reg [DAT_W-1:0] dat_next_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s0 <= {CTL_W{1'b0}};
      ctl_s1 <= {CTL_W{1'b0}};
      ctl_s2 <= {CTL_W{1'b0}};
      ctl_s3 <= {CTL_W{1'b0}};
    end else begin
      ctl_s1 <= ctl_next_s0;
      ctl_s2 <= ctl_next_s1;
      ctl_s3 <= ctl_s2;
      ctl_s0 <= ctl_next_s3;
    end
  end

  // Every data field is written before the control word lets it be read.
  always @(posedge clk) begin
    dat_s1 <= dat_s0;
    dat_s2 <= dat_next_s1;
    dat_s3 <= dat_s2;
    dat_s0 <= dat_next_s3;
  end

  // --------------------------------------------------------------- stage 0

  reg rev_s0;
  reg [PIW-1:0] pitch_init_s0;
  reg [LCW-1:0] loss_count_s0;
  reg [LTW-1:0] lpos_thr_s0;
  reg [DW-1:0] d_init_s0;
  integer h;

  // configuration of the visiting head
  always @* begin
    rev_s0 = 1'b0;
    pitch_init_s0 = {PIW{1'b0}};
    loss_count_s0 = {LCW{1'b0}};
    lpos_thr_s0 = {LTW{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      if (pulse_head == h[HW-1:0]) begin
        rev_s0 = srv_reverse[h];
        pitch_init_s0 = srv_pitch_init[h*PIW+:PIW];
        loss_count_s0 = srv_loss_count[h*LCW+:LCW];
        lpos_thr_s0 = srv_lpos_thr[h*LTW+:LTW];
      end
    end
    if (pitch_init_s0 < D_INIT_1) d_init_s0 = 2'd0;
    else if (pitch_init_s0 < D_INIT_2) d_init_s0 = 2'd1;
    else if (pitch_init_s0 < D_INIT_3) d_init_s0 = 2'd2;
    else d_init_s0 = 2'd3;
  end

  // A head that is not active holds its enable state, and its first active
  // visit starts SEARCH from it.
  wire restart_s0 = !pulse_active || ctl_s0[C_ST+:STW] == SRV_ST_OFF;

  always @* begin
    ctl_next_s0 = ctl_s0;
    if (restart_s0) begin
      ctl_next_s0 = {CTL_W{1'b0}};
      ctl_next_s0[C_ST+:STW] = pulse_active ? SRV_ST_SEARCH : SRV_ST_OFF;
      ctl_next_s0[C_D+:DW] = d_init_s0;
    end
  end

  // The sums of a closed frame stay in the word until the head's next visit,
  // so the close word reads them here.
  assign frm_n1 = dat_s0[D_N1+:AW];
  assign frm_d1 = {dat_s0[D_D1+:HAW], 1'b0};
  assign frm_n2 = dat_s0[D_N2+:AW];
  assign frm_d2 = {dat_s0[D_D2+:HAW], 1'b0};

  // time differences and their windows
  // The data word passes stage 0 unchanged, so the differences that stage 1
  // decides on are taken here from the same fields, and only their results
  // are registered. The offset selects on PEND before a restart clears it,
  // to keep the restart off the offset path. Its windows are read only in
  // LOCK, which a restart leaves.
  wire stripe_s0 = pulse_active && pulse_stripe_valid;
  wire [HIST_W-1:0] interval_s0;
  wire gap_s0;
  wire short_s0;
  wire timeout_s0;
  wire stray_s0;
  wire [1:0] place_s0;
  wire late_s0;

  rft_srv_burst u_burst (
      .burst_stripe(stripe_s0),
      .burst_pend(ctl_s0[C_PEND]),
      .burst_time(pulse_stripe_time),
      .burst_now(pulse_now),
      .burst_last(dat_s0[D_LAST+:TW]),
      .burst_pitch(dat_s0[D_P+:PKW]),
      .burst_period(dat_s0[D_T+:TW]),
      .burst_start(dat_s0[D_F+:TW]),
      .burst_interval(interval_s0),
      .burst_gap(gap_s0),
      .burst_short(short_s0),
      .burst_timeout(timeout_s0),
      .burst_stray(stray_s0),
      .burst_place(place_s0),
      .burst_late(late_s0)
  );

  reg [HW-1:0] head_s1;
  reg stripe_s1;
  reg rev_s1;
  reg restart_s1;
  reg [TW-1:0] time_s1;
  reg [HIST_W-1:0] interval_s1;
  reg gap_s1;
  reg short_s1;
  reg timeout_s1;
  reg stray_s1;
  reg [1:0] place_s1;
  reg late_s1;
  reg [LCW-1:0] loss_count_s1;
  reg [LTW-1:0] lpos_thr_s1;
  reg [PIW-1:0] pitch_init_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s1 <= {HW{1'b0}};
      stripe_s1 <= 1'b0;
      rev_s1 <= 1'b0;
      restart_s1 <= 1'b0;
    end else begin
      head_s1 <= pulse_head;
      stripe_s1 <= stripe_s0;
      rev_s1 <= rev_s0;
      restart_s1 <= restart_s0;
    end
  end

  always @(posedge clk) begin
    time_s1 <= pulse_stripe_time;
    interval_s1 <= interval_s0;
    gap_s1 <= gap_s0;
    short_s1 <= short_s0;
    timeout_s1 <= timeout_s0;
    stray_s1 <= stray_s0;
    place_s1 <= place_s0;
    late_s1 <= late_s0;
    loss_count_s1 <= loss_count_s0;
    lpos_thr_s1 <= lpos_thr_s0;
    pitch_init_s1 <= pitch_init_s0;
  end

  // --------------------------------------------------------------- stage 1

  wire [STW-1:0] state_s1 = ctl_s1[C_ST+:STW];
  wire lock_s1 = state_s1 == SRV_ST_LOCK;
  wire search_s1 = state_s1 == SRV_ST_SEARCH;
  wire open_s1 = ctl_s1[C_OPEN];
  wire pend_s1 = ctl_s1[C_PEND];
  wire [SIZE_W-1:0] size_s1 = ctl_s1[C_SIZE+:SIZE_W];
  wire [PKW-1:0] pitch_s1 = dat_s1[D_P+:PKW];
  wire [TW-1:0] last_s1 = dat_s1[D_LAST+:TW];

  // events of the visit
  wire start_s1 = stripe_s1 && (!open_s1 || gap_s1);
  wire join_s1 = stripe_s1 && open_s1 && !gap_s1;
  wire timed_out_s1 = !stripe_s1 && !pend_s1 && open_s1 && timeout_s1;
  wire burst_end_s1 = (start_s1 && open_s1) || timed_out_s1;
  wire open_after_s1 = stripe_s1 || (open_s1 && !timed_out_s1);
  wire [SIZE_W-1:0] size_up_s1 = (size_s1 == SIZE_MAX) ? SIZE_MAX : size_s1 + SIZE_ONE;

  // SEARCH: interval history, pitch and pattern match
  wire enter_s1;
  wire push_s1;
  wire [HCOUNT_W-1:0] count_next_s1;
  wire [1:0] match_next_s1;
  wire second_load_s1;
  wire start_load_s1;
  wire start_move_s1;
  wire key_load_s1;
  wire [TW-1:0] period_s1;
  wire search_pitch_load_s1;
  wire [PKW-1:0] search_pitch_s1;

  rft_srv_search u_search (
      .search_active(search_s1),
      .search_stripe(stripe_s1),
      .search_have(ctl_s1[C_HAVE]),
      .search_burst_end(burst_end_s1),
      .search_reverse(rev_s1),
      .search_size(size_s1),
      .search_extra(ctl_s1[C_EXTRA]),
      .search_interval(interval_s1),
      .search_history(dat_s1[D_HIST+:HIST_KEPT*HIST_W]),
      .search_count(ctl_s1[C_COUNT+:HCOUNT_W]),
      .search_match(ctl_s1[C_MATCH+:2]),
      .search_start(dat_s1[D_START+:TW]),
      .search_key(dat_s1[D_KEY+:TW]),
      .search_last(last_s1),
      .search_enter(enter_s1),
      .search_push(push_s1),
      .search_count_next(count_next_s1),
      .search_match_next(match_next_s1),
      .search_second_load(second_load_s1),
      .search_start_load(start_load_s1),
      .search_start_move(start_move_s1),
      .search_key_load(key_load_s1),
      .search_period(period_s1),
      .search_pitch_load(search_pitch_load_s1),
      .search_pitch(search_pitch_s1)
  );

  // LOCK: placement, frame close, pitch tracking and LPOS bit
  wire sum_enable_s1;
  wire [1:0] sum_kind_s1;
  wire [SIZE_W-1:0] sum_number_s1;
  wire close_s1;
  wire good_s1;
  wire loss_s1;
  wire clear_s1;
  wire first_load_s1;
  wire [3:0] seen_next_s1;
  wire valid_next_s1;
  wire [1:0] pos_next_s1;
  wire bad_next_s1;
  wire [LCW-1:0] run_next_s1;
  wire lock_pitch_load_s1;
  wire [PKW-1:0] lock_pitch_s1;
  wire lpos_bit_s1;
  wire lpos_erased_s1;

  rft_srv_lock u_lock (
      .lock_active(lock_s1),
      .lock_stripe(stripe_s1),
      .lock_pend(pend_s1),
      .lock_join(join_s1),
      .lock_start(start_s1),
      .lock_burst_end(burst_end_s1),
      .lock_open_after(open_after_s1),
      .lock_reverse(rev_s1),
      .lock_size(size_s1),
      .lock_size_up(size_up_s1),
      .lock_extra(ctl_s1[C_EXTRA]),
      .lock_short(short_s1),
      .lock_stray(stray_s1),
      .lock_place(place_s1),
      .lock_late(late_s1),
      .lock_seen(ctl_s1[C_SEEN+:4]),
      .lock_valid(ctl_s1[C_VALID]),
      .lock_position(ctl_s1[C_POS+:2]),
      .lock_bad(ctl_s1[C_BAD]),
      .lock_run(ctl_s1[C_RUN+:LCW]),
      .lock_loss_count(loss_count_s1),
      .lock_pitch(pitch_s1),
      .lock_pitch_sum(dat_s1[D_S8+:AW]),
      .lock_lpos_sum({dat_s1[D_L+:HAW], dat_s1[D_S8]}),
      .lock_lpos_thr(lpos_thr_s1),
      .lock_sum_enable(sum_enable_s1),
      .lock_sum_kind(sum_kind_s1),
      .lock_sum_number(sum_number_s1),
      .lock_close(close_s1),
      .lock_good(good_s1),
      .lock_loss(loss_s1),
      .lock_clear(clear_s1),
      .lock_first_load(first_load_s1),
      .lock_seen_next(seen_next_s1),
      .lock_valid_next(valid_next_s1),
      .lock_position_next(pos_next_s1),
      .lock_bad_next(bad_next_s1),
      .lock_run_next(run_next_s1),
      .lock_pitch_load(lock_pitch_load_s1),
      .lock_pitch_next(lock_pitch_s1),
      .lock_lpos_bit(lpos_bit_s1),
      .lock_lpos_erased(lpos_erased_s1)
  );

  wire [TW-1:0] first_s1 = dat_s1[D_FIRST+:TW];

  always @* begin
    ctl_next_s1 = ctl_s1;
    dat_next_s1 = dat_s1;

    // stripe bookkeeping of both states
    ctl_next_s1[C_PEND] = start_s1;
    ctl_next_s1[C_OPEN] = open_after_s1;
    if (stripe_s1) begin
      ctl_next_s1[C_HAVE] = 1'b1;
      dat_next_s1[D_LAST+:TW] = time_s1;
    end
    if (start_s1) begin
      ctl_next_s1[C_SIZE+:SIZE_W] = SIZE_ONE;
      ctl_next_s1[C_EXTRA] = 1'b0;
    end
    if (join_s1) begin
      ctl_next_s1[C_SIZE+:SIZE_W] = size_up_s1;
      ctl_next_s1[C_EXTRA] = ctl_s1[C_EXTRA] || short_s1;
    end

    // pitch at enable, tracked at a good close, or from the history, which
    // comes last; the three never meet in one visit
    if (restart_s1) dat_next_s1[D_P+:PKW] = {pitch_init_s1, {PFRAC{1'b0}}};
    if (lock_pitch_load_s1) dat_next_s1[D_P+:PKW] = lock_pitch_s1;
    if (search_pitch_load_s1) dat_next_s1[D_P+:PKW] = search_pitch_s1;

    // FIRST: a burst's first stripe in SEARCH, F0 in LOCK
    if (search_s1 && start_s1) dat_next_s1[D_FIRST+:TW] = time_s1;
    else if (first_load_s1) dat_next_s1[D_FIRST+:TW] = last_s1;

    // match start and key, and F and T from the matched group
    if (enter_s1) begin
      dat_next_s1[D_F+:TW] = dat_s1[D_START+:TW] + period_s1;
      dat_next_s1[D_T+:TW] = period_s1;
    end else begin
      if (start_load_s1) dat_next_s1[D_START+:TW] = first_s1;
      else if (start_move_s1) dat_next_s1[D_START+:TW] = dat_s1[D_SECOND+:TW];
      if (key_load_s1) dat_next_s1[D_KEY+:TW] = rev_s1 ? last_s1 : first_s1;
    end

    // SEARCH history, and the sums that share its place in LOCK
    if (push_s1) begin
      dat_next_s1[D_HIST+:HIST_KEPT*HIST_W] = {dat_s1[D_HIST+:(HIST_KEPT-1)*HIST_W], interval_s1};
    end
    if (second_load_s1) dat_next_s1[D_SECOND+:TW] = first_s1;
    if (clear_s1) dat_next_s1[D_N1+:ACC_W] = {ACC_W{1'b0}};

    if (search_s1) begin
      ctl_next_s1[C_COUNT+:HCOUNT_W] = count_next_s1;
      ctl_next_s1[C_MATCH+:2] = match_next_s1;
      if (enter_s1) begin
        ctl_next_s1[C_ST+:STW] = SRV_ST_LOCK;
        ctl_next_s1[C_UNION+:CU_W] = {CU_W{1'b0}};
      end
    end

    if (lock_s1) begin
      ctl_next_s1[C_SEEN+:4] = seen_next_s1;
      ctl_next_s1[C_VALID] = valid_next_s1;
      ctl_next_s1[C_POS+:2] = pos_next_s1;
      ctl_next_s1[C_BAD] = bad_next_s1;
      ctl_next_s1[C_RUN+:LCW] = run_next_s1;

      // a loss drops the stripe, burst and interval history
      if (loss_s1) begin
        ctl_next_s1[C_ST+:STW] = SRV_ST_SEARCH;
        ctl_next_s1[C_UNION+:CU_W] = {CU_W{1'b0}};
        ctl_next_s1[C_HAVE] = 1'b0;
        ctl_next_s1[C_OPEN] = 1'b0;
        ctl_next_s1[C_PEND] = 1'b0;
        ctl_next_s1[C_EXTRA] = 1'b0;
        ctl_next_s1[C_SIZE+:SIZE_W] = {SIZE_W{1'b0}};
      end
    end
  end

  // close word and status; the bound checker reads head_s3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW-1:0] head_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire close_s3;
  wire good_s3;
  wire d_event_s3;
  wire [PKW-1:0] pitch_s3 = dat_s3[D_P+:PKW];

  rft_srv_close u_close (
      .clk(clk),
      .rst_n(rst_n),
      .close_head(head_s1),
      .close_frame(close_s1),
      .close_good(good_s1),
      .close_loss(loss_s1),
      .close_lpos_bit(lpos_bit_s1),
      .close_lpos_erased(lpos_erased_s1),
      .close_d_event(close_s1 || (search_s1 && burst_end_s1)),
      .close_state(ctl_s3[C_ST+:STW]),
      .close_d(ctl_next_s3[C_D+:DW]),
      .close_pitch(pitch_s3),
      .close_head_s3(head_s3),
      .close_frame_s3(close_s3),
      .close_good_s3(good_s3),
      .close_d_event_s3(d_event_s3),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_bad(frm_bad),
      .frm_lock(frm_lock),
      .frm_loss(frm_loss),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .frm_state(frm_state),
      .frm_d(frm_d),
      .frm_pitch(frm_pitch),
      .frm_pitch_int(frm_pitch_int)
  );

  // --------------------------------------------------------------- stage 3

  // stripe into the frame sums: a joining stripe and a placed burst's first
  // stripe are both LAST here
  wire [ACC_W-1:0] sums_next_s3;

  rft_srv_sums u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .sums_enable(sum_enable_s1),
      .sums_kind(sum_kind_s1),
      .sums_number(sum_number_s1),
      .sums_reverse(rev_s1),
      .sums_in(dat_s3[D_N1+:ACC_W]),
      .sums_time(dat_s3[D_LAST+:TW]),
      .sums_out(sums_next_s3)
  );

  // next frame: F = F0 + D1 / 2 after a good frame, F = F + T by flywheel
  // after a bad one
  wire [TW-1:0] period_good_s3 = {1'b0, dat_s3[D_D1+:HAW]};
  wire [TW-1:0] frame_base_s3 = good_s3 ? dat_s3[D_FIRST+:TW] : dat_s3[D_F+:TW];
  wire [TW-1:0] frame_step_s3 = good_s3 ? period_good_s3 : dat_s3[D_T+:TW];
  wire [TW-1:0] frame_next_s3 = frame_base_s3 + frame_step_s3;

  always @* begin
    ctl_next_s3 = ctl_s3;
    dat_next_s3 = dat_s3;
    dat_next_s3[D_N1+:ACC_W] = sums_next_s3;
    if (d_event_s3) ctl_next_s3[C_D+:DW] = d_step(ctl_s3[C_D+:DW], pitch_s3);
    if (close_s3) begin
      dat_next_s3[D_F+:TW] = frame_next_s3;
      if (good_s3) dat_next_s3[D_T+:TW] = period_good_s3;
    end
  end

endmodule

// Burst segmentation, pitch, frame sync, frame sums and smoothing length of
// the four servo heads. A head's whole state is one word that circles a
// four-stage ring, and the ring is the pipeline of its visit: stage 0 takes
// the differences against the stripe time and the head time, stage 1
// compares them, stage 2 decides and adds the stripe into the frame sums, and
// stage 3 closes the frame, so the word is back at stage 0 for the head's
// next visit. SEARCH and LOCK share the upper part of the word, which holds
// the interval and burst history in SEARCH and the frame timing and sums in
// LOCK.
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
  localparam integer HIST_LEN = SRV_HIST_LEN;
  localparam integer HIST_SHIFT = SRV_STRIPE_FRAC - 3;
  localparam integer HCOUNT_W = 4;
  localparam integer SIZE_W = 3;
  localparam integer NUM_ACC = 6;
  localparam integer SUMS_W = NUM_ACC * AW;
  localparam integer WT_W = 3;
  localparam integer PROD_W = PW + LTW;

  // sum order in the packed vector, as in rft_srv_acc
  localparam integer ACC_N1 = 0;
  localparam integer ACC_D1 = 1;
  localparam integer ACC_N2 = 2;
  localparam integer ACC_D2 = 3;
  localparam integer ACC_L = 4;
  localparam integer ACC_S8 = 5;

  // fields common to both states
  localparam integer W_ST = 0;
  localparam integer W_D = W_ST + STW;
  localparam integer W_P = W_D + DW;
  localparam integer W_LAST = W_P + PW;
  localparam integer W_HAVE = W_LAST + TW;
  localparam integer W_OPEN = W_HAVE + 1;
  localparam integer W_PEND = W_OPEN + 1;
  localparam integer W_EXTRA = W_PEND + 1;
  localparam integer W_SIZE = W_EXTRA + 1;
  localparam integer W_FIRST = W_SIZE + SIZE_W;
  localparam integer W_CLEAR = W_FIRST + TW;
  localparam integer W_UNION = W_CLEAR + 1;

  // LOCK view of the shared part
  localparam integer L_T = W_UNION;
  localparam integer L_F = L_T + TW;
  localparam integer L_F0 = L_F + TW;
  localparam integer L_BPOS = L_F0 + TW;
  localparam integer L_BVAL = L_BPOS + 2;
  localparam integer L_SEEN = L_BVAL + 1;
  localparam integer L_DONE = L_SEEN + 4;
  localparam integer L_BAD = L_DONE + 4;
  localparam integer L_RUN = L_BAD + 1;
  localparam integer L_ACC = L_RUN + LCW;
  localparam integer L_END = L_ACC + SUMS_W;

  // SEARCH view of the shared part: the last seven intervals (newest
  // first), which with the next one are the eight that set P, and the
  // pattern match of the closed bursts. The match counts how many bursts at
  // the end of the sequence fit the start of the pattern, as a string
  // search does, and keeps the first stripe time of the first and second
  // burst of that run and one key time: stripe 1 of C forward, or in
  // reverse the last stripe of the second burst.
  localparam integer S_HIST = W_UNION;
  localparam integer HIST_KEPT = HIST_LEN - 1;
  localparam integer S_HCOUNT = S_HIST + HIST_KEPT * HIST_W;
  localparam integer S_MATCH = S_HCOUNT + HCOUNT_W;
  localparam integer S_START = S_MATCH + 2;
  localparam integer S_SECOND = S_START + TW;
  localparam integer S_KEY = S_SECOND + TW;
  localparam integer S_END = S_KEY + TW;

  localparam integer WORD_W = (L_END > S_END) ? L_END : S_END;
  localparam integer UNION_W = WORD_W - W_UNION;

  localparam [HCOUNT_W-1:0] HIST_FULL = HIST_LEN[HCOUNT_W-1:0];
  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};
  localparam [SIZE_W-1:0] SIZE_MAX = {SIZE_W{1'b1}};
  localparam [SIZE_W-1:0] SIZE_ONE = 3'd1;
  localparam [SIZE_W-1:0] SIZE_FIVE = 3'd5;
  localparam [SIZE_W-1:0] SIZE_FOUR = 3'd4;
  localparam [LCW-1:0] RUN_MAX = {LCW{1'b1}};
  localparam [LCW-1:0] RUN_ONE = 4'd1;
  localparam [DW-1:0] D_MAX = SRV_D_MAX[DW-1:0];
  localparam [DW-1:0] D_ONE = 2'd1;

  // smoothing length rule, on the integer pitch shifted by D
  localparam [PW-PFRAC-1:0] D_RAISE = 14'd80;
  localparam [PW-PFRAC-1:0] D_LOWER = 14'd32;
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
  output reg frm_close;
  output reg [HW-1:0] frm_close_head;
  output reg frm_bad;
  output reg frm_lock;
  output reg frm_loss;
  output wire [AW-1:0] frm_n1;
  output wire [AW-1:0] frm_d1;
  output wire [AW-1:0] frm_n2;
  output wire [AW-1:0] frm_d2;
  output reg frm_lpos_bit;
  output reg frm_lpos_erased;
  output reg [NH*STW-1:0] frm_state;
  output reg [NH*DW-1:0] frm_d;
  output reg [NH*PW-1:0] frm_pitch;
  output wire [NH*PINT_W-1:0] frm_pitch_int;

  // Unsigned minimum of two history entries
  function [HIST_W-1:0] hist_min;
    input [HIST_W-1:0] a;
    input [HIST_W-1:0] b;
    begin
      hist_min = (b < a) ? b : a;
    end
  endfunction

  // Burst size of a position: five for A and B, four for C and D
  function [SIZE_W-1:0] nominal_size;
    /* verilator lint_off UNUSEDSIGNAL */
    input [1:0] kind;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      nominal_size = kind[1] ? SIZE_FOUR : SIZE_FIVE;
    end
  endfunction

  // One step of the smoothing length rule
  function [DW-1:0] d_step;
    input [DW-1:0] d;
    /* verilator lint_off UNUSEDSIGNAL */
    input [PW-1:0] pitch;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [PW-PFRAC-1:0] scaled;
    begin
      scaled = pitch[PW-1:PFRAC] >> d;
      d_step = d;
      if (d < D_MAX && scaled >= D_RAISE) d_step = d + D_ONE;
      else if (d > 2'd0 && scaled < D_LOWER) d_step = d - D_ONE;
    end
  endfunction

  // ------------------------------------------------------------------ ring

  reg [WORD_W-1:0] word_s0;
  reg [WORD_W-1:0] word_s1;
  reg [WORD_W-1:0] word_s2;
  reg [WORD_W-1:0] word_s3;
  reg [WORD_W-1:0] word_next_s0;
  reg [WORD_W-1:0] word_next_s1;
  reg [WORD_W-1:0] word_next_s2;
  reg [WORD_W-1:0] word_next_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_s0 <= {WORD_W{1'b0}};
      word_s1 <= {WORD_W{1'b0}};
      word_s2 <= {WORD_W{1'b0}};
      word_s3 <= {WORD_W{1'b0}};
    end else begin
      word_s1 <= word_next_s0;
      word_s2 <= word_next_s1;
      word_s3 <= word_next_s2;
      word_s0 <= word_next_s3;
    end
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
  wire head_off_s0 = word_s0[W_ST+:STW] == SRV_ST_OFF;

  always @* begin
    word_next_s0 = word_s0;
    if (!pulse_active || head_off_s0) begin
      word_next_s0 = {WORD_W{1'b0}};
      word_next_s0[W_ST+:STW] = pulse_active ? SRV_ST_SEARCH : SRV_ST_OFF;
      word_next_s0[W_D+:DW] = d_init_s0;
      word_next_s0[W_P+:PW] = {{(PW - PIW - PFRAC) {1'b0}}, pitch_init_s0, {PFRAC{1'b0}}};
    end else if (word_s0[W_CLEAR]) begin
      word_next_s0[L_ACC+:SUMS_W] = {SUMS_W{1'b0}};
      word_next_s0[W_CLEAR] = 1'b0;
    end
  end

  // The sums of a closed frame stay in the word until the head's next visit,
  // so the close word reads them here.
  assign frm_n1 = word_s0[L_ACC+ACC_N1*AW+:AW];
  assign frm_d1 = word_s0[L_ACC+ACC_D1*AW+:AW];
  assign frm_n2 = word_s0[L_ACC+ACC_N2*AW+:AW];
  assign frm_d2 = word_s0[L_ACC+ACC_D2*AW+:AW];


  reg [HW-1:0] head_s1;
  reg stripe_s1;
  reg [TW-1:0] time_s1;
  reg rev_s1;
  reg [LCW-1:0] loss_count_s1;
  reg [LTW-1:0] lpos_thr_s1;
  reg [CW-1:0] now_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s1 <= {HW{1'b0}};
      stripe_s1 <= 1'b0;
      time_s1 <= {TW{1'b0}};
      rev_s1 <= 1'b0;
      loss_count_s1 <= {LCW{1'b0}};
      lpos_thr_s1 <= {LTW{1'b0}};
      now_s1 <= {CW{1'b0}};
    end else begin
      head_s1 <= pulse_head;
      stripe_s1 <= pulse_active && pulse_stripe_valid;
      time_s1 <= pulse_stripe_time;
      rev_s1 <= rev_s0;
      loss_count_s1 <= loss_count_s0;
      lpos_thr_s1 <= lpos_thr_s0;
      now_s1 <= pulse_now;
    end
  end

  // --------------------------------------------------------------- stage 1

  wire [PW-1:0] pitch_s1 = word_s1[W_P+:PW];
  wire open_s1 = word_s1[W_OPEN];
  wire [SIZE_W-1:0] size_s1 = word_s1[W_SIZE+:SIZE_W];
  wire [TW-1:0] first_s1 = word_s1[W_FIRST+:TW];
  wire [TW-1:0] period_s1 = word_s1[L_T+:TW];
  wire [1:0] bpos_s1 = word_s1[L_BPOS+:2];

  // differences against the stripe and the head time
  wire [TW-1:0] now_time_s1 = {now_s1, {PFRAC{1'b0}}};
  wire [TW-1:0] interval_s1 = time_s1 - word_s1[W_LAST+:TW];
  wire [TW-1:0] age_s1 = now_time_s1 - word_s1[W_LAST+:TW];
  wire [TW-1:0] frame_age_s1 = now_time_s1 - word_s1[L_F+:TW];

  // segmentation
  wire [PW:0] pitch_wide_s1 = {1'b0, pitch_s1} + {2'b0, pitch_s1[PW-1:1]};
  wire new_burst_s1 = !open_s1 || (interval_s1 > {{(TW - PW - 1) {1'b0}}, pitch_wide_s1});
  wire extra_s1 = interval_s1 < {{(TW - PW + 1) {1'b0}}, pitch_s1[PW-1:1]};
  wire burst_timeout_s1 = age_s1 > {{(TW - PW - 1) {1'b0}}, pitch_s1, 1'b0};

  // frame windows, each a shift and an add
  localparam integer OW = TW + 3;
  wire [OW-1:0] period_wide_s1 = {3'b0, period_s1};
  wire [OW-1:0] edge_early_s1 = period_wide_s1 >> 4;
  wire [OW-1:0] edge_1_s1 = period_wide_s1 >> 3;
  wire [OW-1:0] edge_2_s1 = (period_wide_s1 + (period_wide_s1 << 1)) >> 3;
  wire [OW-1:0] edge_3_s1 = (period_wide_s1 + (period_wide_s1 << 2)) >> 3;
  wire [OW-1:0] edge_late_s1 = period_wide_s1 - edge_early_s1;

  // offsets read as signed, widened so that they compare with the edges
  wire [TW-1:0] offset_s1 = first_s1 - word_s1[L_F+:TW];
  wire signed [OW:0] offset_wide_s1 = {{(OW + 1 - TW) {offset_s1[TW-1]}}, offset_s1};
  wire signed [OW:0] frame_age_wide_s1 = {{(OW + 1 - TW) {frame_age_s1[TW-1]}}, frame_age_s1};
  wire signed [OW:0] early_neg_s1 = -$signed({1'b0, edge_early_s1});

  wire stray_s1 = (offset_wide_s1 < early_neg_s1) || (offset_wide_s1 >= $signed(
      {1'b0, edge_late_s1}
  ));
  reg [1:0] place_s1;

  always @* begin
    if (offset_wide_s1 < $signed({1'b0, edge_1_s1})) place_s1 = 2'd0;
    else if (offset_wide_s1 < $signed({1'b0, edge_2_s1})) place_s1 = 2'd1;
    else if (offset_wide_s1 < $signed({1'b0, edge_3_s1})) place_s1 = 2'd2;
    else place_s1 = 2'd3;
  end

  wire frame_timeout_s1 = frame_age_wide_s1 >= $signed({1'b0, edge_late_s1});

  // stripe number of a joining stripe, and of the first stripe at placement
  wire [SIZE_W-1:0] size_up_s1 = (size_s1 == SIZE_MAX) ? SIZE_MAX : size_s1 + SIZE_ONE;
  wire [1:0] kind_s1 = bpos_s1 ^ {2{rev_s1}};
  wire [SIZE_W-1:0] nominal_s1 = nominal_size(kind_s1);
  wire beyond_s1 = size_up_s1 > nominal_s1;
  wire [SIZE_W-1:0] number_s1 = rev_s1 ? nominal_s1 - size_up_s1 + SIZE_ONE : size_up_s1;
  wire [1:0] place_kind_s1 = place_s1 ^ {2{rev_s1}};
  wire [SIZE_W-1:0] place_number_s1 = rev_s1 ? nominal_size(place_kind_s1) : SIZE_ONE;

  // Which stripe goes into the sums, decided here so that stage 2 holds
  // only the weight table and the adders.
  wire lock_s1 = word_s1[W_ST+:STW] == SRV_ST_LOCK;
  wire place_now_s1 = lock_s1 && word_s1[W_PEND];
  wire place_ok_s1 = place_now_s1 && !stray_s1 && !word_s1[L_SEEN+{30'd0, place_s1}];
  wire join_valid_s1 = lock_s1 && stripe_s1 && !new_burst_s1 && word_s1[L_BVAL];
  wire sum_enable_s1 = place_ok_s1 || (join_valid_s1 && !beyond_s1);
  wire [1:0] sum_kind_s1 = place_now_s1 ? place_kind_s1 : kind_s1;
  wire [SIZE_W-1:0] sum_number_s1 = place_now_s1 ? place_number_s1 : number_s1;
  wire [NUM_ACC*WT_W-1:0] sum_codes_s1;

  rft_srv_weights u_weights (
      .wt_enable(sum_enable_s1),
      .wt_kind(sum_kind_s1),
      .wt_number(sum_number_s1),
      .wt_reverse(rev_s1),
      .wt_codes(sum_codes_s1)
  );

  // SEARCH: smallest of the seven intervals that stay in the history
  wire [HIST_KEPT*HIST_W-1:0] hist_s1 = word_s1[S_HIST+:HIST_KEPT*HIST_W];
  wire [HIST_W-1:0] min_01_s1 = hist_min(hist_s1[0+:HIST_W], hist_s1[HIST_W+:HIST_W]);
  wire [HIST_W-1:0] min_23_s1 = hist_min(hist_s1[2*HIST_W+:HIST_W], hist_s1[3*HIST_W+:HIST_W]);
  wire [HIST_W-1:0] min_45_s1 = hist_min(hist_s1[4*HIST_W+:HIST_W], hist_s1[5*HIST_W+:HIST_W]);
  wire [HIST_W-1:0] min_03_s1 = hist_min(min_01_s1, min_23_s1);
  wire [HIST_W-1:0] min_46_s1 = hist_min(min_45_s1, hist_s1[6*HIST_W+:HIST_W]);
  wire [HIST_W-1:0] min_kept_s1 = hist_min(min_03_s1, min_46_s1);
  wire [TW-HIST_SHIFT-1:0] interval_q_s1 = interval_s1[TW-1:HIST_SHIFT];
  wire [HIST_W-1:0] interval_hist_s1 = (interval_q_s1 > {{(TW - HIST_SHIFT - HIST_W) {1'b0}}, HIST_MAX}) ?
      HIST_MAX : interval_q_s1[HIST_W-1:0];

  // SEARCH: the closing burst against the pattern
  // The pattern is X X Y Y, 5 5 4 4 forward and 4 4 5 5 in reverse, and a
  // burst with an extra stripe fits neither.
  wire [1:0] run_s1 = word_s1[S_MATCH+:2];
  wire burst_x_s1 = !word_s1[W_EXTRA] && size_s1 == (rev_s1 ? SIZE_FOUR : SIZE_FIVE);
  wire burst_y_s1 = !word_s1[W_EXTRA] && size_s1 == (rev_s1 ? SIZE_FIVE : SIZE_FOUR);
  wire match_s1 = run_s1 == 2'd3 && burst_y_s1;
  reg [1:0] run_next_s1;

  always @* begin
    case (run_s1)
      2'd0: run_next_s1 = burst_x_s1 ? 2'd1 : 2'd0;
      2'd1: run_next_s1 = burst_x_s1 ? 2'd2 : 2'd0;
      2'd2: run_next_s1 = burst_y_s1 ? 2'd3 : burst_x_s1 ? 2'd2 : 2'd0;
      default: run_next_s1 = burst_x_s1 ? 2'd1 : 2'd0;
    endcase
  end

  // times kept for the match: the run's first burst starts anew, or moves
  // on to its second burst when X X X keeps a run of two
  wire start_new_s1 = run_next_s1 == 2'd1;
  wire start_move_s1 = run_s1 == 2'd2 && run_next_s1 == 2'd2;
  wire second_new_s1 = run_next_s1 == 2'd2;
  wire key_new_s1 = rev_s1 ? run_next_s1 == 2'd2 : run_next_s1 == 2'd3;

  always @* begin
    word_next_s1 = word_s1;
  end

  reg [HW-1:0] head_s2;
  reg stripe_s2;
  reg [TW-1:0] time_s2;
  reg rev_s2;
  reg [LCW-1:0] loss_count_s2;
  reg [LTW-1:0] lpos_thr_s2;
  reg new_burst_s2;
  reg extra_s2;
  reg burst_timeout_s2;
  reg frame_timeout_s2;
  reg stray_s2;
  reg [1:0] place_s2;
  reg [SIZE_W-1:0] size_up_s2;
  reg beyond_s2;
  reg [NUM_ACC*WT_W-1:0] sum_codes_s2;
  reg [HIST_W-1:0] min_kept_s2;
  reg [HIST_W-1:0] interval_hist_s2;
  reg match_s2;
  reg [1:0] run_next_s2;
  reg start_new_s2;
  reg start_move_s2;
  reg second_new_s2;
  reg key_new_s2;
  reg size_ok_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s2 <= {HW{1'b0}};
      stripe_s2 <= 1'b0;
      time_s2 <= {TW{1'b0}};
      rev_s2 <= 1'b0;
      loss_count_s2 <= {LCW{1'b0}};
      lpos_thr_s2 <= {LTW{1'b0}};
      new_burst_s2 <= 1'b0;
      extra_s2 <= 1'b0;
      burst_timeout_s2 <= 1'b0;
      frame_timeout_s2 <= 1'b0;
      stray_s2 <= 1'b0;
      place_s2 <= 2'd0;
      size_up_s2 <= {SIZE_W{1'b0}};
      beyond_s2 <= 1'b0;
      sum_codes_s2 <= {(NUM_ACC * WT_W) {1'b0}};
      min_kept_s2 <= {HIST_W{1'b0}};
      interval_hist_s2 <= {HIST_W{1'b0}};
      match_s2 <= 1'b0;
      run_next_s2 <= 2'd0;
      start_new_s2 <= 1'b0;
      start_move_s2 <= 1'b0;
      second_new_s2 <= 1'b0;
      key_new_s2 <= 1'b0;
      size_ok_s2 <= 1'b0;
    end else begin
      head_s2 <= head_s1;
      stripe_s2 <= stripe_s1;
      time_s2 <= time_s1;
      rev_s2 <= rev_s1;
      loss_count_s2 <= loss_count_s1;
      lpos_thr_s2 <= lpos_thr_s1;
      new_burst_s2 <= new_burst_s1;
      extra_s2 <= extra_s1;
      burst_timeout_s2 <= burst_timeout_s1;
      frame_timeout_s2 <= frame_timeout_s1;
      stray_s2 <= stray_s1;
      place_s2 <= place_s1;
      size_up_s2 <= size_up_s1;
      beyond_s2 <= beyond_s1;
      sum_codes_s2 <= sum_codes_s1;
      min_kept_s2 <= min_kept_s1;
      interval_hist_s2 <= interval_hist_s1;
      match_s2 <= match_s1;
      run_next_s2 <= run_next_s1;
      start_new_s2 <= start_new_s1;
      start_move_s2 <= start_move_s1;
      second_new_s2 <= second_new_s1;
      key_new_s2 <= key_new_s1;
      size_ok_s2 <= size_s1 == nominal_s1;
    end
  end

  // --------------------------------------------------------------- stage 2

  wire [STW-1:0] state_s2 = word_s2[W_ST+:STW];
  wire lock_s2 = state_s2 == SRV_ST_LOCK;
  wire search_s2 = state_s2 == SRV_ST_SEARCH;
  wire open_s2 = word_s2[W_OPEN];
  wire pend_s2 = word_s2[W_PEND];
  wire [1:0] bpos_s2 = word_s2[L_BPOS+:2];
  wire bval_s2 = word_s2[L_BVAL];
  wire [3:0] seen_s2 = word_s2[L_SEEN+:4];
  wire [3:0] done_s2 = word_s2[L_DONE+:4];
  wire [HCOUNT_W-1:0] hcount_s2 = word_s2[S_HCOUNT+:HCOUNT_W];

  // events of the visit
  wire place_now_s2 = lock_s2 && pend_s2;
  wire join_s2 = stripe_s2 && !new_burst_s2;
  wire start_s2 = stripe_s2 && new_burst_s2;
  wire timed_out_s2 = !stripe_s2 && !pend_s2 && open_s2 && burst_timeout_s2;
  wire burst_end_s2 = (start_s2 && open_s2) || timed_out_s2;
  wire open_after_s2 = stripe_s2 || (open_s2 && !timed_out_s2);

  // LOCK: placement, the stripe's number and the burst's end
  wire place_dup_s2 = seen_s2[place_s2];
  wire place_ok_s2 = place_now_s2 && !stray_s2 && !place_dup_s2;
  wire join_valid_s2 = lock_s2 && join_s2 && bval_s2;
  wire end_valid_s2 = lock_s2 && burst_end_s2 && bval_s2;
  wire end_good_s2 = end_valid_s2 && size_ok_s2 && !word_s2[W_EXTRA];
  wire [3:0] done_now_s2 = done_s2 | ({3'b0, end_good_s2} << bpos_s2);
  wire bad_now_s2 = word_s2[L_BAD] || (place_now_s2 && !place_ok_s2) ||
      (join_valid_s2 && (beyond_s2 || extra_s2));
  wire close_s2 = lock_s2 && ((end_valid_s2 && bpos_s2 == 2'd3) ||
      (!stripe_s2 && !pend_s2 && !open_after_s2 && frame_timeout_s2));
  wire good_s2 = done_now_s2 == 4'hF && !bad_now_s2;

  // stripe into the frame sums
  wire [SUMS_W-1:0] sums_s2;
  wire [TW-1:0] sum_time_s2 = place_now_s2 ? word_s2[W_FIRST+:TW] : time_s2;

  rft_srv_acc u_acc (
      .acc_in(word_s2[L_ACC+:SUMS_W]),
      .acc_codes(sum_codes_s2),
      .acc_time(sum_time_s2),
      .acc_out(sums_s2)
  );

  // SEARCH: history, pitch and the pattern match at a burst end
  wire [HIST_W-1:0] min_all_s2 = hist_min(min_kept_s2, interval_hist_s2);
  wire [HCOUNT_W-1:0] hcount_up_s2 = (hcount_s2 == HIST_FULL) ? HIST_FULL : hcount_s2 + 4'd1;
  wire enter_lock_s2 = search_s2 && burst_end_s2 && match_s2;

  // The stripe that ends the matched group is not an interval of SEARCH.
  wire push_s2 = search_s2 && stripe_s2 && word_s2[W_HAVE] && !enter_lock_s2;

  // SEARCH: half the frame period of the group, from stripe 1 of A and C
  // The doubled period is taken modulo the stamp, so the top bit drops out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW-1:0] half_period_s2 = rev_s2 ?
      word_s2[W_LAST+:TW] - word_s2[S_KEY+:TW] :
      word_s2[S_KEY+:TW] - word_s2[S_START+:TW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW-1:0] period_match_s2 = {half_period_s2[TW-2:0], 1'b0};
  wire [TW-1:0] start_match_s2 = word_s2[S_START+:TW] + period_match_s2;

  reg [UNION_W-1:0] lock_view_s2;
  reg [UNION_W-1:0] search_view_s2;

  always @* begin
    // LOCK view
    lock_view_s2 = word_s2[W_UNION+:UNION_W];
    if (place_now_s2) begin
      lock_view_s2[L_BVAL-W_UNION] = place_ok_s2;
      lock_view_s2[L_BPOS-W_UNION+:2] = place_s2;
      if (!stray_s2) lock_view_s2[L_SEEN-W_UNION+{30'd0, place_s2}] = 1'b1;
      if (place_ok_s2 && place_s2 == 2'd0) lock_view_s2[L_F0-W_UNION+:TW] = word_s2[W_FIRST+:TW];
    end
    if (start_s2) lock_view_s2[L_BVAL-W_UNION] = 1'b0;
    lock_view_s2[L_DONE-W_UNION+:4] = done_now_s2;
    lock_view_s2[L_BAD-W_UNION] = bad_now_s2;
    lock_view_s2[L_ACC-W_UNION+:SUMS_W] = sums_s2;

    // SEARCH view
    search_view_s2 = word_s2[W_UNION+:UNION_W];
    if (push_s2) begin
      search_view_s2[S_HIST-W_UNION+:HIST_KEPT*HIST_W] = {
        word_s2[S_HIST+:(HIST_KEPT-1)*HIST_W], interval_hist_s2
      };
      search_view_s2[S_HCOUNT-W_UNION+:HCOUNT_W] = hcount_up_s2;
    end
    if (burst_end_s2) begin
      search_view_s2[S_MATCH-W_UNION+:2] = run_next_s2;
      if (start_new_s2) search_view_s2[S_START-W_UNION+:TW] = word_s2[W_FIRST+:TW];
      else if (start_move_s2) search_view_s2[S_START-W_UNION+:TW] = word_s2[S_SECOND+:TW];
      if (second_new_s2) search_view_s2[S_SECOND-W_UNION+:TW] = word_s2[W_FIRST+:TW];
      if (key_new_s2) begin
        search_view_s2[S_KEY-W_UNION+:TW] = rev_s2 ? word_s2[W_LAST+:TW] : word_s2[W_FIRST+:TW];
      end
    end

    // LOCK entry from the matched group
    if (enter_lock_s2) begin
      search_view_s2 = {UNION_W{1'b0}};
      search_view_s2[L_T-W_UNION+:TW] = period_match_s2;
      search_view_s2[L_F-W_UNION+:TW] = start_match_s2;
    end
  end

  always @* begin
    word_next_s2 = word_s2;
    if (lock_s2) word_next_s2[W_UNION+:UNION_W] = lock_view_s2;
    else if (search_s2) word_next_s2[W_UNION+:UNION_W] = search_view_s2;
    if (enter_lock_s2) word_next_s2[W_ST+:STW] = SRV_ST_LOCK;
    if (push_s2 && hcount_up_s2 == HIST_FULL) begin
      word_next_s2[W_P+:PW] = {{(PW - HIST_W - HIST_SHIFT) {1'b0}}, min_all_s2, {HIST_SHIFT{1'b0}}};
    end

    // stripe bookkeeping of both states
    if (state_s2 != SRV_ST_OFF) begin
      word_next_s2[W_PEND] = start_s2;
      word_next_s2[W_OPEN] = open_after_s2;
      if (stripe_s2) begin
        word_next_s2[W_LAST+:TW] = time_s2;
        word_next_s2[W_HAVE] = 1'b1;
      end
      if (start_s2) begin
        word_next_s2[W_FIRST+:TW] = time_s2;
        word_next_s2[W_SIZE+:SIZE_W] = SIZE_ONE;
        word_next_s2[W_EXTRA] = 1'b0;
      end
      if (join_s2) begin
        word_next_s2[W_SIZE+:SIZE_W] = size_up_s2;
        word_next_s2[W_EXTRA] = word_s2[W_EXTRA] || extra_s2;
      end
    end
  end

  // pitch tracked from stripes 1 and 5 of A and B
  wire [PW:0] pitch_mean_s2 = {{(PW + 4 - AW) {1'b0}}, word_s2[L_ACC+ACC_S8*AW+3+:AW-3]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW:0] pitch_delta_s2 = pitch_mean_s2 - {1'b0, word_s2[W_P+:PW]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW-1:0] pitch_step_s2 = pitch_delta_s2[PW:1];
  wire [PW-1:0] pitch_track_s2 = word_s2[W_P+:PW] + pitch_step_s2;

  reg [HW-1:0] head_s3;
  reg [LCW-1:0] loss_count_s3;
  reg close_s3;
  reg good_s3;
  reg d_event_s3;
  reg [PW-1:0] pitch_track_s3;
  reg [LTW-1:0] lpos_thr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s3 <= {HW{1'b0}};
      loss_count_s3 <= {LCW{1'b0}};
      close_s3 <= 1'b0;
      good_s3 <= 1'b0;
      d_event_s3 <= 1'b0;
      pitch_track_s3 <= {PW{1'b0}};
      lpos_thr_s3 <= {LTW{1'b0}};
    end else begin
      head_s3 <= head_s2;
      loss_count_s3 <= loss_count_s2;
      close_s3 <= close_s2;
      good_s3 <= good_s2;
      d_event_s3 <= close_s2 || (search_s2 && burst_end_s2);
      pitch_track_s3 <= pitch_track_s2;
      lpos_thr_s3 <= lpos_thr_s2;
    end
  end

  // --------------------------------------------------------------- stage 3

  wire [LCW-1:0] run_s3 = word_s3[L_RUN+:LCW];
  wire [LCW-1:0] run_up_s3 = (run_s3 == RUN_MAX) ? RUN_MAX : run_s3 + RUN_ONE;
  wire [LCW-1:0] loss_limit_s3 = (loss_count_s3 == {LCW{1'b0}}) ? RUN_ONE : loss_count_s3;
  wire loss_s3 = close_s3 && !good_s3 && run_up_s3 >= loss_limit_s3;
  wire [TW-1:0] period_good_s3 = {1'b0, word_s3[L_ACC+ACC_D1*AW+1+:TW-1]};
  wire [TW-1:0] start_good_s3 = word_s3[L_F0+:TW] + period_good_s3;
  wire [TW-1:0] start_bad_s3 = word_s3[L_F+:TW] + word_s3[L_T+:TW];
  wire [PW-1:0] pitch_after_s3 = (close_s3 && good_s3) ? pitch_track_s3 : word_s3[W_P+:PW];

  // LPOS bit of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] lpos_prod_s3 = word_s3[W_P+:PW] * lpos_thr_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROD_W-LTW-1:0] lpos_limit_s3 = lpos_prod_s3[PROD_W-1:LTW];
  wire [AW-1:0] lpos_sum_s3 = word_s3[L_ACC+ACC_L*AW+:AW];
  wire [AW-1:0] lpos_mag_s3 = lpos_sum_s3[AW-1] ? -lpos_sum_s3 : lpos_sum_s3;
  wire lpos_weak_s3 = lpos_mag_s3 < {{(AW + LTW - PROD_W) {1'b0}}, lpos_limit_s3};
  wire lpos_one_s3 = !lpos_sum_s3[AW-1] && lpos_sum_s3 != {AW{1'b0}};

  always @* begin
    word_next_s3 = word_s3;
    word_next_s3[W_P+:PW] = pitch_after_s3;
    if (d_event_s3) word_next_s3[W_D+:DW] = d_step(word_s3[W_D+:DW], pitch_after_s3);
    if (close_s3) begin
      word_next_s3[W_CLEAR] = 1'b1;
      word_next_s3[L_SEEN+:4] = 4'h0;
      word_next_s3[L_DONE+:4] = 4'h0;
      word_next_s3[L_BAD] = 1'b0;
      word_next_s3[L_BVAL] = 1'b0;
      if (good_s3) begin
        word_next_s3[L_T+:TW] = period_good_s3;
        word_next_s3[L_F+:TW] = start_good_s3;
        word_next_s3[L_RUN+:LCW] = {LCW{1'b0}};
      end else begin
        word_next_s3[L_F+:TW] = start_bad_s3;
        word_next_s3[L_RUN+:LCW] = run_up_s3;
      end
    end
    if (loss_s3) begin
      word_next_s3[W_ST+:STW] = SRV_ST_SEARCH;
      word_next_s3[W_UNION+:UNION_W] = {UNION_W{1'b0}};
      word_next_s3[W_CLEAR] = 1'b0;
      word_next_s3[W_HAVE] = 1'b0;
      word_next_s3[W_OPEN] = 1'b0;
      word_next_s3[W_PEND] = 1'b0;
      word_next_s3[W_EXTRA] = 1'b0;
      word_next_s3[W_SIZE+:SIZE_W] = {SIZE_W{1'b0}};
    end
  end

  // A disabled head reports zero state and pitch. Its D stays at the
  // enable value from PITCH_INIT, so that the conditioning sees no change of
  // D when the head starts.
  wire status_on_s3 = word_next_s3[W_ST+:STW] != SRV_ST_OFF;

  // close word and status, in the head's slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_close <= 1'b0;
      frm_close_head <= {HW{1'b0}};
      frm_bad <= 1'b0;
      frm_lock <= 1'b0;
      frm_loss <= 1'b0;
      frm_lpos_bit <= 1'b0;
      frm_lpos_erased <= 1'b0;
    end else begin
      frm_close <= close_s3;
      frm_close_head <= head_s3;
      frm_bad <= close_s3 && !good_s3;
      frm_lock <= word_next_s3[W_ST+:STW] == SRV_ST_LOCK;
      frm_loss <= loss_s3;
      frm_lpos_bit <= close_s3 && good_s3 && lpos_one_s3;
      frm_lpos_erased <= close_s3 && (!good_s3 || lpos_weak_s3);
    end
  end

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state <= {(NH * STW) {1'b0}};
      frm_d <= {(NH * DW) {1'b0}};
      frm_pitch <= {(NH * PW) {1'b0}};
    end else begin
      for (k = 0; k < NH; k = k + 1) begin
        if (head_s3 == k[HW-1:0]) begin
          frm_state[k*STW+:STW] <= word_next_s3[W_ST+:STW];
          frm_d[k*DW+:DW] <= word_next_s3[W_D+:DW];
          frm_pitch[k*PW+:PW] <= status_on_s3 ? word_next_s3[W_P+:PW] : {PW{1'b0}};
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_pitch_int
      assign frm_pitch_int[g*PINT_W+:PINT_W] = frm_pitch[g*PW+PFRAC+:PINT_W];
    end
  endgenerate

endmodule

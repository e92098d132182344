// Preamble qualifier of one lane. It watches each track's interpolants for the
// quarter-rate preamble tone in blocks of 16, reporting a miss whenever the
// search window (PRE_SEARCH) runs out, and after enough qualifying
// blocks it steps the NCO onto the tone's 45-degree points, loads the fine
// gain, and feeds the timing and gain loops data-aided errors until the tone
// ends, where it marks the fifth bit after the preamble. Per-track state is
// one packed word in a ring of four aligned with the interpolant's slot:
// stage A counts the word, stages B to D close a finished block and decide.
module rft_pqual #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    itr_valid,
    itr_track,
    itr_sample,
    itr_flags,
    itr_freq_state,
    agc_gain_state,
    lregs_trk_ctrl,
    lregs_pre_cfg,
    lregs_pre_search,
    lregs_sector_arm,
    pqual_search,
    pqual_acq,
    pqual_lock,
    pqual_gain_load,
    pqual_gain,
    pqual_gerr_valid,
    pqual_gerr_track,
    pqual_gerr,
    pqual_terr_valid,
    pqual_terr_track,
    pqual_terr,
    pqual_terr_freeze,
    pqual_step_valid,
    pqual_step,
    pqual_pre_mark,
    pqual_miss,
    pqual_tone_miss
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // states
  localparam integer ST_W = 2;
  localparam [ST_W-1:0] ST_OFF = 2'd0;
  localparam [ST_W-1:0] ST_SEARCH = 2'd1;
  localparam [ST_W-1:0] ST_ACQ = 2'd2;
  localparam [ST_W-1:0] ST_LOCK = 2'd3;

  // block sums
  localparam integer BLK_POS_W = 4;
  localparam integer SUM_W = X_W + 4;
  localparam integer IDX_W = 11;
  localparam integer GUARD = 4;
  localparam integer RING_N = 4;

  // The block that finds the tone must hold 3/16 to 5/16 of its energy in
  // its first four interpolants, and no magnitude above 9/64 of it. A block
  // in which the preamble starts after silence fails one or the other,
  // because the tone's first transition comes out about twice as large.
  localparam integer HEAD_W = X_W + 2;
  localparam integer PEAK_W = X_W;
  localparam [BLK_POS_W-1:0] HEAD_LAST = 4'd3;

  // acquisition: first error word, first end test and the limit, in bits
  localparam integer GUARD_END = 20;
  localparam integer LIMIT_LEAD = 16;
  localparam integer MARK_POS_OFS = 3;

  // The gain error of an interpolant waits for three more, because the
  // sync mark's first bits already raise the last preamble samples.
  localparam integer GQ_N = 3;
  localparam integer GQ_W = GERR_W + 1;

  // sector thresholds, tan 11.25 and tan 33.75 in units of 2^-8
  localparam integer TAN_W = 8;
  localparam [TAN_W-1:0] TAN_NARROW = 8'd51;
  localparam [TAN_W-1:0] TAN_WIDE = 8'd171;
  localparam integer CMP_W = SUM_W + TAN_W;

  // zero-gain start
  localparam integer LOG_W = 4;
  localparam integer MANT_W = 5;
  localparam integer RECIP_W = 12;
  localparam integer GAIN_AMP_W = FGAIN_W + PRE_AMP_W;
  localparam integer GAIN_PROD_W = GAIN_AMP_W + RECIP_W;
  localparam integer GAIN_SHIFT = 8;
  localparam [FGAIN_W-1:0] GAIN_MAX = {FGAIN_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // interpolant words as they leave the timing recovery
  input wire itr_valid;
  input wire [SLOT_W-1:0] itr_track;
  input wire [X_W-1:0] itr_sample;
  input wire [FLAG_W-1:0] itr_flags;
  input wire [TPL*PERIOD_W-1:0] itr_freq_state;

  // Register images. Only ENABLE, the PRE_CFG fields and the fine gain are
  // read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] agc_gain_state;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_pre_cfg;
  // only WINDOW of PRE_SEARCH is read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_pre_search;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TPL-1:0] lregs_sector_arm;

  // state levels
  output reg [TPL-1:0] pqual_search;
  output reg [TPL-1:0] pqual_acq;
  output reg [TPL-1:0] pqual_lock;

  // zero-gain start
  output reg [TPL-1:0] pqual_gain_load;
  output reg [TPL*FGAIN_W-1:0] pqual_gain;

  // data-aided errors
  output reg pqual_gerr_valid;
  output reg [SLOT_W-1:0] pqual_gerr_track;
  output reg [GERR_W-1:0] pqual_gerr;
  output reg pqual_terr_valid;
  output reg [SLOT_W-1:0] pqual_terr_track;
  output reg [TERR_W-1:0] pqual_terr;
  output reg pqual_terr_freeze;

  // zero-phase start and preamble end
  output reg [TPL-1:0] pqual_step_valid;
  output reg [ADJ_W-1:0] pqual_step;
  output reg [TPL-1:0] pqual_pre_mark;

  // tone search window
  output reg [TPL-1:0] pqual_miss;
  output reg [TPL-1:0] pqual_tone_miss;

  integer trk;
  genvar slot;

  // packed per-track state
  localparam integer S_ST = 0;
  localparam integer S_WAS_ON = S_ST + ST_W;
  localparam integer S_POS = S_WAS_ON + 1;
  localparam integer S_NQ = S_POS + BLK_POS_W;
  localparam integer S_I = S_NQ + PRE_DET_BLOCKS_W;
  localparam integer S_Q = S_I + SUM_W;
  localparam integer S_E = S_Q + SUM_W;
  localparam integer S_BFRZ = S_E + SUM_W;
  localparam integer S_N = S_BFRZ + 1;
  localparam integer S_M = S_N + IDX_W;
  localparam integer S_XPREV = S_M + 2;
  localparam integer S_FPREV = S_XPREV + X_W;
  localparam integer S_MDONE = S_FPREV + 1;
  localparam integer S_ENDED = S_MDONE + 1;
  localparam integer S_SECTOR = S_ENDED + 1;
  localparam integer S_GQ = S_SECTOR + 4;
  localparam integer S_WIN = S_GQ + GQ_N * GQ_W;
  localparam integer S_TMISS = S_WIN + PRE_SEARCH_WIN_W;
  localparam integer S_HEAD = S_TMISS + 1;
  localparam integer S_PEAK = S_HEAD + HEAD_W;
  localparam integer S_PULL = S_PEAK + PEAK_W;
  localparam integer S_FINE = S_PULL + 1;
  localparam integer STATE_W = S_FINE + 1;

  // ------------------------------------------------------- stage A: images
  wire [TPL-1:0] pqual_sel_a;

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_sel
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign pqual_sel_a[slot] = itr_track == SLOT_ID;
    end
  endgenerate

  reg [  TPL-1:0] pqual_arm_pend;
  reg             pqual_on_a;
  reg             pqual_arm_pend_a;
  reg [REG_W-1:0] pqual_cfg_a;
  reg             pqual_mark_a;

  always @* begin
    pqual_on_a = 1'b0;
    pqual_arm_pend_a = 1'b0;
    pqual_cfg_a = {REG_W{1'b0}};
    pqual_mark_a = 1'b0;
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      pqual_on_a = pqual_on_a | (pqual_sel_a[trk] & lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE] &
          lregs_pre_cfg[trk*REG_W+F_PRE_QUAL_EN]);
      pqual_arm_pend_a = pqual_arm_pend_a | (pqual_sel_a[trk] & pqual_arm_pend[trk]);
      pqual_cfg_a = pqual_cfg_a | ({REG_W{pqual_sel_a[trk]}} & lregs_pre_cfg[trk*REG_W+:REG_W]);
      pqual_mark_a = pqual_mark_a | (pqual_sel_a[trk] & pqual_pre_mark[trk]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pqual_arm_pend <= {TPL{1'b0}};
    else pqual_arm_pend <= lregs_sector_arm | (pqual_arm_pend & ~pqual_sel_a);
  end

  wire [PRE_LEN_W-1:0] pqual_len_a = pqual_cfg_a[F_PRE_LEN+:PRE_LEN_W];
  wire [PRE_DET_BLOCKS_W-1:0] pqual_nblk_a = pqual_cfg_a[F_PRE_DET_BLOCKS+:PRE_DET_BLOCKS_W];
  wire [PRE_ACQ_LEN_W-1:0] pqual_acq_len_a = pqual_cfg_a[F_PRE_ACQ_LEN+:PRE_ACQ_LEN_W];
  wire [PRE_AMP_W-1:0] pqual_amp_a = pqual_cfg_a[F_PRE_AMP+:PRE_AMP_W];

  // The ring holds one state word per slot. Entry 0 is the slot at the
  // input (stage A), entries 1 to 3 follow it through stages B to D.
  reg [RING_N*STATE_W-1:0] pqual_ring;
  wire [STATE_W-1:0] pqual_state_a = pqual_ring[0+:STATE_W];
  wire [STATE_W-1:0] pqual_state_d = pqual_ring[(RING_N-1)*STATE_W+:STATE_W];

  wire [ST_W-1:0] pqual_st_ra = pqual_state_a[S_ST+:ST_W];
  wire pqual_was_on_ra = pqual_state_a[S_WAS_ON];
  wire [BLK_POS_W-1:0] pqual_pos_ra = pqual_state_a[S_POS+:BLK_POS_W];
  wire [PRE_DET_BLOCKS_W-1:0] pqual_nq_ra = pqual_state_a[S_NQ+:PRE_DET_BLOCKS_W];
  wire [SUM_W-1:0] pqual_i_ra = pqual_state_a[S_I+:SUM_W];
  wire [SUM_W-1:0] pqual_q_ra = pqual_state_a[S_Q+:SUM_W];
  wire [SUM_W-1:0] pqual_e_ra = pqual_state_a[S_E+:SUM_W];
  wire pqual_bfrz_ra = pqual_state_a[S_BFRZ];
  wire [IDX_W-1:0] pqual_n_ra = pqual_state_a[S_N+:IDX_W];
  wire [1:0] pqual_m_ra = pqual_state_a[S_M+:2];
  wire [X_W-1:0] pqual_xprev_ra = pqual_state_a[S_XPREV+:X_W];
  wire pqual_fprev_ra = pqual_state_a[S_FPREV];
  wire pqual_mdone_ra = pqual_state_a[S_MDONE];
  wire pqual_ended_ra = pqual_state_a[S_ENDED];
  wire [3:0] pqual_sector_ra = pqual_state_a[S_SECTOR+:4];
  wire [GQ_N*GQ_W-1:0] pqual_gq_ra = pqual_state_a[S_GQ+:GQ_N*GQ_W];
  wire [PRE_SEARCH_WIN_W-1:0] pqual_win_ra = pqual_state_a[S_WIN+:PRE_SEARCH_WIN_W];
  wire pqual_tmiss_ra = pqual_state_a[S_TMISS];
  wire [HEAD_W-1:0] pqual_head_ra = pqual_state_a[S_HEAD+:HEAD_W];
  wire [PEAK_W-1:0] pqual_peak_ra = pqual_state_a[S_PEAK+:PEAK_W];
  wire pqual_pull_ra = pqual_state_a[S_PULL];
  wire pqual_fine_ra = pqual_state_a[S_FINE];

  // ---------------------------------------------------- stage A: the word
  wire pqual_arm_a = pqual_on_a & (pqual_arm_pend_a | ~pqual_was_on_ra);
  wire [ST_W-1:0] pqual_st0_a = !pqual_on_a ? ST_OFF : (pqual_arm_a ? ST_SEARCH : pqual_st_ra);
  wire pqual_clear_a = ~pqual_on_a | pqual_arm_a;

  wire [BLK_POS_W-1:0] pqual_pos0_a = pqual_clear_a ? {BLK_POS_W{1'b0}} : pqual_pos_ra;
  wire [SUM_W-1:0] pqual_i0_a = pqual_clear_a ? {SUM_W{1'b0}} : pqual_i_ra;
  wire [SUM_W-1:0] pqual_q0_a = pqual_clear_a ? {SUM_W{1'b0}} : pqual_q_ra;
  wire [SUM_W-1:0] pqual_e0_a = pqual_clear_a ? {SUM_W{1'b0}} : pqual_e_ra;
  wire pqual_bfrz0_a = ~pqual_clear_a & pqual_bfrz_ra;
  wire [PRE_DET_BLOCKS_W-1:0] pqual_nq0_a = pqual_clear_a ? {PRE_DET_BLOCKS_W{1'b0}} : pqual_nq_ra;
  wire [IDX_W-1:0] pqual_n0_a = pqual_clear_a ? {IDX_W{1'b0}} : pqual_n_ra;
  wire pqual_mdone0_a = ~pqual_clear_a & pqual_mdone_ra;
  wire pqual_ended0_a = ~pqual_clear_a & pqual_ended_ra;
  wire pqual_mark0_a = ~pqual_clear_a & pqual_mark_a;
  wire [PRE_SEARCH_WIN_W-1:0] pqual_win0_a = pqual_clear_a ? {PRE_SEARCH_WIN_W{1'b0}} :
      pqual_win_ra;
  wire [HEAD_W-1:0] pqual_head0_a = pqual_clear_a ? {HEAD_W{1'b0}} : pqual_head_ra;
  wire [PEAK_W-1:0] pqual_peak0_a = pqual_clear_a ? {PEAK_W{1'b0}} : pqual_peak_ra;
  wire pqual_pull0_a = ~pqual_clear_a & pqual_pull_ra;
  wire pqual_fine0_a = ~pqual_clear_a & pqual_fine_ra;

  // TONE_MISS outlives OFF and only an arming clears it.
  wire pqual_tmiss0_a = ~pqual_arm_a & pqual_tmiss_ra;

  wire pqual_frz_a = itr_flags[FLAG_FREEZE];
  wire signed [SUM_W-1:0] pqual_x_a = {{(SUM_W - X_W) {itr_sample[X_W-1]}}, itr_sample};
  wire signed [SUM_W-1:0] pqual_xneg_a = -pqual_x_a;
  wire [SUM_W-1:0] pqual_xabs_a = itr_sample[X_W-1] ? pqual_xneg_a : pqual_x_a;

  // search: block sums
  wire pqual_search_a = itr_valid & (pqual_st0_a == ST_SEARCH);
  wire [1:0] pqual_phase_a = pqual_pos0_a[1:0];
  wire [SUM_W-1:0] pqual_i_add_a = pqual_phase_a[0] ? {SUM_W{1'b0}} :
      (pqual_phase_a[1] ? pqual_xneg_a : pqual_x_a);
  wire [SUM_W-1:0] pqual_q_add_a = !pqual_phase_a[0] ? {SUM_W{1'b0}} :
      (pqual_phase_a[1] ? pqual_xneg_a : pqual_x_a);
  wire [SUM_W-1:0] pqual_i_sum_a = pqual_i0_a + pqual_i_add_a;
  wire [SUM_W-1:0] pqual_q_sum_a = pqual_q0_a + pqual_q_add_a;
  wire [SUM_W-1:0] pqual_e_sum_a = pqual_e0_a + pqual_xabs_a;
  wire pqual_bfrz_sum_a = pqual_bfrz0_a | pqual_frz_a;
  wire pqual_blk_end_a = pqual_search_a & (&pqual_pos0_a);
  wire pqual_head_end_a = pqual_search_a & (pqual_pos0_a == HEAD_LAST);
  wire [PEAK_W-1:0] pqual_xmag_a = pqual_xabs_a[PEAK_W-1:0];
  wire [PEAK_W-1:0] pqual_peak_sum_a = ((pqual_pos0_a == {BLK_POS_W{1'b0}}) ||
      (pqual_xmag_a > pqual_peak0_a)) ? pqual_xmag_a : pqual_peak0_a;

  // acquisition: known preamble values and errors
  wire [IDX_W-1:0] pqual_nblk16_a = {{(IDX_W - PRE_DET_BLOCKS_W - 4) {1'b0}}, pqual_nblk_a, 4'h0} +
      {{(IDX_W - 5) {1'b0}}, 5'd16};
  wire [IDX_W-1:0] pqual_err_first_a = pqual_nblk16_a + GUARD[IDX_W-1:0];
  wire [IDX_W-1:0] pqual_test_first_a = pqual_nblk16_a + GUARD_END[IDX_W-1:0];
  wire [IDX_W-1:0] pqual_gear_n_a = pqual_nblk16_a +
      {{(IDX_W - PRE_ACQ_LEN_W - 2) {1'b0}}, pqual_acq_len_a, 2'b00};
  wire [IDX_W-1:0] pqual_limit_n_a = {{(IDX_W - PRE_LEN_W) {1'b0}}, pqual_len_a} +
      LIMIT_LEAD[IDX_W-1:0];

  wire pqual_count_a = itr_valid & ((pqual_st0_a == ST_ACQ) | (pqual_st0_a == ST_LOCK));
  wire [1:0] pqual_pat_a = pqual_n0_a[1:0] + pqual_m_ra;
  wire pqual_dnew_a = ~pqual_pat_a[1];
  wire pqual_dold_a = pqual_pat_a[1] ^ pqual_pat_a[0];
  wire signed [TERR_W-1:0] pqual_x12_a = {{(TERR_W - X_W) {itr_sample[X_W-1]}}, itr_sample};
  wire signed [TERR_W-1:0] pqual_p12_a = {{(TERR_W - X_W) {pqual_xprev_ra[X_W-1]}}, pqual_xprev_ra};
  wire signed [TERR_W-1:0] pqual_dx_a = pqual_dnew_a ? pqual_x12_a : -pqual_x12_a;
  wire signed [TERR_W-1:0] pqual_terr_full_a = (pqual_dold_a ? pqual_x12_a : -pqual_x12_a) -
      (pqual_dnew_a ? pqual_p12_a : -pqual_p12_a);

  // The fine gear divides the timing error by four, rounded half to even
  // like the gain error, so that the loop does not follow the interpolator's
  // timing ripple on the tone at 80 Mb/s.
  wire signed [TERR_W-1:0] pqual_terr_quarter_a = pqual_terr_full_a >>> 2;
  wire pqual_terr_up_a = pqual_terr_full_a[1] & (pqual_terr_full_a[0] | pqual_terr_full_a[2]);
  wire signed [TERR_W-1:0] pqual_terr_q_a = pqual_terr_quarter_a +
      {{(TERR_W - 1) {1'b0}}, pqual_terr_up_a};
  // The gain error fits GERR_W bits, so the top bit only repeats the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TERR_W-1:0] pqual_gerr_wide_a = pqual_dx_a - $signed(
      {{(TERR_W - PRE_AMP_W) {1'b0}}, pqual_amp_a}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // end of the tone
  wire signed [TERR_W-1:0] pqual_gone_level_a = $signed(
      {{(TERR_W - PRE_AMP_W + 2) {1'b0}}, pqual_amp_a[PRE_AMP_W-1:2]}
  );
  wire pqual_in_acq_a = pqual_count_a & (pqual_st0_a == ST_ACQ);
  wire pqual_gone_a = pqual_in_acq_a & (pqual_n0_a >= pqual_test_first_a) & ~pqual_frz_a &
      (pqual_dx_a < pqual_gone_level_a);
  wire pqual_limit_a = pqual_in_acq_a & (pqual_n0_a >= pqual_limit_n_a);
  wire pqual_to_lock_a = pqual_gone_a | pqual_limit_a;
  wire pqual_err_a = pqual_in_acq_a & (pqual_n0_a >= pqual_err_first_a) & ~pqual_to_lock_a;

  // Pull-in test. In ACQ the I and Q fields sum the quarter timing and gain
  // errors of a block, and the first word of the next block judges them.
  // The sums are added in stage B, because the PRE_AMP path through the
  // error and its rounding leaves no room for a third adder in stage A.
  wire pqual_blk_start_a = pqual_in_acq_a & (pqual_n0_a[3:0] == 4'h0) &
      (pqual_n0_a >= pqual_err_first_a);
  wire [SUM_W-1:0] pqual_tsum_abs_a = pqual_i0_a[SUM_W-1] ? -pqual_i0_a : pqual_i0_a;
  wire [SUM_W-1:0] pqual_gsum_abs_a = pqual_q0_a[SUM_W-1] ? -pqual_q0_a : pqual_q0_a;
  wire pqual_pulled_a = ~pqual_bfrz0_a &
      (pqual_tsum_abs_a <= {{(SUM_W - PRE_AMP_W + 1) {1'b0}}, pqual_amp_a[PRE_AMP_W-1:1]}) &
      (pqual_gsum_abs_a <= {{(SUM_W - PRE_AMP_W + 2) {1'b0}}, pqual_amp_a[PRE_AMP_W-1:2]});
  wire pqual_pull_next_a = pqual_blk_start_a ? pqual_pulled_a : pqual_pull0_a;
  wire pqual_fine_set_a = pqual_fine0_a | (pqual_blk_start_a & pqual_pull0_a & pqual_pulled_a);

  // coarse gear until two pulled-in blocks in a row, or ACQ_LEN at most
  wire pqual_fine_a = pqual_fine_set_a | (pqual_n0_a >= pqual_gear_n_a);
  wire signed [TERR_W-1:0] pqual_terr_a = pqual_fine_a ? pqual_terr_q_a : pqual_terr_full_a;

  // The fine gear divides the gain error by four, rounded half to even,
  // because a floor would leave the gain loop 1.5 LSBs of PRE_AMP high.
  wire [GERR_W-1:0] pqual_gerr_quarter_a = {pqual_gerr_wide_a[GERR_W], pqual_gerr_wide_a[GERR_W:2]};
  wire pqual_gerr_up_a = pqual_gerr_wide_a[1] & (pqual_gerr_wide_a[0] | pqual_gerr_wide_a[2]);
  wire [GERR_W-1:0] pqual_gerr_q_a = pqual_gerr_quarter_a + {{(GERR_W - 1) {1'b0}}, pqual_gerr_up_a};
  wire [GERR_W-1:0] pqual_gerr_gear_a = pqual_fine_a ? pqual_gerr_q_a :
      pqual_gerr_wide_a[GERR_W-1:0];

  // block sums of the pull-in test, cleared here and added to in stage B
  wire [SUM_W-1:0] pqual_tsum_a = pqual_blk_start_a ? {SUM_W{1'b0}} : pqual_i0_a;
  wire [SUM_W-1:0] pqual_gsum_a = pqual_blk_start_a ? {SUM_W{1'b0}} : pqual_q0_a;
  wire pqual_sfrz_a = (~pqual_blk_start_a & pqual_bfrz0_a) | (pqual_err_a & pqual_frz_a);

  // gain errors of the last three interpolants, the oldest on top
  wire [GQ_N*GQ_W-1:0] pqual_gq0_a = pqual_clear_a ? {(GQ_N * GQ_W) {1'b0}} : pqual_gq_ra;
  wire [GQ_W-1:0] pqual_gq_new_a = {pqual_err_a & ~pqual_frz_a, pqual_gerr_gear_a};
  wire [GQ_W-1:0] pqual_gq_old_a = pqual_gq0_a[(GQ_N-1)*GQ_W+:GQ_W];
  wire pqual_gq_send_a = pqual_in_acq_a & ~pqual_to_lock_a & pqual_gq_old_a[GERR_W];
  reg [GQ_N*GQ_W-1:0] pqual_gq_next_a;
  always @* begin
    if (pqual_in_acq_a && pqual_to_lock_a) pqual_gq_next_a = {(GQ_N * GQ_W) {1'b0}};
    else if (pqual_in_acq_a) pqual_gq_next_a = {pqual_gq0_a[0+:(GQ_N-1)*GQ_W], pqual_gq_new_a};
    else pqual_gq_next_a = pqual_gq0_a;
  end

  // preamble end: the mark goes on mark bit 4, whose predecessor has the
  // pattern position of mark bit 3
  wire [1:0] pqual_mark_pat_a = pqual_len_a[1:0] + MARK_POS_OFS[1:0];
  wire pqual_ended_now_a = pqual_ended0_a | pqual_to_lock_a;
  wire pqual_mark_set_a = pqual_count_a & ~pqual_mdone0_a & ~pqual_mark0_a &
      ((pqual_ended_now_a & (pqual_pat_a == pqual_mark_pat_a)) | pqual_limit_a);
  wire pqual_mark_clear_a = itr_valid & pqual_mark0_a;
  wire [IDX_W-1:0] pqual_n_inc_a = (&pqual_n0_a) ? pqual_n0_a : pqual_n0_a + 1'b1;

  // error words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_terr_valid <= 1'b0;
      pqual_terr_track <= {SLOT_W{1'b0}};
      pqual_terr <= {TERR_W{1'b0}};
      pqual_terr_freeze <= 1'b0;
      pqual_gerr_valid <= 1'b0;
      pqual_gerr_track <= {SLOT_W{1'b0}};
      pqual_gerr <= {GERR_W{1'b0}};
    end else begin
      pqual_terr_valid <= pqual_err_a;
      pqual_terr_track <= itr_track;
      pqual_terr <= pqual_err_a ? pqual_terr_a : {TERR_W{1'b0}};
      pqual_terr_freeze <= pqual_err_a & (pqual_frz_a | pqual_fprev_ra);
      pqual_gerr_valid <= pqual_gq_send_a;
      pqual_gerr_track <= itr_track;
      pqual_gerr <= pqual_gq_send_a ? pqual_gq_old_a[GERR_W-1:0] : {GERR_W{1'b0}};
    end
  end

  // preamble-end marks
  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_mark
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pqual_pre_mark[slot] <= 1'b0;
        end else if (pqual_sel_a[slot]) begin
          pqual_pre_mark[slot] <= (pqual_mark0_a & ~pqual_mark_clear_a) | pqual_mark_set_a;
        end
      end
    end
  endgenerate

  // next state of the slot, into ring entry 1
  reg [STATE_W-1:0] pqual_state_next_a;
  always @* begin
    pqual_state_next_a = {STATE_W{1'b0}};
    pqual_state_next_a[S_ST+:ST_W] = pqual_to_lock_a ? ST_LOCK : pqual_st0_a;
    pqual_state_next_a[S_WAS_ON] = pqual_on_a;
    pqual_state_next_a[S_POS+:BLK_POS_W] = pqual_search_a ? pqual_pos0_a + 1'b1 : pqual_pos0_a;
    pqual_state_next_a[S_NQ+:PRE_DET_BLOCKS_W] = pqual_nq0_a;
    if (pqual_blk_end_a) begin
      pqual_state_next_a[S_I+:SUM_W] = {SUM_W{1'b0}};
      pqual_state_next_a[S_Q+:SUM_W] = {SUM_W{1'b0}};
    end else if (pqual_search_a) begin
      pqual_state_next_a[S_I+:SUM_W] = pqual_i_sum_a;
      pqual_state_next_a[S_Q+:SUM_W] = pqual_q_sum_a;
    end else if (pqual_in_acq_a) begin
      pqual_state_next_a[S_I+:SUM_W] = pqual_tsum_a;
      pqual_state_next_a[S_Q+:SUM_W] = pqual_gsum_a;
    end else begin
      pqual_state_next_a[S_I+:SUM_W] = pqual_i0_a;
      pqual_state_next_a[S_Q+:SUM_W] = pqual_q0_a;
    end
    pqual_state_next_a[S_E+:SUM_W] = pqual_blk_end_a ? {SUM_W{1'b0}} :
        (pqual_search_a ? pqual_e_sum_a : pqual_e0_a);
    if (pqual_in_acq_a) pqual_state_next_a[S_BFRZ] = pqual_sfrz_a;
    else
      pqual_state_next_a[S_BFRZ] = ~pqual_blk_end_a &
          (pqual_search_a ? pqual_bfrz_sum_a : pqual_bfrz0_a);
    pqual_state_next_a[S_N+:IDX_W] = pqual_count_a ? pqual_n_inc_a : pqual_n0_a;
    pqual_state_next_a[S_M+:2] = pqual_m_ra;
    pqual_state_next_a[S_XPREV+:X_W] = itr_valid ? itr_sample : pqual_xprev_ra;
    pqual_state_next_a[S_FPREV] = itr_valid ? pqual_frz_a : pqual_fprev_ra;
    pqual_state_next_a[S_MDONE] = pqual_mdone0_a | pqual_mark_clear_a;
    pqual_state_next_a[S_ENDED] = pqual_ended0_a | (pqual_count_a & pqual_to_lock_a);
    pqual_state_next_a[S_SECTOR+:4] = pqual_sector_ra;
    pqual_state_next_a[S_GQ+:GQ_N*GQ_W] = pqual_gq_next_a;
    pqual_state_next_a[S_WIN+:PRE_SEARCH_WIN_W] = pqual_win0_a;
    pqual_state_next_a[S_TMISS] = pqual_tmiss0_a;
    pqual_state_next_a[S_HEAD+:HEAD_W] = pqual_head_end_a ? pqual_e_sum_a[HEAD_W-1:0] :
        pqual_head0_a;
    pqual_state_next_a[S_PEAK+:PEAK_W] = pqual_search_a ? pqual_peak_sum_a : pqual_peak0_a;
    pqual_state_next_a[S_PULL] = pqual_pull_next_a;
    pqual_state_next_a[S_FINE] = pqual_fine_set_a;
  end

  // OFF with every field zero
  localparam [STATE_W-1:0] RESET_STATE = {STATE_W{1'b0}};

  // quarter errors of the word, for the block sums in stage B
  reg pqual_sum_add_b;
  reg [TERR_W-1:0] pqual_terr_q_b;
  reg [GERR_W-1:0] pqual_gerr_q_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pqual_sum_add_b <= 1'b0;
    else pqual_sum_add_b <= pqual_err_a;
  end

  always @(posedge clk) begin
    pqual_terr_q_b <= pqual_terr_q_a;
    pqual_gerr_q_b <= pqual_gerr_q_a;
  end

  wire [STATE_W-1:0] pqual_state_b = pqual_ring[STATE_W+:STATE_W];
  wire [SUM_W-1:0] pqual_tsum_b = pqual_state_b[S_I+:SUM_W] + (pqual_sum_add_b ?
      {{(SUM_W - TERR_W) {pqual_terr_q_b[TERR_W-1]}}, pqual_terr_q_b} : {SUM_W{1'b0}});
  wire [SUM_W-1:0] pqual_gsum_b = pqual_state_b[S_Q+:SUM_W] + (pqual_sum_add_b ?
      {{(SUM_W - GERR_W) {pqual_gerr_q_b[GERR_W-1]}}, pqual_gerr_q_b} : {SUM_W{1'b0}});
  reg [STATE_W-1:0] pqual_state_next_b;
  always @* begin
    pqual_state_next_b = pqual_state_b;
    pqual_state_next_b[S_I+:SUM_W] = pqual_tsum_b;
    pqual_state_next_b[S_Q+:SUM_W] = pqual_gsum_b;
  end

  // ring entry 3 only carries the slot's state
  wire [RING_N*STATE_W-1:0] pqual_ring_next;
  genvar stage;
  generate
    for (stage = 3; stage < RING_N; stage = stage + 1) begin : g_ring
      assign pqual_ring_next[stage*STATE_W+:STATE_W] = pqual_ring[(stage-1)*STATE_W+:STATE_W];
    end
  endgenerate
  assign pqual_ring_next[STATE_W+:STATE_W]   = pqual_state_next_a;
  assign pqual_ring_next[2*STATE_W+:STATE_W] = pqual_state_next_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pqual_ring <= {RING_N{RESET_STATE}};
    else pqual_ring <= pqual_ring_next;
  end

  // finished block
  reg pqual_blk_b;
  reg [SLOT_W-1:0] pqual_track_b;
  reg [SUM_W-1:0] pqual_fi_b;
  reg [SUM_W-1:0] pqual_fq_b;
  reg [SUM_W-1:0] pqual_fe_b;
  reg [HEAD_W-1:0] pqual_head_b;
  reg [PEAK_W-1:0] pqual_peak_b;
  reg pqual_ffrz_b;
  reg [PRE_DET_BLOCKS_W-1:0] pqual_nblk_b;
  reg [PRE_AMP_W-1:0] pqual_amp_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_blk_b   <= 1'b0;
      pqual_track_b <= {SLOT_W{1'b0}};
    end else begin
      pqual_blk_b   <= pqual_blk_end_a;
      pqual_track_b <= itr_track;
    end
  end

  always @(posedge clk) begin
    pqual_fi_b   <= pqual_i_sum_a;
    pqual_fq_b   <= pqual_q_sum_a;
    pqual_fe_b   <= pqual_e_sum_a;
    pqual_head_b <= pqual_head0_a;
    pqual_peak_b <= pqual_peak_sum_a;
    pqual_ffrz_b <= pqual_bfrz_sum_a;
    pqual_nblk_b <= pqual_nblk_a;
    pqual_amp_b  <= pqual_amp_a;
  end

  // ------------------------------------------- stage B: magnitudes of I and Q
  wire [SUM_W-1:0] pqual_ai_b = pqual_fi_b[SUM_W-1] ? -pqual_fi_b : pqual_fi_b;
  wire [SUM_W-1:0] pqual_aq_b = pqual_fq_b[SUM_W-1] ? -pqual_fq_b : pqual_fq_b;
  wire pqual_i_big_b = pqual_ai_b >= pqual_aq_b;

  reg pqual_blk_c;
  reg [SLOT_W-1:0] pqual_track_c;
  reg [SUM_W-1:0] pqual_ai_c;
  reg [SUM_W-1:0] pqual_aq_c;
  reg [SUM_W-1:0] pqual_max_c;
  reg [SUM_W-1:0] pqual_min_c;
  reg pqual_ineg_c;
  reg pqual_qneg_c;
  reg [SUM_W-1:0] pqual_fe_c;
  reg [HEAD_W-1:0] pqual_head_c;
  reg [PEAK_W-1:0] pqual_peak_c;
  reg pqual_ffrz_c;
  reg [PRE_DET_BLOCKS_W-1:0] pqual_nblk_c;
  reg [PRE_AMP_W-1:0] pqual_amp_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_blk_c   <= 1'b0;
      pqual_track_c <= {SLOT_W{1'b0}};
    end else begin
      pqual_blk_c   <= pqual_blk_b;
      pqual_track_c <= pqual_track_b;
    end
  end

  always @(posedge clk) begin
    pqual_ai_c   <= pqual_ai_b;
    pqual_aq_c   <= pqual_aq_b;
    pqual_max_c  <= pqual_i_big_b ? pqual_ai_b : pqual_aq_b;
    pqual_min_c  <= pqual_i_big_b ? pqual_aq_b : pqual_ai_b;
    pqual_ineg_c <= pqual_fi_b[SUM_W-1];
    pqual_qneg_c <= pqual_fq_b[SUM_W-1];
    pqual_fe_c   <= pqual_fe_b;
    pqual_head_c <= pqual_head_b;
    pqual_peak_c <= pqual_peak_b;
    pqual_ffrz_c <= pqual_ffrz_b;
    pqual_nblk_c <= pqual_nblk_b;
    pqual_amp_c  <= pqual_amp_b;
  end

  // ------------------------------------- stage C: amplitude, test and sector
  // The low three bits of 3 * min fall off the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W+1:0] pqual_min3_c = {2'b00, pqual_min_c} + {1'b0, pqual_min_c, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] pqual_mag_c = pqual_max_c + pqual_min3_c[SUM_W+1:3];
  wire pqual_qualify_c = ({pqual_mag_c, 1'b0} >= {1'b0, pqual_fe_c}) &
      ({1'b0, pqual_mag_c} >= {{(SUM_W - PRE_AMP_W) {1'b0}}, pqual_amp_c, 1'b0}) &
      (|pqual_mag_c) & ~pqual_ffrz_c;
  wire [SUM_W+2:0] pqual_e3_c = {3'b000, pqual_fe_c} + {2'b00, pqual_fe_c, 1'b0};
  wire [SUM_W+2:0] pqual_e5_c = {3'b000, pqual_fe_c} + {1'b0, pqual_fe_c, 2'b00};
  wire [SUM_W+2:0] pqual_head16_c = {1'b0, pqual_head_c, 4'h0};
  wire [SUM_W+3:0] pqual_e9_c = {4'h0, pqual_fe_c} + {1'b0, pqual_fe_c, 3'b000};
  wire [SUM_W+3:0] pqual_peak64_c = {{(SUM_W - PEAK_W - 2) {1'b0}}, pqual_peak_c, 6'd0};
  wire pqual_even_c = (pqual_head16_c >= pqual_e3_c) & (pqual_head16_c <= pqual_e5_c) &
      (pqual_peak64_c <= pqual_e9_c);

  wire [CMP_W-1:0] pqual_i256_c = {pqual_ai_c, {TAN_W{1'b0}}};
  wire [CMP_W-1:0] pqual_q256_c = {pqual_aq_c, {TAN_W{1'b0}}};
  wire [CMP_W-1:0] pqual_i51_c = pqual_ai_c * TAN_NARROW;
  wire [CMP_W-1:0] pqual_q51_c = pqual_aq_c * TAN_NARROW;
  wire [CMP_W-1:0] pqual_i171_c = pqual_ai_c * TAN_WIDE;
  wire [CMP_W-1:0] pqual_q171_c = pqual_aq_c * TAN_WIDE;
  wire [2:0] pqual_fold_c = {2'b00, pqual_i256_c > pqual_q51_c} +
      {2'b00, pqual_i256_c > pqual_q171_c} + {2'b00, pqual_i171_c >= pqual_q256_c} +
      {2'b00, pqual_i51_c >= pqual_q256_c};

  reg [3:0] pqual_sector_c;
  always @* begin
    case ({
      pqual_ineg_c, pqual_qneg_c
    })
      2'b00:   pqual_sector_c = {1'b0, pqual_fold_c};
      2'b01:   pqual_sector_c = 4'd8 - {1'b0, pqual_fold_c};
      2'b11:   pqual_sector_c = 4'd8 + {1'b0, pqual_fold_c};
      default: pqual_sector_c = 4'd0 - {1'b0, pqual_fold_c};
    endcase
  end

  // forward step of k quarter bits onto the 45-degree points
  wire [1:0] pqual_k_c = 2'd2 - pqual_sector_c[1:0];
  // s + k - 2 is a multiple of four, so only its upper bits carry m.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] pqual_grid_c = pqual_sector_c + {2'b00, pqual_k_c} - 4'd2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg pqual_blk_d;
  reg [SLOT_W-1:0] pqual_track_d;
  reg pqual_qualify_d;
  reg pqual_even_d;
  reg [1:0] pqual_k_d;
  reg [1:0] pqual_m_d;
  reg [3:0] pqual_sector_d;
  reg [SUM_W-1:0] pqual_mag_d;
  reg [PRE_DET_BLOCKS_W-1:0] pqual_nblk_d;
  reg [PRE_AMP_W-1:0] pqual_amp_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_blk_d   <= 1'b0;
      pqual_track_d <= {SLOT_W{1'b0}};
    end else begin
      pqual_blk_d   <= pqual_blk_c;
      pqual_track_d <= pqual_track_c;
    end
  end

  always @(posedge clk) begin
    pqual_qualify_d <= pqual_qualify_c;
    pqual_even_d <= pqual_even_c;
    pqual_k_d <= pqual_k_c;
    pqual_m_d <= pqual_grid_c[3:2];
    pqual_sector_d <= pqual_sector_c;
    pqual_mag_d <= pqual_mag_c;
    pqual_nblk_d <= pqual_nblk_c;
    pqual_amp_d <= pqual_amp_c;
  end

  // --------------------------------------------- stage D: the tone decision
  wire [ST_W-1:0] pqual_st_rd = pqual_state_d[S_ST+:ST_W];
  wire [PRE_DET_BLOCKS_W-1:0] pqual_nq_rd = pqual_state_d[S_NQ+:PRE_DET_BLOCKS_W];
  wire [3:0] pqual_sector_rd = pqual_state_d[S_SECTOR+:4];
  wire [PRE_SEARCH_WIN_W-1:0] pqual_win_rd = pqual_state_d[S_WIN+:PRE_SEARCH_WIN_W];
  wire pqual_tmiss_rd = pqual_state_d[S_TMISS];

  // A row of blocks must keep its phase: a tone drifts by less than a
  // sector per block at 1% offset, while random data jumps about.
  wire pqual_qual_blk_d = pqual_blk_d & pqual_qualify_d;
  wire [3:0] pqual_sector_step_d = pqual_sector_d - pqual_sector_rd;
  wire pqual_steady_d = (pqual_nq_rd == {PRE_DET_BLOCKS_W{1'b0}}) |
      (pqual_sector_step_d == 4'd0) | (pqual_sector_step_d == 4'd1) | (pqual_sector_step_d == 4'd15);
  wire pqual_last_d = pqual_nq_rd == pqual_nblk_d;
  wire pqual_detect_d = pqual_qual_blk_d & pqual_steady_d & pqual_last_d & pqual_even_d;
  wire [IDX_W-1:0] pqual_nblk16_d = {
    {(IDX_W - PRE_DET_BLOCKS_W - 4) {1'b0}}, pqual_nblk_d, 4'h0
  } + {{(IDX_W - 5) {1'b0}}, 5'd16};

  // Tone search window: a block that ends in SEARCH without the tone counts,
  // and the block that reaches WINDOW closes the window and opens the next.
  wire [TPL-1:0] pqual_sel_d;
  reg [PRE_SEARCH_WIN_W-1:0] pqual_window_d;
  always @* begin
    pqual_window_d = {PRE_SEARCH_WIN_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      pqual_window_d = pqual_window_d | ({PRE_SEARCH_WIN_W{pqual_sel_d[trk]}} &
          lregs_pre_search[trk*REG_W+F_PRE_SEARCH_WIN+:PRE_SEARCH_WIN_W]);
    end
  end

  wire [PRE_SEARCH_WIN_W:0] pqual_win_inc_d = {1'b0, pqual_win_rd} + 1'b1;
  wire pqual_win_count_d = pqual_blk_d & ~pqual_detect_d;
  wire pqual_miss_d = pqual_win_count_d & (|pqual_window_d) &
      (pqual_win_inc_d >= {1'b0, pqual_window_d});
  wire [PRE_SEARCH_WIN_W-1:0] pqual_win_next_d = (pqual_detect_d | pqual_miss_d) ?
      {PRE_SEARCH_WIN_W{1'b0}} : (pqual_win_count_d ? pqual_win_inc_d[PRE_SEARCH_WIN_W-1:0] :
      pqual_win_rd);
  wire pqual_tmiss_next_d = ~pqual_detect_d & (pqual_tmiss_rd | pqual_miss_d);

  reg [ST_W-1:0] pqual_st_next_d;
  reg [PRE_DET_BLOCKS_W-1:0] pqual_nq_next_d;
  always @* begin
    pqual_st_next_d = pqual_st_rd;
    pqual_nq_next_d = pqual_nq_rd;
    if (pqual_detect_d) begin
      pqual_st_next_d = ST_ACQ;
      pqual_nq_next_d = {PRE_DET_BLOCKS_W{1'b0}};
    end else if (pqual_qual_blk_d && pqual_steady_d) begin
      // an uneven last block leaves the count for the next one
      if (!pqual_last_d) pqual_nq_next_d = pqual_nq_rd + 1'b1;
    end else if (pqual_qual_blk_d) begin
      pqual_nq_next_d = {{(PRE_DET_BLOCKS_W - 1) {1'b0}}, 1'b1};
    end else if (pqual_blk_d) begin
      pqual_nq_next_d = {PRE_DET_BLOCKS_W{1'b0}};
    end
  end

  // back into ring entry 0
  reg [STATE_W-1:0] pqual_state_next_d;
  always @* begin
    pqual_state_next_d = pqual_state_d;
    pqual_state_next_d[S_ST+:ST_W] = pqual_st_next_d;
    pqual_state_next_d[S_NQ+:PRE_DET_BLOCKS_W] = pqual_nq_next_d;
    if (pqual_detect_d) begin
      pqual_state_next_d[S_N+:IDX_W] = pqual_nblk16_d;
      pqual_state_next_d[S_M+:2] = pqual_m_d;
    end
    if (pqual_qual_blk_d) pqual_state_next_d[S_SECTOR+:4] = pqual_sector_d;
    pqual_state_next_d[S_WIN+:PRE_SEARCH_WIN_W] = pqual_win_next_d;
    pqual_state_next_d[S_TMISS] = pqual_tmiss_next_d;
  end

  assign pqual_ring_next[0+:STATE_W] = pqual_state_next_d;

  // state levels of the slot
  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_level
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign pqual_sel_d[slot] = pqual_track_d == SLOT_ID;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pqual_search[slot] <= 1'b0;
          pqual_acq[slot] <= 1'b0;
          pqual_lock[slot] <= 1'b0;
          pqual_miss[slot] <= 1'b0;
          pqual_tone_miss[slot] <= 1'b0;
        end else begin
          pqual_miss[slot] <= pqual_sel_d[slot] & pqual_miss_d;
          if (pqual_sel_d[slot]) begin
            pqual_search[slot] <= pqual_st_next_d == ST_SEARCH;
            pqual_acq[slot] <= pqual_st_next_d == ST_ACQ;
            pqual_lock[slot] <= pqual_st_next_d == ST_LOCK;
            pqual_tone_miss[slot] <= pqual_tmiss_next_d;
          end
        end
      end
    end
  endgenerate

  // zero-phase step: (k * T) >> 2
  reg [PERIOD_W-1:0] pqual_period_d;
  reg [ FGAIN_W-1:0] pqual_g0_d;
  always @* begin
    pqual_period_d = {PERIOD_W{1'b0}};
    pqual_g0_d = {FGAIN_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      pqual_period_d = pqual_period_d |
          ({PERIOD_W{pqual_sel_d[trk]}} & itr_freq_state[trk*PERIOD_W+:PERIOD_W]);
      pqual_g0_d = pqual_g0_d | ({FGAIN_W{pqual_sel_d[trk]}} & agc_gain_state[trk*REG_W+:FGAIN_W]);
    end
  end

  // The step is floored to the 2^-21 grid, so the low two bits of k * T go.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PERIOD_W+1:0] pqual_kt_d = ({2'b00, pqual_period_d} & {(PERIOD_W + 2) {pqual_k_d[0]}}) +
      ({1'b0, pqual_period_d, 1'b0} & {(PERIOD_W + 2) {pqual_k_d[1]}});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_step_valid <= {TPL{1'b0}};
      pqual_step <= {ADJ_W{1'b0}};
    end else begin
      pqual_step_valid <= pqual_sel_d & {TPL{pqual_detect_d}};
      pqual_step <= pqual_kt_d[ADJ_W+1:2];
    end
  end

  // zero-gain start, stage G1: leading one, mantissa, reciprocal, g0 * PRE_AMP
  reg [LOG_W-1:0] pqual_log_d;
  integer bit_index;
  always @* begin
    pqual_log_d = {LOG_W{1'b0}};
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (pqual_mag_d[bit_index]) pqual_log_d = bit_index[LOG_W-1:0];
    end
  end

  // Only the five bits below the leading one are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W+MANT_W-1:0] pqual_norm_d = {pqual_mag_d, {MANT_W{1'b0}}} >> pqual_log_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MANT_W-1:0] pqual_mant_d = pqual_norm_d[MANT_W-1:0];
  wire [RECIP_W-1:0] pqual_recip_d;

  rft_pqual_recip u_recip (
      .recip_index(pqual_mant_d),
      .recip_value(pqual_recip_d)
  );

  reg pqual_gain_g1;
  reg [SLOT_W-1:0] pqual_track_g1;
  reg [LOG_W-1:0] pqual_log_g1;
  reg [RECIP_W-1:0] pqual_recip_g1;
  reg [GAIN_AMP_W-1:0] pqual_gamp_g1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_gain_g1  <= 1'b0;
      pqual_track_g1 <= {SLOT_W{1'b0}};
    end else begin
      pqual_gain_g1  <= pqual_detect_d;
      pqual_track_g1 <= pqual_track_d;
    end
  end

  always @(posedge clk) begin
    pqual_log_g1   <= pqual_log_d;
    pqual_recip_g1 <= pqual_recip_d;
    pqual_gamp_g1  <= pqual_g0_d * pqual_amp_d;
  end

  // stage G2: the product
  reg pqual_gain_g2;
  reg [SLOT_W-1:0] pqual_track_g2;
  reg [LOG_W-1:0] pqual_log_g2;
  reg [GAIN_PROD_W-1:0] pqual_prod_g2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pqual_gain_g2  <= 1'b0;
      pqual_track_g2 <= {SLOT_W{1'b0}};
    end else begin
      pqual_gain_g2  <= pqual_gain_g1;
      pqual_track_g2 <= pqual_track_g1;
    end
  end

  always @(posedge clk) begin
    pqual_log_g2  <= pqual_log_g1;
    pqual_prod_g2 <= pqual_gamp_g1 * pqual_recip_g1;
  end

  // stage G3: shift, limit and load
  wire [LOG_W:0] pqual_shift_g2 = {1'b0, pqual_log_g2} + GAIN_SHIFT[LOG_W:0];
  wire [GAIN_PROD_W-1:0] pqual_shifted_g2 = pqual_prod_g2 >> pqual_shift_g2;
  wire pqual_gain_over_g2 = |pqual_shifted_g2[GAIN_PROD_W-1:FGAIN_W];
  wire [FGAIN_W-1:0] pqual_gain_g2_value = pqual_gain_over_g2 ? GAIN_MAX :
      pqual_shifted_g2[FGAIN_W-1:0];

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_gain
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pqual_gain_load[slot] <= 1'b0;
          pqual_gain[slot*FGAIN_W+:FGAIN_W] <= {FGAIN_W{1'b0}};
        end else begin
          pqual_gain_load[slot] <= pqual_gain_g2 & (pqual_track_g2 == SLOT_ID);
          if (pqual_gain_g2 && (pqual_track_g2 == SLOT_ID)) begin
            pqual_gain[slot*FGAIN_W+:FGAIN_W] <= pqual_gain_g2_value;
          end
        end
      end
    end
  endgenerate

endmodule

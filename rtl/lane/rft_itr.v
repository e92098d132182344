// Interpolated timing recovery of one lane. Each track's NCO keeps the time of
// its next strobe in samples, and a cubic Farrow interpolator shared by the
// lane's tracks turns the track's last samples into at most one interpolant
// per frame. A second-order loop per track takes Mueller-Muller errors from
// the preamble qualifier or the tentative detector and steers the NCO. The
// output word of an input word leaves eight cycles (two frames) later in the
// same slot.
module rft_itr #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    agc_valid,
    agc_track,
    agc_sample,
    agc_flags,
    lregs_trk_ctrl,
    lregs_bit_period,
    lregs_start_phase,
    lregs_itr_loop,
    lregs_itr_slip,
    lregs_phase_load,
    lregs_phase_step_valid,
    lregs_phase_step,
    tdet_valid,
    tdet_track,
    tdet_y,
    tdet_s,
    tdet_flags,
    pqual_search,
    pqual_acq,
    pqual_terr_valid,
    pqual_terr_track,
    pqual_terr,
    pqual_terr_freeze,
    pqual_step_valid,
    pqual_step,
    pqual_pre_mark,
    itr_valid,
    itr_track,
    itr_sample,
    itr_flags,
    itr_event,
    itr_event_track,
    itr_freq_state
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  // Slot of the output word in cycle 0: the output is nine cycles behind the
  // front end's output, which carries slot 0 in cycle 0.
  localparam [SLOT_W-1:0] ITR_SLOT_RESET = 2'd3;

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer MU_W = 12;
  localparam integer TAP_W = 6 * X_W;
  localparam integer STEP_FRAC = 14;
  localparam integer STEP_SHIFT = PERIOD_FRAC - STEP_FRAC;
  localparam [EVT_W-1:0] EVT_SLIP_BIT = {{(EVT_W - 1) {1'b0}}, 1'b1} << EVT_SLIP;

  // loop terms
  localparam integer LOOP_P_W = PERIOD_FRAC;
  localparam integer LOOP_I_W = PERIOD_W + 10;
  localparam integer ERR_LIFT = 16;
  localparam integer LIFT_W = MM_W + ERR_LIFT;
  localparam integer PROD_W = Y_W + TDET_S_W;
  localparam integer PEND_W = MM_W + 2;
  localparam [LIFT_W-1:0] P_MAX = {{(LIFT_W - LOOP_P_W + 1) {1'b0}}, {(LOOP_P_W - 1) {1'b1}}};
  localparam [LIFT_W-1:0] P_MIN = {{(LIFT_W - LOOP_P_W + 1) {1'b1}}, {(LOOP_P_W - 1) {1'b0}}};
  localparam [LIFT_W-1:0] I_MAX = {{(LIFT_W - LOOP_I_W + 1) {1'b0}}, {(LOOP_I_W - 1) {1'b1}}};
  localparam [LIFT_W-1:0] I_MIN = {{(LIFT_W - LOOP_I_W + 1) {1'b1}}, {(LOOP_I_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  // gain words
  input wire agc_valid;
  input wire [SLOT_W-1:0] agc_track;
  input wire [X_W-1:0] agc_sample;
  input wire [FLAG_W-1:0] agc_flags;

  // Register images. Only the documented fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_bit_period;
  input wire [TPL*REG_W-1:0] lregs_start_phase;
  input wire [TPL*REG_W-1:0] lregs_itr_loop;
  input wire [TPL*REG_W-1:0] lregs_itr_slip;
  /* verilator lint_on UNUSEDSIGNAL */

  // command pulses
  input wire [TPL-1:0] lregs_phase_load;
  input wire [TPL-1:0] lregs_phase_step_valid;
  input wire [TPL*PHASE_W-1:0] lregs_phase_step;

  // tentative detector words
  input wire tdet_valid;
  input wire [SLOT_W-1:0] tdet_track;
  input wire [Y_W-1:0] tdet_y;
  input wire [TDET_S_W-1:0] tdet_s;
  input wire [FLAG_W-1:0] tdet_flags;

  // preamble qualifier
  input wire [TPL-1:0] pqual_search;
  input wire [TPL-1:0] pqual_acq;
  input wire pqual_terr_valid;
  input wire [SLOT_W-1:0] pqual_terr_track;
  input wire [TERR_W-1:0] pqual_terr;
  input wire pqual_terr_freeze;
  input wire [TPL-1:0] pqual_step_valid;
  input wire [ADJ_W-1:0] pqual_step;
  input wire [TPL-1:0] pqual_pre_mark;

  // interpolant words
  output reg itr_valid;
  output reg [SLOT_W-1:0] itr_track;
  output reg [X_W-1:0] itr_sample;
  output reg [FLAG_W-1:0] itr_flags;
  output reg [EVT_W-1:0] itr_event;
  output reg [SLOT_W-1:0] itr_event_track;
  output reg [TPL*PERIOD_W-1:0] itr_freq_state;

  integer trk;
  genvar slot;

  // ------------------------------------------------------------ error words

  // decision-directed pairs
  reg [TPL-1:0] itr_dd_prev_on;
  reg [TPL*Y_W-1:0] itr_dd_prev_y;
  reg [TPL*TDET_S_W-1:0] itr_dd_prev_s;
  reg [TPL-1:0] itr_dd_prev_frz;

  // Tentative words of the preamble tone carry an offset that the
  // data-aided loop does not have, so tracking starts with the word that
  // carries FLAG_PRE.
  reg [TPL-1:0] itr_dd_allow;
  wire [TPL-1:0] itr_dd_allow_e0 = itr_dd_allow | {TPL{tdet_flags[FLAG_PRE]}};

  wire [TPL-1:0] itr_dd_sel_e0;
  wire [TPL-1:0] itr_terr_sel_e0;
  wire [TPL-1:0] itr_enable_vec;

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_err_sel
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign itr_dd_sel_e0[slot]   = tdet_valid & (tdet_track == SLOT_ID);
      assign itr_terr_sel_e0[slot] = pqual_terr_valid & (pqual_terr_track == SLOT_ID);
      assign itr_enable_vec[slot]  = lregs_trk_ctrl[slot*REG_W+F_CTRL_ENABLE];
    end
  endgenerate

  reg                       itr_dd_on_e0;
  reg signed [     Y_W-1:0] itr_dd_py_e0;
  reg signed [TDET_S_W-1:0] itr_dd_ps_e0;
  reg                       itr_dd_pfrz_e0;
  reg                       itr_dd_mode_e0;
  reg                       itr_da_mode_e0;

  always @* begin
    itr_dd_on_e0   = 1'b0;
    itr_dd_py_e0   = {Y_W{1'b0}};
    itr_dd_ps_e0   = {TDET_S_W{1'b0}};
    itr_dd_pfrz_e0 = 1'b0;
    itr_dd_mode_e0 = 1'b0;
    itr_da_mode_e0 = 1'b0;
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      itr_dd_on_e0 = itr_dd_on_e0 | (itr_dd_sel_e0[trk] & itr_dd_prev_on[trk]);
      itr_dd_py_e0 = itr_dd_py_e0 | ({Y_W{itr_dd_sel_e0[trk]}} & itr_dd_prev_y[trk*Y_W+:Y_W]);
      itr_dd_ps_e0 = itr_dd_ps_e0 |
          ({TDET_S_W{itr_dd_sel_e0[trk]}} & itr_dd_prev_s[trk*TDET_S_W+:TDET_S_W]);
      itr_dd_pfrz_e0 = itr_dd_pfrz_e0 | (itr_dd_sel_e0[trk] & itr_dd_prev_frz[trk]);
      itr_dd_mode_e0 = itr_dd_mode_e0 |
          (itr_dd_sel_e0[trk] & itr_dd_allow_e0[trk] & ~pqual_acq[trk] & ~pqual_search[trk]);
      itr_da_mode_e0 = itr_da_mode_e0 | (itr_terr_sel_e0[trk] & pqual_acq[trk]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_dd_prev_on <= {TPL{1'b0}};
      itr_dd_allow   <= {TPL{1'b1}};
    end else begin
      itr_dd_prev_on <= (itr_dd_prev_on | itr_dd_sel_e0) & itr_enable_vec;
      itr_dd_allow <= (itr_dd_allow | (itr_dd_sel_e0 & {TPL{tdet_flags[FLAG_PRE]}})) &
          ~(pqual_acq | pqual_search);
    end
  end

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_dd_prev
      always @(posedge clk) begin
        if (itr_dd_sel_e0[slot]) begin
          itr_dd_prev_y[slot*Y_W+:Y_W] <= tdet_y;
          itr_dd_prev_s[slot*TDET_S_W+:TDET_S_W] <= tdet_s;
          itr_dd_prev_frz[slot] <= tdet_flags[FLAG_FREEZE];
        end
      end
    end
  endgenerate

  // the two products of the pair
  wire signed [PROD_W-1:0] itr_dd_new_old_e0 = $signed(tdet_y) * itr_dd_ps_e0;
  wire signed [PROD_W-1:0] itr_dd_old_new_e0 = itr_dd_py_e0 * $signed(tdet_s);

  reg itr_dd_valid_e1;
  reg [SLOT_W-1:0] itr_dd_track_e1;
  reg itr_dd_frz_e1;
  reg signed [PROD_W-1:0] itr_dd_new_old_e1;
  reg signed [PROD_W-1:0] itr_dd_old_new_e1;
  reg itr_da_valid_e1;
  reg [SLOT_W-1:0] itr_da_track_e1;
  reg itr_da_frz_e1;
  reg [TERR_W-1:0] itr_da_terr_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_dd_valid_e1 <= 1'b0;
      itr_da_valid_e1 <= 1'b0;
    end else begin
      itr_dd_valid_e1 <= itr_dd_on_e0 & itr_dd_mode_e0;
      itr_da_valid_e1 <= itr_da_mode_e0;
    end
  end

  always @(posedge clk) begin
    itr_dd_track_e1 <= tdet_track;
    itr_dd_frz_e1 <= itr_dd_pfrz_e0 | tdet_flags[FLAG_FREEZE];
    itr_dd_new_old_e1 <= itr_dd_new_old_e0;
    itr_dd_old_new_e1 <= itr_dd_old_new_e0;
    itr_da_track_e1 <= pqual_terr_track;
    itr_da_frz_e1 <= pqual_terr_freeze;
    itr_da_terr_e1 <= pqual_terr;
  end

  // error of the pair
  reg itr_dd_valid_e2;
  reg [SLOT_W-1:0] itr_dd_track_e2;
  reg [PEND_W-1:0] itr_dd_word_e2;
  reg itr_da_valid_e2;
  reg [SLOT_W-1:0] itr_da_track_e2;
  reg [PEND_W-1:0] itr_da_word_e2;

  wire [MM_W-1:0] itr_dd_z_e1 = {itr_dd_new_old_e1[PROD_W-1], itr_dd_new_old_e1} -
      {itr_dd_old_new_e1[PROD_W-1], itr_dd_old_new_e1};
  wire [MM_W-1:0] itr_da_z_e1 = {{(MM_W - TERR_W) {itr_da_terr_e1[TERR_W-1]}}, itr_da_terr_e1};

  // pending word: {acq, frozen, z}
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_dd_valid_e2 <= 1'b0;
      itr_da_valid_e2 <= 1'b0;
    end else begin
      itr_dd_valid_e2 <= itr_dd_valid_e1;
      itr_da_valid_e2 <= itr_da_valid_e1;
    end
  end

  always @(posedge clk) begin
    itr_dd_track_e2 <= itr_dd_track_e1;
    itr_dd_word_e2  <= {1'b0, itr_dd_frz_e1, itr_dd_z_e1};
    itr_da_track_e2 <= itr_da_track_e1;
    itr_da_word_e2  <= {1'b1, itr_da_frz_e1, itr_da_z_e1};
  end

  // ------------------------------------------------- stage 0: register images
  wire [TPL-1:0] itr_sel_s0;
  wire [TPL-1:0] itr_dd_hit_e2;
  wire [TPL-1:0] itr_da_hit_e2;

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_sel
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign itr_sel_s0[slot] = agc_track == SLOT_ID;
      assign itr_dd_hit_e2[slot] = itr_dd_valid_e2 & (itr_dd_track_e2 == SLOT_ID);
      assign itr_da_hit_e2[slot] = itr_da_valid_e2 & (itr_da_track_e2 == SLOT_ID);
    end
  endgenerate

  // pending errors, written two cycles after the error word reaches the unit
  reg [       TPL-1:0] itr_err_pend;
  reg [TPL*PEND_W-1:0] itr_err_word;

  reg                  itr_enable_s0;
  reg [  PERIOD_W-1:0] itr_period_s0;
  reg [   PHASE_W-1:0] itr_start_s0;
  reg [     REG_W-1:0] itr_loop_s0;
  reg [     REG_W-1:0] itr_slip_s0;
  reg                  itr_hold_s0;
  reg                  itr_err_on_s0;
  reg [    PEND_W-1:0] itr_err_word_s0;

  always @* begin
    itr_enable_s0 = 1'b0;
    itr_period_s0 = {PERIOD_W{1'b0}};
    itr_start_s0 = {PHASE_W{1'b0}};
    itr_loop_s0 = {REG_W{1'b0}};
    itr_slip_s0 = {REG_W{1'b0}};
    itr_hold_s0 = 1'b0;
    itr_err_on_s0 = 1'b0;
    itr_err_word_s0 = {PEND_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      itr_enable_s0 = itr_enable_s0 | (itr_sel_s0[trk] & lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE]);
      itr_hold_s0 = itr_hold_s0 | (itr_sel_s0[trk] & lregs_trk_ctrl[trk*REG_W+F_CTRL_ADAPT_HOLD]);
      itr_period_s0 = itr_period_s0 |
          ({PERIOD_W{itr_sel_s0[trk]}} & lregs_bit_period[trk*REG_W+:PERIOD_W]);
      itr_start_s0 = itr_start_s0 |
          ({PHASE_W{itr_sel_s0[trk]}} & lregs_start_phase[trk*REG_W+:PHASE_W]);
      itr_loop_s0 = itr_loop_s0 | ({REG_W{itr_sel_s0[trk]}} & lregs_itr_loop[trk*REG_W+:REG_W]);
      itr_slip_s0 = itr_slip_s0 | ({REG_W{itr_sel_s0[trk]}} & lregs_itr_slip[trk*REG_W+:REG_W]);
      itr_err_on_s0 = itr_err_on_s0 |
          (itr_sel_s0[trk] & (itr_err_pend[trk] | itr_dd_hit_e2[trk] | itr_da_hit_e2[trk]));
      if (itr_sel_s0[trk]) begin
        if (itr_dd_hit_e2[trk]) itr_err_word_s0 = itr_dd_word_e2;
        else if (itr_da_hit_e2[trk]) itr_err_word_s0 = itr_da_word_e2;
        else itr_err_word_s0 = itr_err_word[trk*PEND_W+:PEND_W];
      end
    end
  end

  // loop terms of the error that the word will take
  wire itr_err_acq_s0 = itr_err_word_s0[PEND_W-1];
  wire itr_err_frz_s0 = itr_err_word_s0[PEND_W-2];
  wire signed [MM_W-1:0] itr_err_z_s0 = itr_err_word_s0[MM_W-1:0];
  wire [ITR_GAIN_W-1:0] itr_kp_s0 = itr_err_acq_s0 ?
      itr_loop_s0[F_ITR_KP_ACQ+:ITR_GAIN_W] : itr_loop_s0[F_ITR_KP_TRK+:ITR_GAIN_W];
  wire [ITR_GAIN_W-1:0] itr_ki_s0 = itr_err_acq_s0 ?
      itr_loop_s0[F_ITR_KI_ACQ+:ITR_GAIN_W] : itr_loop_s0[F_ITR_KI_TRK+:ITR_GAIN_W];
  wire signed [LIFT_W-1:0] itr_lift_s0 = {itr_err_z_s0, {ERR_LIFT{1'b0}}};
  wire signed [LIFT_W-1:0] itr_p_wide_s0 = itr_lift_s0 >>> itr_kp_s0;
  wire signed [LIFT_W-1:0] itr_i_wide_s0 = itr_lift_s0 >>> itr_ki_s0;

  reg [LOOP_P_W-1:0] itr_p_s0;
  reg [LOOP_I_W-1:0] itr_i_s0;
  always @* begin
    if (itr_p_wide_s0 > $signed(P_MAX)) itr_p_s0 = P_MAX[LOOP_P_W-1:0];
    else if (itr_p_wide_s0 < $signed(P_MIN)) itr_p_s0 = P_MIN[LOOP_P_W-1:0];
    else itr_p_s0 = itr_p_wide_s0[LOOP_P_W-1:0];
    if (itr_i_wide_s0 > $signed(I_MAX)) itr_i_s0 = I_MAX[LOOP_I_W-1:0];
    else if (itr_i_wide_s0 < $signed(I_MIN)) itr_i_s0 = I_MIN[LOOP_I_W-1:0];
    else itr_i_s0 = itr_i_wide_s0[LOOP_I_W-1:0];
  end

  reg                        itr_valid_s1;
  reg [             TPL-1:0] itr_sel_s1;
  reg                        itr_enable_s1;
  reg [             X_W-1:0] itr_sample_s1;
  reg [          FLAG_W-1:0] itr_flags_s1;
  reg [        PERIOD_W-1:0] itr_period_s1;
  reg [         PHASE_W-1:0] itr_start_s1;
  reg                        itr_loop_en_s1;
  reg                        itr_hold_s1;
  reg [  ITR_SLIP_WIN_W-1:0] itr_win_s1;
  reg [ITR_SLIP_BOUND_W-1:0] itr_bound_s1;
  reg                        itr_err_on_s1;
  reg                        itr_err_frz_s1;
  reg [        LOOP_P_W-1:0] itr_err_p_s1;
  reg [        LOOP_I_W-1:0] itr_err_i_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_valid_s1   <= 1'b0;
      itr_sel_s1     <= {TPL{1'b0}};
      itr_enable_s1  <= 1'b0;
      itr_loop_en_s1 <= 1'b0;
      itr_hold_s1    <= 1'b0;
      itr_err_on_s1  <= 1'b0;
      itr_err_frz_s1 <= 1'b0;
    end else begin
      itr_valid_s1   <= agc_valid;
      itr_sel_s1     <= itr_sel_s0;
      itr_enable_s1  <= itr_enable_s0;
      itr_loop_en_s1 <= itr_loop_s0[F_ITR_LOOP_EN];
      itr_hold_s1    <= itr_hold_s0;
      itr_err_on_s1  <= itr_err_on_s0;
      itr_err_frz_s1 <= itr_err_frz_s0;
    end
  end

  always @(posedge clk) begin
    itr_sample_s1 <= agc_sample;
    itr_flags_s1  <= agc_flags;
    itr_period_s1 <= itr_period_s0;
    itr_start_s1  <= itr_start_s0;
    itr_win_s1    <= itr_slip_s0[F_ITR_SLIP_WIN+:ITR_SLIP_WIN_W];
    itr_bound_s1  <= itr_slip_s0[F_ITR_SLIP_BOUND+:ITR_SLIP_BOUND_W];
    itr_err_p_s1  <= itr_p_s0;
    itr_err_i_s1  <= itr_i_s0;
  end

  // ---------------------------------- stage 1: pending commands and errors

  reg  [      TPL-1:0] itr_load_pend;
  reg  [      TPL-1:0] itr_step_pend;
  reg  [TPL*ADJ_W-1:0] itr_step_val;

  // a disabled track discards its commands, an invalid word keeps them
  wire [      TPL-1:0] itr_take_s1 = itr_sel_s1 & {TPL{itr_valid_s1 | ~itr_enable_s1}};
  wire [      TPL-1:0] itr_step_set = lregs_phase_step_valid | pqual_step_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_load_pend <= {TPL{1'b0}};
      itr_step_pend <= {TPL{1'b0}};
      itr_err_pend  <= {TPL{1'b0}};
    end else begin
      itr_load_pend <= lregs_phase_load | (itr_load_pend & ~itr_take_s1);
      itr_step_pend <= itr_step_set | (itr_step_pend & ~itr_take_s1);
      itr_err_pend  <= itr_dd_hit_e2 | itr_da_hit_e2 | (itr_err_pend & ~itr_take_s1);
    end
  end

  // next value of each slot's pending step
  reg [TPL*ADJ_W-1:0] itr_step_next;

  always @* begin
    itr_step_next = itr_step_val;
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (pqual_step_valid[trk]) begin
        itr_step_next[trk*ADJ_W+:ADJ_W] = pqual_step;
      end else if (lregs_phase_step_valid[trk]) begin
        itr_step_next[trk*ADJ_W+:ADJ_W] = {
          {(ADJ_W - PHASE_W - STEP_SHIFT) {lregs_phase_step[trk*PHASE_W+PHASE_W-1]}},
          lregs_phase_step[trk*PHASE_W+:PHASE_W],
          {STEP_SHIFT{1'b0}}
        };
      end
    end
  end

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_pend
      always @(posedge clk) begin
        itr_step_val[slot*ADJ_W+:ADJ_W] <= itr_step_next[slot*ADJ_W+:ADJ_W];
        if (itr_dd_hit_e2[slot]) begin
          itr_err_word[slot*PEND_W+:PEND_W] <= itr_dd_word_e2;
        end else if (itr_da_hit_e2[slot]) begin
          itr_err_word[slot*PEND_W+:PEND_W] <= itr_da_word_e2;
        end
      end
    end
  endgenerate

  // The slot's commands are selected a cycle ahead, in stage 0, because
  // they feed the restart and the position adder of stage 1. Stage 0 always
  // holds another slot than stage 1, so a take in stage 1 never clears them.
  reg             itr_load_s0;
  reg             itr_step_on_s0;
  reg [ADJ_W-1:0] itr_step_s0;

  always @* begin
    itr_load_s0 = 1'b0;
    itr_step_on_s0 = 1'b0;
    itr_step_s0 = {ADJ_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      itr_load_s0 = itr_load_s0 | (itr_sel_s0[trk] & (lregs_phase_load[trk] | itr_load_pend[trk]));
      itr_step_on_s0 = itr_step_on_s0 | (itr_sel_s0[trk] & (itr_step_set[trk] | itr_step_pend[trk]));
      itr_step_s0 = itr_step_s0 | ({ADJ_W{itr_sel_s0[trk]}} & itr_step_next[trk*ADJ_W+:ADJ_W]);
    end
  end

  reg             itr_load_s1;
  reg             itr_step_on_s1;
  reg [ADJ_W-1:0] itr_step_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_load_s1 <= 1'b0;
      itr_step_on_s1 <= 1'b0;
    end else begin
      itr_load_s1 <= itr_load_s0;
      itr_step_on_s1 <= itr_step_on_s0;
    end
  end

  always @(posedge clk) itr_step_s1 <= itr_step_s0;

  // phase adjustment of the NCO in units of 2^-21 samples
  wire [ADJ_W-1:0] itr_adjust_s1 = itr_step_on_s1 ? itr_step_s1 : {ADJ_W{1'b0}};

  // timing loop
  wire itr_go_s1 = itr_valid_s1 & itr_enable_s1;
  wire itr_restart_s1;
  wire [PERIOD_W-1:0] itr_period_use_s1;
  wire itr_loop_on_s1;
  wire itr_loop_slip_s3;

  rft_itr_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .itr_go_s1(itr_go_s1),
      .itr_restart_s1(itr_restart_s1),
      .itr_loop_en_s1(itr_loop_en_s1),
      .itr_hold_s1(itr_hold_s1),
      .itr_period_s1(itr_period_s1),
      .itr_win_s1(itr_win_s1),
      .itr_bound_s1(itr_bound_s1),
      .itr_err_on_s1(itr_err_on_s1),
      .itr_err_frozen_s1(itr_err_frz_s1),
      .itr_err_p_s1(itr_err_p_s1),
      .itr_err_i_s1(itr_err_i_s1),
      .itr_period_use_s1(itr_period_use_s1),
      .itr_loop_on_s1(itr_loop_on_s1),
      .itr_loop_slip_s3(itr_loop_slip_s3)
  );

  // loop period of each track's latest valid frame
  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_freq
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          itr_freq_state[slot*PERIOD_W+:PERIOD_W] <= {PERIOD_W{1'b0}};
        end else if (itr_sel_s1[slot] && itr_go_s1) begin
          itr_freq_state[slot*PERIOD_W+:PERIOD_W] <= itr_period_use_s1;
        end
      end
    end
  endgenerate

  // NCO, history and backlog
  wire itr_req_s4;
  wire [MU_W-1:0] itr_mu_s4;
  wire [FLAG_W-1:0] itr_flags_s4;
  wire itr_slip_s4;
  wire [TAP_W-1:0] itr_taps_s3;

  rft_itr_nco u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid_s1(itr_valid_s1),
      .itr_enable_s1(itr_enable_s1),
      .itr_load_s1(itr_load_s1),
      .itr_sample_s1(itr_sample_s1),
      .itr_flags_s1(itr_flags_s1),
      .itr_period_s1(itr_period_use_s1),
      .itr_start_s1(itr_start_s1),
      .itr_adjust_s1(itr_adjust_s1),
      .itr_err_p_s1(itr_err_p_s1),
      .itr_loop_on_s1(itr_loop_on_s1),
      .itr_restart_s1(itr_restart_s1),
      .itr_loop_slip_s3(itr_loop_slip_s3),
      .itr_req_s4(itr_req_s4),
      .itr_mu_s4(itr_mu_s4),
      .itr_flags_s4(itr_flags_s4),
      .itr_slip_s4(itr_slip_s4),
      .itr_taps_s3(itr_taps_s3)
  );

  // interpolator
  wire [X_W-1:0] itr_interp_s7;

  rft_itr_farrow u_farrow (
      .clk(clk),
      .itr_taps_s3(itr_taps_s3),
      .itr_mu_s4(itr_mu_s4),
      .itr_interp_s7(itr_interp_s7)
  );

  // word control alongside the interpolator
  reg              itr_req_s5;
  reg              itr_req_s6;
  reg              itr_req_s7;
  reg [FLAG_W-1:0] itr_flags_s5;
  reg [FLAG_W-1:0] itr_flags_s6;
  reg [FLAG_W-1:0] itr_flags_s7;
  reg              itr_slip_s5;
  reg              itr_slip_s6;
  reg              itr_slip_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_req_s5   <= 1'b0;
      itr_req_s6   <= 1'b0;
      itr_req_s7   <= 1'b0;
      itr_flags_s5 <= {FLAG_W{1'b0}};
      itr_flags_s6 <= {FLAG_W{1'b0}};
      itr_flags_s7 <= {FLAG_W{1'b0}};
      itr_slip_s5  <= 1'b0;
      itr_slip_s6  <= 1'b0;
      itr_slip_s7  <= 1'b0;
    end else begin
      itr_req_s5   <= itr_req_s4;
      itr_req_s6   <= itr_req_s5;
      itr_req_s7   <= itr_req_s6;
      itr_flags_s5 <= itr_flags_s4;
      itr_flags_s6 <= itr_flags_s5;
      itr_flags_s7 <= itr_flags_s6;
      itr_slip_s5  <= itr_slip_s4;
      itr_slip_s6  <= itr_slip_s5;
      itr_slip_s7  <= itr_slip_s6;
    end
  end

  // Two frames of latency keep the output in the input's slot, so the next
  // cycle's output slot is the slot after the current input word.
  wire [SLOT_W-1:0] itr_out_slot_s7 = agc_track + 1'b1;
  wire [TPL-1:0] itr_out_sel_s7;

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_out_sel
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign itr_out_sel_s7[slot] = itr_out_slot_s7 == SLOT_ID;
    end
  endgenerate

  wire itr_pre_s7 = |(pqual_pre_mark & itr_out_sel_s7);
  wire [FLAG_W-1:0] itr_pre_flag_s7 = {{(FLAG_W - 1) {1'b0}}, itr_req_s7 & itr_pre_s7} << FLAG_PRE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_valid <= 1'b0;
      itr_track <= ITR_SLOT_RESET;
      itr_sample <= {X_W{1'b0}};
      itr_flags <= {FLAG_W{1'b0}};
      itr_event <= {EVT_W{1'b0}};
      itr_event_track <= ITR_SLOT_RESET;
    end else begin
      itr_valid <= itr_req_s7;
      itr_track <= itr_out_slot_s7;
      itr_sample <= itr_req_s7 ? itr_interp_s7 : {X_W{1'b0}};
      itr_flags <= itr_flags_s7 | itr_pre_flag_s7;
      itr_event <= itr_slip_s7 ? EVT_SLIP_BIT : {EVT_W{1'b0}};
      itr_event_track <= itr_out_slot_s7;
    end
  end

endmodule

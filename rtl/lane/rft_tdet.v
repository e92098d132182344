// Tentative detector of one lane: a 4-state Euclidean Viterbi detector on
// each track's current target, with an eight-bit register-exchange survivor
// per state. It gives the timing, gain and LMS loops the decided bit of step
// k - TDET_DELAY with its equalized sample and ideal value. Path metrics,
// survivors and the delayed samples of every track sit in rings of four that
// advance each cycle, so a track's state is touched only in its own slot.
module rft_tdet #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    eq_valid,
    eq_track,
    eq_y,
    eq_flags,
    lregs_trk_ctrl,
    stat_target,
    tdet_valid,
    tdet_track,
    tdet_bit,
    tdet_y,
    tdet_s,
    tdet_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // trellis
  localparam integer TDET_STATES = 4;
  localparam integer NUM_BRANCHES = 8;
  localparam integer SURV_W = TDET_DELAY;

  // The three largest branch metrics must fit in half the modulo range,
  // because two states meet within two steps and candidates are compared by
  // the sign of their wrapped difference.
  localparam integer PM_W = 17;
  localparam integer PM_ALL_W = TDET_STATES * PM_W;
  localparam integer SURV_ALL_W = TDET_STATES * SURV_W;

  // branch metric: |e| saturated to 7 bits, squared
  localparam integer ERR_W = 11;
  localparam integer MAG_W = 7;
  localparam integer BM_W = 2 * MAG_W;
  localparam integer BM_ALL_W = NUM_BRANCHES * BM_W;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};

  // delayed samples: y with ERASE, SLIP and PRE, oldest at the top
  localparam integer LINE_ENTRY_W = Y_W + 3;
  localparam integer LINE_W = TDET_DELAY * LINE_ENTRY_W;

  // fill and freeze window, steps k - D - 2 to k
  localparam integer WINDOW = TDET_DELAY + 3;
  localparam integer COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_FULL = WINDOW[COUNT_W-1:0];

  // The equalizer word leaves in slot 3 in reset, so the stages reset to
  // their place in the slot order.
  localparam [SLOT_W-1:0] SLOT_RESET_S1 = 2'd2;
  localparam [SLOT_W-1:0] SLOT_RESET_S2 = 2'd1;
  localparam [SLOT_W-1:0] SLOT_RESET_S3 = 2'd0;
  localparam [SLOT_W-1:0] SLOT_RESET = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire eq_valid;
  input wire [SLOT_W-1:0] eq_track;
  input wire [Y_W-1:0] eq_y;
  input wire [FLAG_W-1:0] eq_flags;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] stat_target;
  output reg tdet_valid;
  output reg [SLOT_W-1:0] tdet_track;
  output reg tdet_bit;
  output reg [Y_W-1:0] tdet_y;
  output reg [TDET_S_W-1:0] tdet_s;
  output reg [FLAG_W-1:0] tdet_flags;

  // One track's register image, zero for slots without a track
  function [REG_W-1:0] track_reg;
    input [TPL*REG_W-1:0] image;
    input [SLOT_W-1:0] slot;
    integer k;
    begin
      track_reg = {REG_W{1'b0}};
      for (k = 0; k < TPL; k = k + 1) begin
        if (slot == k[SLOT_W-1:0]) track_reg = image[k*REG_W+:REG_W];
      end
    end
  endfunction

  // a * T for a bipolar bit a, widened to ERR_W
  function signed [ERR_W-1:0] signed_tap;
    input bit_value;
    input [TGT_W-1:0] tap;
    begin
      signed_tap = bit_value ? {{(ERR_W - TGT_W) {tap[TGT_W-1]}}, tap} :
          -{{(ERR_W - TGT_W) {tap[TGT_W-1]}}, tap};
    end
  endfunction

  // a is below b in the modulo range
  function wrap_less;
    input [PM_W-1:0] a;
    input [PM_W-1:0] b;
    reg [PM_W-1:0] diff;
    begin
      diff = a - b;
      wrap_less = diff[PM_W-1];
    end
  endfunction

  // ---------------------------------------------------------------- stage 1

  // Only ENABLE of TRK_CTRL and the three taps of the target are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] tdet_ctrl_s0 = track_reg(lregs_trk_ctrl, eq_track);
  wire [REG_W-1:0] tdet_target_s0 = track_reg(stat_target, eq_track);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TGT_W-1:0] tdet_t0_s0 = tdet_target_s0[0+:TGT_W];
  wire [TGT_W-1:0] tdet_t1_s0 = tdet_target_s0[TGT_W+:TGT_W];
  wire [TGT_W-1:0] tdet_t2_s0 = tdet_target_s0[2*TGT_W+:TGT_W];
  wire signed [ERR_W-1:0] tdet_y_s0 = {{(ERR_W - Y_W) {eq_y[Y_W-1]}}, eq_y};

  // branch errors, branch b = {a_k, a_k-1, a_k-2}
  reg [NUM_BRANCHES*ERR_W-1:0] tdet_err_s0;
  integer branch;
  always @(*) begin
    for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin
      tdet_err_s0[branch*ERR_W+:ERR_W] = tdet_y_s0 - signed_tap(branch[2], tdet_t0_s0) -
          (signed_tap(branch[1], tdet_t1_s0) + signed_tap(branch[0], tdet_t2_s0));
    end
  end

  reg tdet_valid_s1;
  reg tdet_clear_s1;
  reg [SLOT_W-1:0] tdet_track_s1;
  reg [LINE_ENTRY_W-1:0] tdet_entry_s1;
  reg tdet_freeze_s1;
  reg [NUM_BRANCHES*ERR_W-1:0] tdet_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdet_valid_s1 <= 1'b0;
      tdet_clear_s1 <= 1'b1;
      tdet_track_s1 <= SLOT_RESET_S1;
      tdet_entry_s1 <= {LINE_ENTRY_W{1'b0}};
      tdet_freeze_s1 <= 1'b0;
      tdet_err_s1 <= {(NUM_BRANCHES * ERR_W) {1'b0}};
    end else begin
      tdet_valid_s1 <= eq_valid & tdet_ctrl_s0[F_CTRL_ENABLE];
      tdet_clear_s1 <= ~tdet_ctrl_s0[F_CTRL_ENABLE];
      tdet_track_s1 <= eq_track;
      tdet_entry_s1 <= {eq_flags[FLAG_PRE], eq_flags[FLAG_SLIP], eq_flags[FLAG_ERASE], eq_y};
      tdet_freeze_s1 <= eq_flags[FLAG_FREEZE];
      tdet_err_s1 <= tdet_err_s0;
    end
  end

  // ---------------------------------------------------------------- stage 2

  // branch metrics
  reg [BM_ALL_W-1:0] tdet_bm_s1;
  reg [ERR_W-1:0] err_value;
  reg [ERR_W-1:0] err_mag;
  reg [MAG_W-1:0] err_sat;
  integer metric;
  always @(*) begin
    for (metric = 0; metric < NUM_BRANCHES; metric = metric + 1) begin
      err_value = tdet_err_s1[metric*ERR_W+:ERR_W];
      err_mag = err_value[ERR_W-1] ? -err_value : err_value;
      err_sat = (err_mag > {{(ERR_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX : err_mag[MAG_W-1:0];
      tdet_bm_s1[metric*BM_W+:BM_W] = err_sat * err_sat;
    end
  end

  reg tdet_valid_s2;
  reg tdet_clear_s2;
  reg [SLOT_W-1:0] tdet_track_s2;
  reg [LINE_ENTRY_W-1:0] tdet_entry_s2;
  reg tdet_freeze_s2;
  reg [BM_ALL_W-1:0] tdet_bm_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdet_valid_s2 <= 1'b0;
      tdet_clear_s2 <= 1'b1;
      tdet_track_s2 <= SLOT_RESET_S2;
      tdet_entry_s2 <= {LINE_ENTRY_W{1'b0}};
      tdet_freeze_s2 <= 1'b0;
      tdet_bm_s2 <= {BM_ALL_W{1'b0}};
    end else begin
      tdet_valid_s2 <= tdet_valid_s1;
      tdet_clear_s2 <= tdet_clear_s1;
      tdet_track_s2 <= tdet_track_s1;
      tdet_entry_s2 <= tdet_entry_s1;
      tdet_freeze_s2 <= tdet_freeze_s1;
      tdet_bm_s2 <= tdet_bm_s1;
    end
  end

  // ---------------------------------------------------------------- stage 3

  // Per-track rings. Entry 3 belongs to the track of the word in stage 3 and
  // entry 0 takes its new value, which comes back to entry 3 one frame later.
  reg [PM_ALL_W-1:0] tdet_pm_ring[0:FRAME_LEN-1];
  reg [SURV_ALL_W-1:0] tdet_surv_ring[0:FRAME_LEN-1];
  reg [LINE_W-1:0] tdet_line_ring[0:FRAME_LEN-1];
  reg [COUNT_W-1:0] tdet_fill_ring[0:FRAME_LEN-1];
  reg [COUNT_W-1:0] tdet_clean_ring[0:FRAME_LEN-1];

  wire [PM_ALL_W-1:0] tdet_pm_old_s2 = tdet_pm_ring[FRAME_LEN-1];
  wire [SURV_ALL_W-1:0] tdet_surv_old_s2 = tdet_surv_ring[FRAME_LEN-1];
  wire [LINE_W-1:0] tdet_line_old_s2 = tdet_line_ring[FRAME_LEN-1];
  wire [COUNT_W-1:0] tdet_fill_old_s2 = tdet_fill_ring[FRAME_LEN-1];
  wire [COUNT_W-1:0] tdet_clean_old_s2 = tdet_clean_ring[FRAME_LEN-1];

  // add, compare, select; ties go to the predecessor with a_k-2 = -1
  reg [PM_ALL_W-1:0] tdet_pm_acs_s2;
  reg [SURV_ALL_W-1:0] tdet_surv_acs_s2;
  integer state;
  reg [PM_W-1:0] cand_low;
  reg [PM_W-1:0] cand_high;
  reg [1:0] pred_low;
  reg [1:0] pred_high;
  reg pick_high;
  reg [SURV_W-2:0] surv_pred;
  always @(*) begin
    for (state = 0; state < TDET_STATES; state = state + 1) begin
      pred_low = {state[0], 1'b0};
      pred_high = {state[0], 1'b1};
      cand_low = tdet_pm_old_s2[pred_low*PM_W+:PM_W] +
          {{(PM_W - BM_W) {1'b0}}, tdet_bm_s2[(2*state)*BM_W+:BM_W]};
      cand_high = tdet_pm_old_s2[pred_high*PM_W+:PM_W] +
          {{(PM_W - BM_W) {1'b0}}, tdet_bm_s2[(2*state+1)*BM_W+:BM_W]};
      pick_high = wrap_less(cand_high, cand_low);
      surv_pred = pick_high ? tdet_surv_old_s2[pred_high*SURV_W+:SURV_W-1] :
          tdet_surv_old_s2[pred_low*SURV_W+:SURV_W-1];
      tdet_pm_acs_s2[state*PM_W+:PM_W] = pick_high ? cand_high : cand_low;
      tdet_surv_acs_s2[state*SURV_W+:SURV_W] = {surv_pred, state[0]};
    end
  end

  // step counters, saturating at the window
  wire [COUNT_W-1:0] tdet_fill_next_s2 = (tdet_fill_old_s2 == COUNT_FULL) ? COUNT_FULL :
      tdet_fill_old_s2 + 1'b1;
  wire [COUNT_W-1:0] tdet_clean_next_s2 = tdet_freeze_s2 ? {COUNT_W{1'b0}} :
      (tdet_clean_old_s2 == COUNT_FULL) ? COUNT_FULL : tdet_clean_old_s2 + 1'b1;

  reg [PM_ALL_W-1:0] tdet_pm_new_s2;
  reg [SURV_ALL_W-1:0] tdet_surv_new_s2;
  reg [LINE_W-1:0] tdet_line_new_s2;
  reg [COUNT_W-1:0] tdet_fill_new_s2;
  reg [COUNT_W-1:0] tdet_clean_new_s2;
  always @(*) begin
    if (tdet_clear_s2) begin
      tdet_pm_new_s2 = {PM_ALL_W{1'b0}};
      tdet_surv_new_s2 = {SURV_ALL_W{1'b0}};
      tdet_line_new_s2 = {LINE_W{1'b0}};
      tdet_fill_new_s2 = {COUNT_W{1'b0}};
      tdet_clean_new_s2 = {COUNT_W{1'b0}};
    end else if (tdet_valid_s2) begin
      tdet_pm_new_s2 = tdet_pm_acs_s2;
      tdet_surv_new_s2 = tdet_surv_acs_s2;
      tdet_line_new_s2 = {tdet_line_old_s2[LINE_W-LINE_ENTRY_W-1:0], tdet_entry_s2};
      tdet_fill_new_s2 = tdet_fill_next_s2;
      tdet_clean_new_s2 = tdet_clean_next_s2;
    end else begin
      tdet_pm_new_s2 = tdet_pm_old_s2;
      tdet_surv_new_s2 = tdet_surv_old_s2;
      tdet_line_new_s2 = tdet_line_old_s2;
      tdet_fill_new_s2 = tdet_fill_old_s2;
      tdet_clean_new_s2 = tdet_clean_old_s2;
    end
  end

  integer position;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (position = 0; position < FRAME_LEN; position = position + 1) begin
        tdet_pm_ring[position] <= {PM_ALL_W{1'b0}};
        tdet_surv_ring[position] <= {SURV_ALL_W{1'b0}};
        tdet_line_ring[position] <= {LINE_W{1'b0}};
        tdet_fill_ring[position] <= {COUNT_W{1'b0}};
        tdet_clean_ring[position] <= {COUNT_W{1'b0}};
      end
    end else begin
      tdet_pm_ring[0] <= tdet_pm_new_s2;
      tdet_surv_ring[0] <= tdet_surv_new_s2;
      tdet_line_ring[0] <= tdet_line_new_s2;
      tdet_fill_ring[0] <= tdet_fill_new_s2;
      tdet_clean_ring[0] <= tdet_clean_new_s2;
      for (position = 1; position < FRAME_LEN; position = position + 1) begin
        tdet_pm_ring[position] <= tdet_pm_ring[position-1];
        tdet_surv_ring[position] <= tdet_surv_ring[position-1];
        tdet_line_ring[position] <= tdet_line_ring[position-1];
        tdet_fill_ring[position] <= tdet_fill_ring[position-1];
        tdet_clean_ring[position] <= tdet_clean_ring[position-1];
      end
    end
  end

  // sample of step k - D leaves the line as step k enters
  reg tdet_step_s3;
  reg tdet_clear_s3;
  reg tdet_full_s3;
  reg tdet_freeze_s3;
  reg [SLOT_W-1:0] tdet_track_s3;
  reg [LINE_ENTRY_W-1:0] tdet_entry_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdet_step_s3   <= 1'b0;
      tdet_clear_s3  <= 1'b1;
      tdet_full_s3   <= 1'b0;
      tdet_freeze_s3 <= 1'b0;
      tdet_track_s3  <= SLOT_RESET_S3;
      tdet_entry_s3  <= {LINE_ENTRY_W{1'b0}};
    end else begin
      tdet_step_s3   <= tdet_valid_s2;
      tdet_clear_s3  <= tdet_clear_s2;
      tdet_full_s3   <= tdet_fill_new_s2 == COUNT_FULL;
      tdet_freeze_s3 <= tdet_clean_new_s2 != COUNT_FULL;
      tdet_track_s3  <= tdet_track_s2;
      tdet_entry_s3  <= tdet_line_old_s2[LINE_W-LINE_ENTRY_W+:LINE_ENTRY_W];
    end
  end

  // ---------------------------------------------------------------- stage 4

  // best state, lowest index on a tie
  wire [PM_ALL_W-1:0] tdet_pm_s3 = tdet_pm_ring[0];
  wire [SURV_ALL_W-1:0] tdet_surv_s3 = tdet_surv_ring[0];
  wire [PM_W-1:0] tdet_pm0_s3 = tdet_pm_s3[0*PM_W+:PM_W];
  wire [PM_W-1:0] tdet_pm1_s3 = tdet_pm_s3[1*PM_W+:PM_W];
  wire [PM_W-1:0] tdet_pm2_s3 = tdet_pm_s3[2*PM_W+:PM_W];
  wire [PM_W-1:0] tdet_pm3_s3 = tdet_pm_s3[3*PM_W+:PM_W];
  wire tdet_1over0_s3 = wrap_less(tdet_pm1_s3, tdet_pm0_s3);
  wire tdet_2over0_s3 = wrap_less(tdet_pm2_s3, tdet_pm0_s3);
  wire tdet_3over0_s3 = wrap_less(tdet_pm3_s3, tdet_pm0_s3);
  wire tdet_2over1_s3 = wrap_less(tdet_pm2_s3, tdet_pm1_s3);
  wire tdet_3over1_s3 = wrap_less(tdet_pm3_s3, tdet_pm1_s3);
  wire tdet_3over2_s3 = wrap_less(tdet_pm3_s3, tdet_pm2_s3);
  wire tdet_best0_s3 = ~tdet_1over0_s3 & ~tdet_2over0_s3 & ~tdet_3over0_s3;
  wire tdet_best1_s3 = tdet_1over0_s3 & ~tdet_2over1_s3 & ~tdet_3over1_s3;
  wire tdet_best2_s3 = tdet_2over0_s3 & tdet_2over1_s3 & ~tdet_3over2_s3;
  wire [1:0] tdet_best_s3 = tdet_best0_s3 ? 2'd0 : tdet_best1_s3 ? 2'd1 : tdet_best2_s3 ? 2'd2 :
      2'd3;
  wire tdet_decision_s3 = tdet_surv_s3[tdet_best_s3*SURV_W+SURV_W-1];

  // decisions of steps k - D - 1 and k - D - 2, per track
  reg [1:0] tdet_hist_ring[0:FRAME_LEN-1];
  wire [1:0] tdet_hist_old_s3 = tdet_hist_ring[FRAME_LEN-1];
  wire [1:0] tdet_hist_new_s3 = tdet_clear_s3 ? 2'b00 :
      tdet_step_s3 ? {tdet_hist_old_s3[0], tdet_decision_s3} : tdet_hist_old_s3;

  integer hist_position;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hist_position = 0; hist_position < FRAME_LEN; hist_position = hist_position + 1) begin
        tdet_hist_ring[hist_position] <= 2'b00;
      end
    end else begin
      tdet_hist_ring[0] <= tdet_hist_new_s3;
      for (hist_position = 1; hist_position < FRAME_LEN; hist_position = hist_position + 1) begin
        tdet_hist_ring[hist_position] <= tdet_hist_ring[hist_position-1];
      end
    end
  end

  // ideal value with the track's target
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] tdet_target_s3 = track_reg(stat_target, tdet_track_s3);
  /* verilator lint_on UNUSEDSIGNAL */
  // The ideal value is at most 3 * 128 in magnitude, so its top bit is a
  // copy of the sign and is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERR_W-1:0] tdet_ideal_s3 = signed_tap(
      tdet_decision_s3, tdet_target_s3[0+:TGT_W]
  ) + (signed_tap(
      tdet_hist_old_s3[0], tdet_target_s3[TGT_W+:TGT_W]
  ) + signed_tap(
      tdet_hist_old_s3[1], tdet_target_s3[2*TGT_W+:TGT_W]
  ));
  /* verilator lint_on UNUSEDSIGNAL */

  wire tdet_out_s3 = tdet_step_s3 & tdet_full_s3;
  wire [FLAG_W-1:0] tdet_flags_s3;
  assign tdet_flags_s3[FLAG_ERASE] = tdet_entry_s3[Y_W];
  assign tdet_flags_s3[FLAG_FREEZE] = tdet_freeze_s3;
  assign tdet_flags_s3[FLAG_SLIP] = tdet_entry_s3[Y_W+1];
  assign tdet_flags_s3[FLAG_PRE] = tdet_entry_s3[Y_W+2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdet_valid <= 1'b0;
      tdet_track <= SLOT_RESET;
      tdet_bit <= 1'b0;
      tdet_y <= {Y_W{1'b0}};
      tdet_s <= {TDET_S_W{1'b0}};
      tdet_flags <= {FLAG_W{1'b0}};
    end else begin
      tdet_valid <= tdet_out_s3;
      tdet_track <= tdet_track_s3;
      tdet_bit <= tdet_out_s3 & tdet_decision_s3;
      tdet_y <= tdet_out_s3 ? tdet_entry_s3[Y_W-1:0] : {Y_W{1'b0}};
      tdet_s <= tdet_out_s3 ? tdet_ideal_s3[TDET_S_W-1:0] : {TDET_S_W{1'b0}};
      tdet_flags <= tdet_out_s3 ? tdet_flags_s3 : {FLAG_W{1'b0}};
    end
  end

endmodule

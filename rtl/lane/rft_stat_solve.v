// Shared solver of the statistics engine, built around one 16x16 multiplier.
// A job runs in its track's turn: a solve takes the pending moments and the
// committed target in phase 0, issues its 21 products one per cycle and
// writes the store in phase 24, and a refresh turn moves the branch constants
// of up to two contexts by a target change. Store reads and writes fall in
// phases that are multiples of 4, which are the track's slot.
module rft_stat_solve #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    eq_track,
    stat_ctx_en,
    turn_pend,
    turn_refresh,
    turn_ctx,
    turn_moments,
    stat_delta,
    stat_commit_target,
    lregs_ctx_reset,
    pstore_stat_p1,
    pstore_stat_p2,
    pstore_stat_add,
    pstore_stat_weight,
    pstore_stat_tb0,
    pstore_stat_tb1,
    solve_track,
    solve_take,
    solve_lock,
    solve_refresh_read,
    stat_rd_ctx,
    stat_ps_we,
    stat_ps_track,
    stat_ps_ctx,
    stat_ps_p1,
    stat_ps_p2,
    stat_ps_add,
    stat_ps_weight,
    stat_ps_tb0,
    stat_ps_tb1,
    stat_singular,
    stat_singular_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer CTX_IDX_W = 4;
  localparam integer WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam integer TGT3_W = 3 * TGT_W;
  localparam integer TGT_DELTA_W = TGT_W + 1;
  localparam integer REFRESH_W = 5;
  localparam integer TURN_FRAMES = 7;

  // moments word
  localparam integer MEAN_W = 16;
  localparam integer SQ_W = 23;
  localparam integer MOM_W = 3 * MEAN_W + 6 * SQ_W;
  localparam integer F_M0 = 0;
  localparam integer F_M1 = MEAN_W;
  localparam integer F_M2 = 2 * MEAN_W;
  localparam integer F_S00 = 3 * MEAN_W;
  localparam integer F_S01 = F_S00 + SQ_W;
  localparam integer F_S02 = F_S01 + SQ_W;
  localparam integer F_S11 = F_S02 + SQ_W;
  localparam integer F_S12 = F_S11 + SQ_W;
  localparam integer F_S22 = F_S12 + SQ_W;

  // solver widths
  localparam integer OP_W = 16;
  localparam integer MUL_W = 16;
  localparam integer PROD_W = 2 * MUL_W;
  localparam integer COV_W = 29;
  localparam integer SCALE_W = 6;
  localparam signed [SCALE_W-1:0] VAR_SCALE = 6'sd4;
  localparam integer PAIR_W = COV_W + 15;
  localparam integer PAIR_SHIFT_W = 5;
  localparam signed [SCALE_W-1:0] PAIR_OFFSET = 6'sd14;
  localparam integer DIAG_CENTER = 14;
  localparam integer DIAG_UP = 6;
  localparam integer DIAG_DOWN = 7;
  localparam integer EXP_W = 5;
  localparam integer RECIP_W = 8;
  localparam integer RFULL_W = 16;
  localparam integer DNORM_W = 15;
  localparam integer NSHIFT_W = 3;
  localparam [NSHIFT_W-1:0] NSHIFT_MAX = 3'd4;
  localparam integer NSHIFT_N = {{(32 - NSHIFT_W) {1'b0}}, NSHIFT_MAX} + 1;
  localparam integer DOT_W = 34;
  localparam integer NEWTON_T_LSB = 8;
  localparam integer RECIP_LSB = DNORM_W - RECIP_W;
  localparam integer VAR_W = 28;
  localparam integer TAPHI_W = 16;
  localparam integer TAPHI_FRAC = 16;
  localparam integer VAR_FRAC = 12;
  localparam integer SUM_W = 32;
  localparam integer SVAL_W = 11;
  localparam integer MANT_W = 5;
  localparam integer LN_EXP_W = 12;
  localparam integer LN_MANT_W = 7;
  localparam integer LN_SUM_W = LN_EXP_W + 1;
  localparam [LN_SUM_W-1:0] LN_ROUND = 4;
  localparam [LN_SUM_W-4:0] ADD_MAX = 255;
  localparam [EXP_W-1:0] NORM_MSB = 5'd14;
  localparam [EXP_W-1:0] DNORM_MSB = 5'd15;
  localparam [EXP_W-1:0] MANT_MSB = 5'd5;
  localparam [EXP_W-1:0] WEIGHT_EXP = 5'd8;
  localparam [EXP_W-1:0] ADD_EXP = 5'd4;
  localparam [EXP_W-1:0] WSHIFT_MAX = 5'd15;
  localparam integer TB_FRAC = 12;
  localparam integer EQ_W = 2 * OP_W - 1;
  localparam integer RAW_W = 2 * OP_W;
  localparam integer TAP_WIDE_W = 28;
  localparam integer TSHIFT_W = 7;
  localparam signed [TSHIFT_W-1:0] TAP_SHIFT = 7'sd21;
  localparam signed [TSHIFT_W-1:0] TAP_SHIFT_MAX = 7'sd31;
  localparam integer ROUND_W = MEAN_W - 2;
  localparam integer TERM_W = 16;
  localparam integer Z_W = 26;
  localparam integer TBSUM_W = Z_W - TB_FRAC;
  localparam integer TBNEW_W = TBSUM_W + 1;

  // job phases
  localparam integer STEP_W = 5;
  localparam [STEP_W-1:0] PH_COV00 = 5'd2;
  localparam [STEP_W-1:0] PH_COV11 = 5'd3;
  localparam [STEP_W-1:0] PH_COV22 = 5'd4;
  localparam [STEP_W-1:0] PH_COV01 = 5'd5;
  localparam [STEP_W-1:0] PH_COV02 = 5'd6;
  localparam [STEP_W-1:0] PH_COV12 = 5'd7;
  localparam [STEP_W-1:0] PH_NORM00 = 5'd3;
  localparam [STEP_W-1:0] PH_NORM11 = 5'd4;
  localparam [STEP_W-1:0] PH_NORM22 = 5'd5;
  localparam [STEP_W-1:0] PH_NORM01 = 5'd6;
  localparam [STEP_W-1:0] PH_NORM02 = 5'd7;
  localparam [STEP_W-1:0] PH_NORM12 = 5'd8;
  localparam [STEP_W-1:0] PH_DET = 5'd8;
  localparam [STEP_W-1:0] PH_NUM1 = 5'd9;
  localparam [STEP_W-1:0] PH_DET_DONE = 5'd10;
  localparam [STEP_W-1:0] PH_NUM1_DONE = 5'd11;
  localparam [STEP_W-1:0] PH_NUM2 = 5'd12;
  localparam [STEP_W-1:0] PH_NUM2_DONE = 5'd13;
  localparam [STEP_W-1:0] PH_RECIP = 5'd15;
  localparam [STEP_W-1:0] PH_NUM2_NORM = 5'd16;
  localparam [STEP_W-1:0] PH_TAP1 = 5'd17;
  localparam [STEP_W-1:0] PH_TAP2 = 5'd18;
  localparam [STEP_W-1:0] PH_DOT = 5'd19;
  localparam [STEP_W-1:0] PH_DOT_DONE = 5'd20;
  localparam [STEP_W-1:0] PH_VAR_SCALED = 5'd21;
  localparam [STEP_W-1:0] PH_VAR_SPLIT = 5'd22;
  localparam [STEP_W-1:0] PH_TERMS = 5'd23;
  localparam [STEP_W-1:0] PH_Z_INIT = 5'd21;
  localparam [STEP_W-1:0] PH_Z_SUB = 5'd22;
  localparam [STEP_W-1:0] PH_Z_DONE = 5'd23;
  localparam [STEP_W-1:0] PH_LAST = 5'd24;
  localparam [STEP_W-1:0] PH_LOCK_END = 5'd7;
  // refresh of two contexts, read in phases 4 and 16 and written 8 later
  localparam [STEP_W-1:0] RF_READ_A = 5'd4;
  localparam [STEP_W-1:0] RF_READ_B = 5'd16;
  localparam [STEP_W-1:0] RF_Z_INIT = 5'd2;
  localparam [STEP_W-1:0] RF_Z_SUB = 5'd3;
  localparam [STEP_W-1:0] RF_Z_DONE = 5'd4;
  localparam [STEP_W-1:0] RF_WRITE = 5'd8;

  localparam signed [OP_W-1:0] OP_MAX = 16'sd32767;
  localparam signed [OP_W-1:0] OP_MIN = -16'sd32767;
  localparam signed [PRED_W-1:0] PRED_MAX = 8'sd127;
  localparam signed [PRED_W-1:0] PRED_MIN = -8'sd128;
  localparam signed [TB_W-1:0] TB_MAX = 10'sd511;
  localparam signed [TB_W-1:0] TB_MIN = -10'sd512;

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] eq_track;
  input wire [TPL-1:0] stat_ctx_en;
  input wire turn_pend;
  input wire [REFRESH_W-1:0] turn_refresh;
  input wire [CTX_IDX_W-1:0] turn_ctx;
  input wire [MOM_W-1:0] turn_moments;
  input wire [TPL*2*TGT_DELTA_W-1:0] stat_delta;
  input wire [TPL*TGT3_W-1:0] stat_commit_target;
  input wire [TPL-1:0] lregs_ctx_reset;
  input wire [PRED_W-1:0] pstore_stat_p1;
  input wire [PRED_W-1:0] pstore_stat_p2;
  input wire [ADD_W-1:0] pstore_stat_add;
  input wire [WEIGHT_W-1:0] pstore_stat_weight;
  input wire [TB_W-1:0] pstore_stat_tb0;
  input wire [TB_W-1:0] pstore_stat_tb1;
  output wire [SLOT_W-1:0] solve_track;
  output wire solve_take;
  output wire solve_lock;
  output wire solve_refresh_read;
  output wire [CTX_IDX_W-1:0] stat_rd_ctx;
  output wire stat_ps_we;
  output wire [SLOT_W-1:0] stat_ps_track;
  output wire [CTX_IDX_W-1:0] stat_ps_ctx;
  output wire [PRED_W-1:0] stat_ps_p1;
  output wire [PRED_W-1:0] stat_ps_p2;
  output wire [ADD_W-1:0] stat_ps_add;
  output wire [WEIGHT_W-1:0] stat_ps_weight;
  output wire [TB_W-1:0] stat_ps_tb0;
  output wire [TB_W-1:0] stat_ps_tb1;
  output wire stat_singular;
  output wire [SLOT_W-1:0] stat_singular_track;

  integer trk;

  // Position of the leading one plus one, zero for zero
  function [EXP_W-1:0] bit_length;
    input [SUM_W-1:0] value;
    integer position;
    begin
      bit_length = {EXP_W{1'b0}};
      for (position = 0; position < SUM_W; position = position + 1) begin
        if (value[position]) bit_length = position[EXP_W-1:0] + 1'b1;
      end
    end
  endfunction

  function track_bit;
    input [TPL-1:0] vector;
    input [SLOT_W-1:0] track;
    integer index;
    begin
      track_bit = 1'b0;
      for (index = 0; index < TPL; index = index + 1) begin
        if (track == index[SLOT_W-1:0]) track_bit = vector[index];
      end
    end
  endfunction


  function signed [OP_W-1:0] clip_op;
    input signed [SUM_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - OP_W) {1'b0}}, OP_MAX})) clip_op = OP_MAX;
      else if (value < $signed({{(SUM_W - OP_W) {1'b1}}, OP_MIN})) clip_op = OP_MIN;
      else clip_op = value[OP_W-1:0];
    end
  endfunction

  function op_outside;
    input signed [SUM_W-1:0] value;
    begin
      op_outside = (value > $signed({{(SUM_W - OP_W) {1'b0}}, OP_MAX})) ||
          (value < $signed({{(SUM_W - OP_W) {1'b1}}, OP_MIN}));
    end
  endfunction

  // Round half up at 2^(22 - delta - s). The scaled system gives the tap times
  // 2^-delta, with delta the exponent of r_k less that of the tap's residual,
  // and s is the numerator's own exponent. The shift comes first and the half
  // is added after it, as rnd(x, s) = floor((floor(x / 2^(s-1)) + 1) / 2),
  // which keeps the adder short. The shift is at least 4, so the value fits.
  function signed [TAP_WIDE_W-1:0] tap_rounded;
    input signed [RAW_W-1:0] raw;
    input [EXP_W-1:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [RAW_W-1:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [TAP_WIDE_W-1:0] sum;
    begin
      value = raw >>> shift;
      sum = value[TAP_WIDE_W-1:0] + {{(TAP_WIDE_W - 1) {1'b0}}, 1'b1};
      tap_rounded = sum >>> 1;
    end
  endfunction

  // clip to a predictor tap
  function signed [PRED_W-1:0] round_tap;
    input signed [TAP_WIDE_W-1:0] rounded;
    begin
      if (rounded > $signed({{(TAP_WIDE_W - PRED_W) {1'b0}}, PRED_MAX})) round_tap = PRED_MAX;
      else if (rounded < $signed({{(TAP_WIDE_W - PRED_W) {1'b1}}, PRED_MIN})) round_tap = PRED_MIN;
      else round_tap = rounded[PRED_W-1:0];
    end
  endfunction

  // The scaled tap for the variance. N' and R have 16 bits each, so the
  // rounded value stays within 16384 and needs no clip.
  function signed [TAPHI_W-1:0] round_tap_hi;
    input signed [PROD_W-1:0] value;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = (value + (1 <<< (TAPHI_FRAC - 1))) >>> TAPHI_FRAC;
      round_tap_hi = rounded[TAPHI_W-1:0];
    end
  endfunction


  function tap_outside;
    input signed [TAP_WIDE_W-1:0] rounded;
    begin
      tap_outside = (rounded > $signed({{(TAP_WIDE_W - PRED_W) {1'b0}}, PRED_MAX})) ||
          (rounded < $signed({{(TAP_WIDE_W - PRED_W) {1'b1}}, PRED_MIN}));
    end
  endfunction

  // covariance in 1/4096 from a second moment and the product of two means
  function signed [COV_W-1:0] covariance;
    input signed [SQ_W-1:0] moment;
    input signed [PROD_W-1:0] product;
    // the rounded product of two means fits the covariance
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = (product + 32'sd8) >>> 4;
      covariance = $signed({{(COV_W - SQ_W - 4) {moment[SQ_W-1]}}, moment, 4'd0}) -
          rounded[COV_W-1:0];
    end
  endfunction

  function signed [COV_W-1:0] non_negative;
    input signed [COV_W-1:0] value;
    begin
      non_negative = value[COV_W-1] ? {COV_W{1'b0}} : value;
    end
  endfunction

  // Adds the rounding half to a floored value and clips it. The half goes
  // to the low 16 bits only while the clip is decided on the whole value,
  // which keeps the carry chain short.
  function signed [OP_W-1:0] round_clip;
    input signed [PAIR_W-2:0] value;
    input round_up;
    reg [OP_W-1:0] sum;
    begin
      sum = value[OP_W-1:0] + {{(OP_W - 1) {1'b0}}, round_up};
      if (value > $signed(
              {{(PAIR_W - 1 - OP_W) {1'b0}}, OP_MAX}
          ) || (value == $signed(
              {{(PAIR_W - 1 - OP_W) {1'b0}}, OP_MAX}
          ) && round_up))
        round_clip = OP_MAX;
      else if (value < $signed(
              {{(PAIR_W - 1 - OP_W) {1'b1}}, OP_MIN}
          ) && !(value == $signed(
              {{(PAIR_W - 1 - OP_W) {1'b1}}, OP_MIN - 1'b1}
          ) && round_up))
        round_clip = OP_MIN;
      else round_clip = sum;
    end
  endfunction


  // round half up at 2^12 was folded into Z, so only the clip is left
  function signed [TB_W-1:0] clip_tb;
    input signed [TBNEW_W-1:0] value;
    begin
      if (value > $signed({{(TBNEW_W - TB_W) {1'b0}}, TB_MAX})) clip_tb = TB_MAX;
      else if (value < $signed({{(TBNEW_W - TB_W) {1'b1}}, TB_MIN})) clip_tb = TB_MIN;
      else clip_tb = value[TB_W-1:0];
    end
  endfunction

  function signed [SVAL_W-1:0] signed_term;
    input bit_value;
    input signed [TGT_DELTA_W-1:0] value;
    begin
      signed_term = bit_value ? {{(SVAL_W - TGT_DELTA_W) {value[TGT_DELTA_W-1]}}, value} :
          -{{(SVAL_W - TGT_DELTA_W) {value[TGT_DELTA_W-1]}}, value};
    end
  endfunction

  // turns
  wire [SLOT_W-1:0] turn_track;
  wire turn_start;

  rft_stat_turn #(
      .TURN_FRAMES(TURN_FRAMES)
  ) u_turn (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .turn_track(turn_track),
      .turn_start(turn_start)
  );

  // job control
  reg job_active;
  // one-hot phase, bit p set in phase p of a job (phase 0 is the start itself)
  reg [PH_LAST:1] job_hot;
  reg job_refresh;
  reg job_kill;
  reg [CTX_IDX_W-1:0] job_ctx;
  reg job_read_valid;

  wire job_has_refresh = turn_refresh != {REFRESH_W{1'b0}};
  wire job_start = turn_start && track_bit(
      stat_ctx_en, turn_track
  ) && !track_bit(
      lregs_ctx_reset, turn_track
  ) && (job_has_refresh || turn_pend);
  // A job ends in phase 24 and the next turn starts 25 cycles after it at the
  // earliest, so a start never meets an active job. The turn counter moves on
  // after phase 24 at the earliest, so it names the job's track throughout.
  wire job_on = job_start || job_active;
  wire job_is_refresh = job_active ? job_refresh : job_has_refresh;
  wire [SLOT_W-1:0] job_track_now = turn_track;
  // a copy of the job's track with few loads, for the store port and the kill
  reg [SLOT_W-1:0] job_track;
  wire job_dead = job_kill || track_bit(lregs_ctx_reset, job_track);
  wire job_solving = job_on && !job_is_refresh;
  wire job_refreshing = job_on && job_is_refresh;
  // step of the refresh context in flight, counted from its read
  wire refresh_read_phase = job_hot[RF_READ_A] || job_hot[RF_READ_B];
  wire refresh_read = job_refreshing && refresh_read_phase && job_has_refresh && !job_dead;
  wire refresh_write = job_active && job_refresh && (job_hot[RF_READ_A+RF_WRITE] || job_hot[RF_READ_B+RF_WRITE]) &&
      job_read_valid && !job_dead;
  // Context of the next refresh read, taken from the count a cycle ahead. The
  // count moves only at a read, a commit, a context reset or with CTX_EN, and
  // none of these can come between without stopping the read.
  reg [CTX_IDX_W-1:0] refresh_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_hot <= {PH_LAST{1'b0}};
      job_refresh <= 1'b0;
      job_kill <= 1'b0;
      job_track <= {SLOT_W{1'b0}};
      job_ctx <= {CTX_IDX_W{1'b0}};
      job_read_valid <= 1'b0;
      refresh_ctx <= {CTX_IDX_W{1'b0}};
    end else begin
      refresh_ctx <= -turn_refresh[CTX_IDX_W-1:0];
      if (job_start) begin
        job_active <= 1'b1;
        job_hot <= {{(PH_LAST - 1) {1'b0}}, 1'b1};
        job_refresh <= job_has_refresh;
        job_kill <= 1'b0;
        job_track <= turn_track;
      end else if (job_active) begin
        job_kill <= job_dead;
        if (job_hot[PH_LAST]) job_active <= 1'b0;
        job_hot <= {job_hot[PH_LAST-1:1], 1'b0};
      end
      if (job_start && !job_has_refresh) job_ctx <= turn_ctx;
      else if (refresh_read) job_ctx <= refresh_ctx;
      if (job_refreshing && refresh_read_phase) job_read_valid <= refresh_read;
    end
  end

  assign solve_track = job_track_now;
  assign solve_take = job_start && !job_has_refresh;
  assign solve_refresh_read = refresh_read;
  assign stat_rd_ctx = refresh_read_phase ? refresh_ctx : job_ctx;

  // The solve reads the pending register until phase 7, so the track's
  // pending writes are held off until then.
  assign solve_lock = job_solving && (job_start || (|job_hot[PH_LOCK_END:1]));

  // The means are copied in phase 0, which keeps the track multiplexer away
  // from the multiplier. The second moments are read from the locked pending
  // register.
  reg signed [MEAN_W-1:0] job_m0, job_m1, job_m2;

  // job registers, several of which take a second value once the first is used
  reg signed [TERM_W-1:0] job_x1, job_x2, job_x3;
  reg signed [COV_W-1:0] job_cov;
  reg signed [OP_W-1:0] job_c00, job_c11, job_c22, job_c01, job_c02, job_c12;
  reg signed [SCALE_W-1:0] job_a0, job_a1, job_a2;
  // D, then N2 from phase 12
  reg signed [EQ_W:0] job_det;
  reg signed [EQ_W:0] job_num1;
  reg [EXP_W-1:0] job_exp;
  // R0 from the table, then R from phase 16
  reg [RFULL_W-1:0] job_recip;
  // N'1, then N'2 from phase 17, each with its exponent
  reg signed [OP_W-1:0] job_numn;
  reg [NSHIFT_W-1:0] job_nshift1, job_nshift2;
  reg job_sing;
  reg signed [PRED_W-1:0] job_p1, job_p2;
  // D >> (e - 15) for the Newton step, then H1 from phase 18 and H2 from 19
  reg signed [TAPHI_W-1:0] job_h;
  // 4096*c00 less the dot product, then V from phase 22
  reg signed [DOT_W-1:0] job_dot;
  // Shifts of the next tap and variance products, set a phase ahead. The
  // variance shift is one-hot, so that its flops drive the shifter directly.
  reg [EXP_W-1:0] job_tap_shift;
  reg [NSHIFT_N-1:0] job_dot_shift;
  reg [EXP_W-1:0] job_vexp;
  reg [MANT_W-1:0] job_vmant;
  reg [ADD_W-1:0] job_add;
  reg [WEIGHT_W-1:0] job_weight;
  // B, then the two sums, then the rounded sums from the last step
  reg signed [Z_W-1:0] job_z0, job_z1;
  reg signed [PROD_W-1:0] job_prod;

  // branch terms of the context: the target for a solve, its change for a refresh
  reg [TGT3_W-1:0] job_target;
  reg [2*TGT_DELTA_W-1:0] job_delta;

  always @* begin
    job_target = {TGT3_W{1'b0}};
    job_delta  = {(2 * TGT_DELTA_W) {1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      if (job_track_now == trk[SLOT_W-1:0]) begin
        job_target = stat_commit_target[trk*TGT3_W+:TGT3_W];
        job_delta  = stat_delta[trk*2*TGT_DELTA_W+:2*TGT_DELTA_W];
      end
    end
  end

  wire [CTX_IDX_W-1:0] term_ctx = job_is_refresh ? refresh_ctx : turn_ctx;
  wire signed [TGT_DELTA_W-1:0] term_t0 = job_is_refresh ? {TGT_DELTA_W{1'b0}} :
      {job_target[TGT_W-1], job_target[0+:TGT_W]};
  wire signed [TGT_DELTA_W-1:0] term_t1 = job_is_refresh ? job_delta[0+:TGT_DELTA_W] :
      {job_target[2*TGT_W-1], job_target[TGT_W+:TGT_W]};
  wire signed [TGT_DELTA_W-1:0] term_t2 = job_is_refresh ? job_delta[TGT_DELTA_W+:TGT_DELTA_W] :
      {job_target[3*TGT_W-1], job_target[2*TGT_W+:TGT_W]};

  // means in 1/64, zero for a refresh; a mean never reaches 128
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MEAN_W-1:0] term_m0_half = job_m0 + 16'sd2;
  wire signed [MEAN_W-1:0] term_m1_half = job_m1 + 16'sd2;
  wire signed [MEAN_W-1:0] term_m2_half = job_m2 + 16'sd2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TERM_W-1:0] term_m0 = job_is_refresh ? {TERM_W{1'b0}} :
      {{(TERM_W - ROUND_W) {term_m0_half[MEAN_W-1]}}, term_m0_half[MEAN_W-1:2]};
  wire signed [TERM_W-1:0] term_m1 = job_is_refresh ? {TERM_W{1'b0}} :
      {{(TERM_W - ROUND_W) {term_m1_half[MEAN_W-1]}}, term_m1_half[MEAN_W-1:2]};
  wire signed [TERM_W-1:0] term_m2 = job_is_refresh ? {TERM_W{1'b0}} :
      {{(TERM_W - ROUND_W) {term_m2_half[MEAN_W-1]}}, term_m2_half[MEAN_W-1:2]};

  // the sums lie within -384 to 384, so their top bit is a sign copy
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SVAL_W-1:0] term_sa = signed_term(
      term_ctx[3], term_t0
  ) + signed_term(
      term_ctx[2], term_t1
  ) + signed_term(
      term_ctx[1], term_t2
  );
  wire signed [SVAL_W-1:0] term_sb = signed_term(
      term_ctx[2], term_t0
  ) + signed_term(
      term_ctx[1], term_t1
  ) + signed_term(
      term_ctx[0], term_t2
  );
  wire signed [SVAL_W-1:0] term_sc = signed_term(
      term_ctx[1], term_t0
  ) + signed_term(
      term_ctx[0], term_t1
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // The target sums are registered first and the means added in the next
  // cycle, which keeps the track multiplexers out of the adders.
  wire signed [TERM_W-1:0] term_x3 = {
    {(TERM_W - TGT_DELTA_W - 6) {term_t2[TGT_DELTA_W-1]}}, term_t2, 6'd0
  };
  wire signed [TERM_W-1:0] term_sa_wide = {{(TERM_W - SVAL_W) {term_sa[SVAL_W-1]}}, term_sa};
  wire signed [TERM_W-1:0] term_sb_wide = {{(TERM_W - SVAL_W) {term_sb[SVAL_W-1]}}, term_sb};
  wire signed [TERM_W-1:0] term_sc_wide = {{(TERM_W - SVAL_W) {term_sc[SVAL_W-1]}}, term_sc};
  // the largest sum is 64*384 + 8128, which fits 16 bits
  wire signed [TERM_W-1:0] term_x1 = {job_x1[TERM_W-7:0], 6'd0} + term_m1;
  wire signed [TERM_W-1:0] term_x2 = {job_x2[TERM_W-7:0], 6'd0} + term_m2;
  wire signed [TERM_W-1:0] term_x0 = {job_z0[TERM_W-7:0], 6'd0} + term_m0;
  // B plus the half of the final rounding at 2^12
  wire signed [Z_W-1:0] term_base = {{(Z_W - TERM_W - 6) {term_x0[TERM_W-1]}}, term_x0, 6'd0} +
      (1 <<< (TB_FRAC - 1));

  wire signed [SQ_W-1:0] job_s00 = turn_moments[F_S00+:SQ_W];
  wire signed [SQ_W-1:0] job_s01 = turn_moments[F_S01+:SQ_W];
  wire signed [SQ_W-1:0] job_s02 = turn_moments[F_S02+:SQ_W];
  wire signed [SQ_W-1:0] job_s11 = turn_moments[F_S11+:SQ_W];
  wire signed [SQ_W-1:0] job_s12 = turn_moments[F_S12+:SQ_W];
  wire signed [SQ_W-1:0] job_s22 = turn_moments[F_S22+:SQ_W];

  // multiplier operands by phase
  function signed [MUL_W-1:0] widen_pred;
    input signed [PRED_W-1:0] value;
    begin
      widen_pred = {{(MUL_W - PRED_W) {value[PRED_W-1]}}, value};
    end
  endfunction

  // Operand selects, registered from the next phase's one-hot bit so that
  // only a flop stands in front of the multiplier. A refresh uses phases 5 to
  // 7 and 17 to 19 for its two contexts. A solve issues no product in phases
  // 0, 15, 23 and 24.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PH_LAST:1] hot_next = job_start ? {{(PH_LAST - 1) {1'b0}}, 1'b1} : {job_hot[PH_LAST-1:1], 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire sel_sv = !job_is_refresh;
  wire sel_rf = job_is_refresh;
  wire a_m0_next = sel_sv && (hot_next[1] || hot_next[4] || hot_next[5]);
  wire a_m1_next = sel_sv && (hot_next[2] || hot_next[6]);
  wire a_m2_next = sel_sv && hot_next[3];
  wire a_c11_next = sel_sv && (hot_next[7] || hot_next[11]);
  wire a_c22_next = sel_sv && hot_next[8];
  wire a_c12_next = sel_sv && (hot_next[9] || hot_next[10] || hot_next[12]);
  wire a_numn_next = sel_sv && (hot_next[16] || hot_next[17]);
  wire a_h_next = sel_sv && (hot_next[13] || hot_next[18] || hot_next[19]);
  wire a_t_next = sel_sv && hot_next[14];
  wire a_p1_next = (sel_sv && hot_next[21]) || (sel_rf && (hot_next[6] || hot_next[18]));
  wire a_p2_next = (sel_sv && (hot_next[20] || hot_next[22])) ||
      (sel_rf && (hot_next[5] || hot_next[7] || hot_next[17] || hot_next[19]));
  wire b_m0_next = sel_sv && hot_next[1];
  wire b_m1_next = sel_sv && (hot_next[2] || hot_next[4]);
  wire b_m2_next = sel_sv && (hot_next[3] || hot_next[5] || hot_next[6]);
  wire b_c22_next = sel_sv && hot_next[7];
  wire b_c01_next = sel_sv && (hot_next[8] || hot_next[12] || hot_next[18]);
  wire b_c12_next = sel_sv && hot_next[9];
  wire b_c02_next = sel_sv && (hot_next[10] || hot_next[11] || hot_next[19]);
  wire b_recip_next = sel_sv && (hot_next[13] || hot_next[14] || hot_next[16] || hot_next[17]);
  wire b_x3_next = (sel_sv && hot_next[20]) || (sel_rf && (hot_next[5] || hot_next[17]));
  wire b_x1_next = (sel_sv && hot_next[21]) || (sel_rf && (hot_next[6] || hot_next[18]));
  wire b_x2_next = (sel_sv && hot_next[22]) || (sel_rf && (hot_next[7] || hot_next[19]));
  reg
      a_m0,
      a_m1,
      a_m2,
      a_c11,
      a_c22,
      a_c12,
      a_numn,
      a_h,
      a_t,
      a_p1,
      a_p2,
      b_m0,
      b_m1,
      b_m2,
      b_c22,
      b_c01,
      b_c12,
      b_c02,
      b_recip,
      b_x3,
      b_x1,
      b_x2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_m0 <= 1'b0;
      a_m1 <= 1'b0;
      a_m2 <= 1'b0;
      a_c11 <= 1'b0;
      a_c22 <= 1'b0;
      a_c12 <= 1'b0;
      a_numn <= 1'b0;
      a_h <= 1'b0;
      a_t <= 1'b0;
      a_p1 <= 1'b0;
      a_p2 <= 1'b0;
      b_m0 <= 1'b0;
      b_m1 <= 1'b0;
      b_m2 <= 1'b0;
      b_c22 <= 1'b0;
      b_c01 <= 1'b0;
      b_c12 <= 1'b0;
      b_c02 <= 1'b0;
      b_recip <= 1'b0;
      b_x3 <= 1'b0;
      b_x1 <= 1'b0;
      b_x2 <= 1'b0;
    end else begin
      a_m0 <= job_on && a_m0_next;
      a_m1 <= job_on && a_m1_next;
      a_m2 <= job_on && a_m2_next;
      a_c11 <= job_on && a_c11_next;
      a_c22 <= job_on && a_c22_next;
      a_c12 <= job_on && a_c12_next;
      a_numn <= job_on && a_numn_next;
      a_h <= job_on && a_h_next;
      a_t <= job_on && a_t_next;
      a_p1 <= job_on && a_p1_next;
      a_p2 <= job_on && a_p2_next;
      b_m0 <= job_on && b_m0_next;
      b_m1 <= job_on && b_m1_next;
      b_m2 <= job_on && b_m2_next;
      b_c22 <= job_on && b_c22_next;
      b_c01 <= job_on && b_c01_next;
      b_c12 <= job_on && b_c12_next;
      b_c02 <= job_on && b_c02_next;
      b_recip <= job_on && b_recip_next;
      b_x3 <= job_on && b_x3_next;
      b_x1 <= job_on && b_x1_next;
      b_x2 <= job_on && b_x2_next;
    end
  end

  // T of the Newton step comes straight from the product register
  wire [MUL_W-1:0] newton_t = {1'b0, job_prod[NEWTON_T_LSB+DNORM_W-1:NEWTON_T_LSB]};

  wire signed [MUL_W-1:0] mul_a = ({MUL_W{a_m0}} & job_m0) | ({MUL_W{a_m1}} & job_m1) |
      ({MUL_W{a_m2}} & job_m2) | ({MUL_W{a_c11}} & job_c11) | ({MUL_W{a_c22}} & job_c22) |
      ({MUL_W{a_c12}} & job_c12) | ({MUL_W{a_numn}} & job_numn) | ({MUL_W{a_h}} & job_h) |
      ({MUL_W{a_t}} & newton_t) | ({MUL_W{a_p1}} & widen_pred(
      job_p1
  )) | ({MUL_W{a_p2}} & widen_pred(
      job_p2
  ));
  wire signed [MUL_W-1:0] mul_b = ({MUL_W{b_m0}} & job_m0) | ({MUL_W{b_m1}} & job_m1) |
      ({MUL_W{b_m2}} & job_m2) | ({MUL_W{b_c22}} & job_c22) | ({MUL_W{b_c01}} & job_c01) |
      ({MUL_W{b_c12}} & job_c12) | ({MUL_W{b_c02}} & job_c02) | ({MUL_W{b_recip}} & job_recip) |
      ({MUL_W{b_x3}} & job_x3) | ({MUL_W{b_x1}} & job_x1) | ({MUL_W{b_x2}} & job_x2);

  always @(posedge clk) begin
    if (job_on) job_prod <= mul_a * mul_b;
  end

  // covariance of the phase, from its second moment and the product of means
  reg signed [SQ_W-1:0] cov_moment;
  reg cov_diag;

  always @* begin
    if (job_hot[PH_COV00]) cov_moment = job_s00;
    else if (job_hot[PH_COV11]) cov_moment = job_s11;
    else if (job_hot[PH_COV22]) cov_moment = job_s22;
    else if (job_hot[PH_COV01]) cov_moment = job_s01;
    else if (job_hot[PH_COV02]) cov_moment = job_s02;
    else cov_moment = job_s12;
  end

  always @* cov_diag = job_hot[PH_COV00] || job_hot[PH_COV11] || job_hot[PH_COV22];

  wire signed [COV_W-1:0] cov_value = covariance(cov_moment, job_prod);

  // Diagonal terms set their own exponent a from range tests on C (C of at
  // least 2^(13 + 2k), or below 2^(15 - 2k)) rather than from a bit length,
  // which keeps a priority chain off the shifter's select.
  reg [DIAG_UP:1] diag_up;
  reg [DIAG_DOWN:1] diag_down;
  reg signed [SCALE_W-1:0] norm_own;
  reg [PAIR_SHIFT_W-1:0] diag_shift;
  reg diag_pick;
  integer step;
  /* verilator lint_off UNUSEDSIGNAL */
  integer step_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (step = 1; step <= DIAG_UP; step = step + 1) begin
      diag_up[step] = |(job_cov >> (13 + 2 * step));
    end
    for (step = 1; step <= DIAG_DOWN; step = step + 1) begin
      diag_down[step] = ~|(job_cov >> (15 - 2 * step));
    end
    diag_pick  = !diag_up[1] && !diag_down[1];
    norm_own   = {SCALE_W{1'b0}};
    diag_shift = {PAIR_SHIFT_W{diag_pick}} & PAIR_OFFSET[PAIR_SHIFT_W-1:0];
    for (step = 1; step <= DIAG_UP; step = step + 1) begin
      diag_pick  = diag_up[step] && (step == DIAG_UP || !diag_up[step+1]);
      norm_own   = norm_own | ({SCALE_W{diag_pick}} & step[SCALE_W-1:0]);
      step_shift = DIAG_CENTER + 2 * step;
      diag_shift = diag_shift | ({PAIR_SHIFT_W{diag_pick}} & step_shift[PAIR_SHIFT_W-1:0]);
    end
    for (step = 1; step <= DIAG_DOWN; step = step + 1) begin
      diag_pick  = diag_down[step] && (step == DIAG_DOWN || !diag_down[step+1]);
      norm_own   = norm_own | ({SCALE_W{diag_pick}} & -step[SCALE_W-1:0]);
      step_shift = DIAG_CENTER - 2 * step;
      diag_shift = diag_shift | ({PAIR_SHIFT_W{diag_pick}} & step_shift[PAIR_SHIFT_W-1:0]);
    end
  end

  // A term is shifted right by 2a + 14, or a + a' + 14 summed a phase ahead
  // for an off-diagonal one, from C * 2^15, so that the bit below the result
  // is the rounding half.
  reg [PAIR_SHIFT_W-1:0] job_pair;
  wire norm_pair = job_hot[PH_NORM01] || job_hot[PH_NORM02] || job_hot[PH_NORM12];
  wire [PAIR_SHIFT_W-1:0] norm_shift = norm_pair ? job_pair : diag_shift;
  wire signed [PAIR_W-1:0] pair_wide = {job_cov, 15'd0};
  wire signed [PAIR_W-1:0] pair_shifted = pair_wide >>> norm_shift;
  wire signed [OP_W-1:0] norm_value = round_clip(pair_shifted[PAIR_W-1:1], pair_shifted[0]);

  // next pair shift
  wire signed [SCALE_W-1:0] pair_first = job_hot[PH_NORM12-1] ? job_a1 : job_a0;
  wire signed [SCALE_W-1:0] pair_second = job_hot[PH_NORM01-1] ? job_a1 : job_a2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALE_W-1:0] pair_next = pair_first + pair_second + PAIR_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */

  // determinant, numerators, reciprocal
  wire signed [EQ_W:0] prod_eq = {job_prod[EQ_W-1], job_prod[EQ_W-1:0]};
  wire signed [EQ_W:0] det_final = job_det - prod_eq;
  wire det_singular = det_final <= (job_det >>> 6);
  // A solve that is not singular has e of at least 21, so every
  // normalization below is a right shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EQ_W:0] det_newton = job_det >> (job_exp - DNORM_MSB);
  /* verilator lint_on UNUSEDSIGNAL */
  // the table takes the seven bits of D >> (e - 8) below its leading one
  wire [RECIP_W-1:0] table_recip;
  // R = (R0 * 2^15 - R0 * T) >> 7, which lies in 16385 to 32767
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECIP_W+DNORM_W-1:0] newton_sum = {job_recip[RECIP_W-1:0], {DNORM_W{1'b0}}} -
      job_prod[RECIP_W+DNORM_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // N1 in phase 12 and N2 in phase 16, scaled to the normalized determinant
  // with the least exponent s of 0 to 4 that fits
  wire signed [EQ_W:0] num_source = job_hot[PH_NUM2_NORM] ? job_det : job_num1;
  wire signed [SUM_W-1:0] num_base = num_source >>> (job_exp - NORM_MSB);
  wire num_fit0 = !op_outside(num_base);
  wire num_fit1 = !op_outside(num_base >>> 1);
  wire num_fit2 = !op_outside(num_base >>> 2);
  wire num_fit3 = !op_outside(num_base >>> 3);
  wire num_fit4 = !op_outside(num_base >>> 4);
  wire [NSHIFT_W-1:0] num_shift = num_fit0 ? 3'd0 : num_fit1 ? 3'd1 : num_fit2 ? 3'd2 :
      num_fit3 ? 3'd3 : NSHIFT_MAX;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] num_shifted = num_base >>> num_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [OP_W-1:0] num_value = num_shifted[OP_W-1:0];
  wire num_outside = !num_fit4;

  // Taps in the scale of each residual. The shift of each tap is formed a
  // phase ahead, from N'1's exponent in phase 16 and N'2's in phase 17.
  wire signed [SCALE_W-1:0] tap_delta = job_hot[PH_TAP1-1] ? (job_a0 - job_a1) : (job_a0 - job_a2);
  wire [NSHIFT_W-1:0] tap_nshift = job_hot[PH_TAP1-1] ? job_nshift1 : job_nshift2;
  // 21 - delta - s lies in 4 to 34, and a shift past 31 leaves only the sign
  wire signed [TSHIFT_W-1:0] tap_shift_full = TAP_SHIFT - {tap_delta[SCALE_W-1], tap_delta} -
      $signed(
      {{(TSHIFT_W - NSHIFT_W) {1'b0}}, tap_nshift}
  );
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TSHIFT_W-1:0] tap_shift = (tap_shift_full > TAP_SHIFT_MAX) ? TAP_SHIFT_MAX :
      tap_shift_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TAP_WIDE_W-1:0] tap_value = tap_rounded(job_prod, job_tap_shift);

  // variance from v = (4096*c00 + 2047 - the two products) >> 12
  wire signed [DOT_W-1:0] dot_base = {
    {(DOT_W - OP_W - VAR_FRAC) {job_c00[OP_W-1]}}, job_c00, 1'b0, {(VAR_FRAC - 1) {1'b1}}
  };
  wire signed [DOT_W-1:0] prod_dot = {{(DOT_W - PROD_W) {job_prod[PROD_W-1]}}, job_prod};
  reg signed [DOT_W-1:0] dot_term;
  integer k;
  always @* begin
    dot_term = {DOT_W{1'b0}};
    for (k = 0; k < NSHIFT_N; k = k + 1) begin
      dot_term = dot_term | ((prod_dot <<< k) & {DOT_W{job_dot_shift[k]}});
    end
  end
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DOT_W-1:0] var_value = job_dot >>> VAR_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] var_wide = var_value[SUM_W-1:0];
  wire signed [SCALE_W-1:0] var_scale = job_a0 + job_a0 - VAR_SCALE;
  wire signed [SUM_W-1:0] var_shifted = (var_scale >= 0) ? var_wide <<< var_scale :
      var_wide >>> (-var_scale);
  wire var_low = var_shifted <= 0;
  wire [VAR_W-1:0] job_vpos = job_dot[VAR_W-1:0];
  wire [EXP_W-1:0] var_len = bit_length({{(SUM_W - VAR_W) {1'b0}}, job_vpos});
  wire [EXP_W-1:0] var_exp = var_len - 1'b1;
  // the tables take the five bits below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAR_W-1:0] var_frac = (var_exp >= MANT_MSB) ? job_vpos >> (var_exp - MANT_MSB) :
      job_vpos << (MANT_MSB - var_exp);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LN_EXP_W-1:0] table_ln_exp;
  wire [LN_MANT_W-1:0] table_ln_mant;
  wire [WMANT_W-1:0] table_wmant;
  // the sum is in 1/8 and drops its fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LN_SUM_W-1:0] ln_sum = {1'b0, table_ln_exp} +
      {{(LN_SUM_W - LN_MANT_W) {1'b0}}, table_ln_mant} + LN_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LN_SUM_W-3-1:0] ln_add = ln_sum[LN_SUM_W-1:3];
  wire var_small = job_vexp < WEIGHT_EXP;
  wire var_tiny = job_vexp < ADD_EXP;
  wire [EXP_W-1:0] wshift_full = job_vexp - WEIGHT_EXP;
  wire [WSHIFT_W-1:0] wshift = var_small ? {WSHIFT_W{1'b0}} :
      (wshift_full > WSHIFT_MAX) ? {WSHIFT_W{1'b1}} : wshift_full[WSHIFT_W-1:0];
  wire [WMANT_W-1:0] wmant = var_small ? {WMANT_W{1'b1}} : table_wmant;
  wire [ADD_W-1:0] add_final = var_tiny ? {ADD_W{1'b0}} :
      (ln_add > ADD_MAX) ? {ADD_W{1'b1}} : ln_add[ADD_W-1:0];

  rft_stat_tables u_tables (
      .recip_index(det_newton[DNORM_W-2:RECIP_LSB]),
      .ln_exp(job_vexp - ADD_EXP),
      .ln_mant(job_vmant),
      .tbl_recip(table_recip),
      .tbl_ln_exp(table_ln_exp),
      .tbl_ln_mant(table_ln_mant),
      .tbl_weight_mant(table_wmant)
  );

  // branch constants: Z = B +- P2*x3 - P1*x1 - P2*x2
  wire signed [Z_W-1:0] prod_z = job_prod[Z_W-1:0];
  wire z_init = job_refresh ? (job_hot[RF_READ_A+RF_Z_INIT] || job_hot[RF_READ_B+RF_Z_INIT]) :
      job_hot[PH_Z_INIT];
  wire z_sub = job_refresh ? (job_hot[RF_READ_A+RF_Z_SUB] || job_hot[RF_READ_B+RF_Z_SUB]) :
      job_hot[PH_Z_SUB];
  wire z_done = job_refresh ? (job_hot[RF_READ_A+RF_Z_DONE] || job_hot[RF_READ_B+RF_Z_DONE]) :
      job_hot[PH_Z_DONE];
  // the rounding half is already in Z, so the fraction drops out
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [Z_W-1:0] z_final0 = job_z0 - prod_z;
  wire signed [Z_W-1:0] z_final1 = job_z1 - prod_z;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TBSUM_W-1:0] job_sum0 = job_z0[TBSUM_W-1:0];
  wire signed [TBSUM_W-1:0] job_sum1 = job_z1[TBSUM_W-1:0];
  wire load_terms = job_is_refresh ? refresh_read : job_start;
  reg finish_terms;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) finish_terms <= 1'b0;
    else finish_terms <= job_on && load_terms;
  end

  always @(posedge clk) begin
    if (job_start && !job_has_refresh) begin
      job_m0 <= turn_moments[F_M0+:MEAN_W];
      job_m1 <= turn_moments[F_M1+:MEAN_W];
      job_m2 <= turn_moments[F_M2+:MEAN_W];
    end
    if (job_on && load_terms) begin
      job_x1 <= term_sb_wide;
      job_x2 <= term_sc_wide;
      job_x3 <= term_x3;
    end
    if (finish_terms) begin
      job_x1 <= term_x1;
      job_x2 <= term_x2;
    end

    if (job_solving) begin
      // covariances and their normalized forms
      if (|job_hot[PH_COV12:PH_COV00]) job_cov <= cov_diag ? non_negative(cov_value) : cov_value;
      if (job_hot[PH_NORM00]) begin
        job_c00 <= norm_value;
        job_a0  <= norm_own;
      end
      if (job_hot[PH_NORM11]) begin
        job_c11 <= norm_value;
        job_a1  <= norm_own;
      end
      if (job_hot[PH_NORM22]) begin
        job_c22 <= norm_value;
        job_a2  <= norm_own;
      end
      if (|job_hot[PH_NORM12-1:PH_NORM01-1]) job_pair <= pair_next[PAIR_SHIFT_W-1:0];
      if (job_hot[PH_NORM01]) job_c01 <= norm_value;
      if (job_hot[PH_NORM02]) job_c02 <= norm_value;
      if (job_hot[PH_NORM12]) job_c12 <= norm_value;

      // normal equations
      if (job_hot[PH_DET]) job_det <= prod_eq;
      if (job_hot[PH_DET_DONE]) begin
        job_det  <= det_final;
        job_sing <= det_singular;
      end
      if (job_hot[PH_NUM1]) job_num1 <= prod_eq;
      if (job_hot[PH_NUM1_DONE]) begin
        job_num1 <= job_num1 - prod_eq;
        job_exp  <= job_det[EQ_W] ? {EXP_W{1'b0}} : bit_length(job_det);
      end
      if (job_hot[PH_NUM2]) begin
        job_det <= prod_eq;
        job_recip <= {{(RFULL_W - RECIP_W) {1'b0}}, table_recip};
        job_h <= {1'b0, det_newton[DNORM_W-1:0]};
        job_numn <= num_value;
        job_nshift1 <= num_shift;
        job_sing <= job_sing || num_outside;
      end
      if (job_hot[PH_NUM2_DONE]) job_det <= job_det - prod_eq;

      // one Newton step on the reciprocal
      if (job_hot[PH_RECIP]) job_recip <= newton_sum[RECIP_W+DNORM_W-1:RECIP_W-1];
      if (job_hot[PH_NUM2_NORM]) begin
        job_numn <= num_value;
        job_nshift2 <= num_shift;
        job_sing <= job_sing || num_outside;
      end

      // taps
      if (job_hot[PH_TAP1-1] || job_hot[PH_TAP1]) job_tap_shift <= tap_shift[EXP_W-1:0];
      if (job_hot[PH_TAP1]) begin
        job_p1 <= round_tap(tap_value);
        job_h <= round_tap_hi(job_prod);
        job_sing <= job_sing || tap_outside(tap_value);
      end
      if (job_hot[PH_TAP2]) begin
        job_p2 <= round_tap(tap_value);
        job_h <= round_tap_hi(job_prod);
        job_sing <= job_sing || tap_outside(tap_value);
      end

      // variance terms
      if (job_hot[PH_DOT-1]) job_dot_shift <= {{(NSHIFT_N - 1) {1'b0}}, 1'b1} << job_nshift1;
      if (job_hot[PH_DOT]) job_dot_shift <= {{(NSHIFT_N - 1) {1'b0}}, 1'b1} << job_nshift2;
      if (job_hot[PH_DOT]) job_dot <= dot_base - dot_term;
      if (job_hot[PH_DOT_DONE]) job_dot <= job_dot - dot_term;
      if (job_hot[PH_VAR_SCALED])
        job_dot <= var_low ? {{(DOT_W - 1) {1'b0}}, 1'b1} :
            {{(DOT_W - VAR_W) {1'b0}}, var_shifted[VAR_W-1:0]};
      if (job_hot[PH_VAR_SPLIT]) begin
        job_vexp  <= var_exp;
        job_vmant <= var_frac[MANT_W-1:0];
      end
      if (job_hot[PH_TERMS]) begin
        job_add <= add_final;
        job_weight <= {wshift, wmant};
      end
    end

    // refresh reads the stored taps
    if (refresh_read) begin
      job_p1 <= pstore_stat_p1;
      job_p2 <= pstore_stat_p2;
    end

    // branch constants, shared by solves and refreshes
    if (job_on && load_terms) job_z0 <= {{(Z_W - TERM_W) {term_sa_wide[TERM_W-1]}}, term_sa_wide};
    if (finish_terms) begin
      job_z0 <= term_base;
      job_z1 <= term_base;
    end
    if (job_on && z_init) begin
      job_z0 <= job_z0 + prod_z;
      job_z1 <= job_z0 - prod_z;
    end
    if (job_on && z_sub) begin
      job_z0 <= job_z0 - prod_z;
      job_z1 <= job_z1 - prod_z;
    end
    if (job_on && z_done) begin
      job_z0 <= {{TB_FRAC{z_final0[Z_W-1]}}, z_final0[Z_W-1:TB_FRAC]};
      job_z1 <= {{TB_FRAC{z_final1[Z_W-1]}}, z_final1[Z_W-1:TB_FRAC]};
    end
  end

  // store write: a solve in phase 24, a refresh in phase 4 + 12j + 8
  wire refresh_taps_held = (pstore_stat_p1 == job_p1) && (pstore_stat_p2 == job_p2);
  // The store port decodes the job's own registered kind, not the kind of a
  // job starting this cycle, which keeps the turn counter and its track
  // lookup off the store's write and read-back paths. A write comes only
  // from an active job, so the port carries the same values.
  wire solve_end = job_active && !job_refresh && job_hot[PH_LAST] && !job_dead;
  wire signed [TBNEW_W-1:0] tb_base0 = job_refresh ?
      {{(TBNEW_W - TB_W) {pstore_stat_tb0[TB_W-1]}}, pstore_stat_tb0} : {TBNEW_W{1'b0}};
  wire signed [TBNEW_W-1:0] tb_base1 = job_refresh ?
      {{(TBNEW_W - TB_W) {pstore_stat_tb1[TB_W-1]}}, pstore_stat_tb1} : {TBNEW_W{1'b0}};

  assign stat_ps_track = job_track;
  assign stat_ps_ctx = job_ctx;
  // A refresh whose taps changed writes the stored values back unchanged, which
  // keeps the comparison out of the store's write enable.
  assign stat_ps_we = (solve_end && !job_sing) || refresh_write;
  assign stat_ps_p1 = job_refresh ? pstore_stat_p1 : job_p1;
  assign stat_ps_p2 = job_refresh ? pstore_stat_p2 : job_p2;
  assign stat_ps_add = job_refresh ? pstore_stat_add : job_add;
  assign stat_ps_weight = job_refresh ? pstore_stat_weight : job_weight;
  wire [TB_W-1:0] tb_moved0 = clip_tb(tb_base0 + {job_sum0[TBSUM_W-1], job_sum0});
  wire [TB_W-1:0] tb_moved1 = clip_tb(tb_base1 + {job_sum1[TBSUM_W-1], job_sum1});
  wire tb_kept = job_refresh && !refresh_taps_held;
  assign stat_ps_tb0 = tb_kept ? pstore_stat_tb0 : tb_moved0;
  assign stat_ps_tb1 = tb_kept ? pstore_stat_tb1 : tb_moved1;
  assign stat_singular = solve_end && job_sing;
  assign stat_singular_track = job_track;

endmodule

// Front-end conditioning for the tracks of one lane. A free-running slot
// counter tags the words, and a 0-3 cycle delay after the ADC port absorbs a
// moved frame marker, so the slot order never jumps. Each word then runs
// through four stages (DC residual, filters and square, detectors and
// asymmetry term, DC loop update), and every per-track state register rides
// along with its word in a four-entry ring that closes within one frame.
module rft_fe #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    adc_sample,
    adc_frame,
    lregs_trk_ctrl,
    lregs_fe_dc,
    lregs_fe_asym,
    lregs_fe_ta,
    lregs_fe_dropout,
    lregs_agc_loop,
    fe_valid,
    fe_track,
    fe_sample,
    fe_flags,
    fe_ofs_code,
    fe_event,
    fe_event_track,
    fe_ta_active,
    fe_dropout_active
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // register fields
  localparam integer SHIFT_W = 4;
  localparam integer LEVEL_W = 8;
  localparam integer ALPHA_W = 10;
  localparam integer DC_OFS_INIT_LSB = 0;
  localparam integer DC_SHIFT_LSB = 8;
  localparam integer DC_FAST_SHIFT_LSB = 12;
  localparam integer ASYM_ALPHA_LSB = 0;
  localparam integer TA_THRESH_LSB = 0;
  localparam integer TA_RELEASE_LSB = 8;
  localparam integer TA_SHIFT_LSB = 16;
  localparam integer DO_THRESH_LSB = 0;
  localparam integer DO_COUNT_LSB = 8;
  localparam integer DO_ENV_SHIFT_LSB = 16;

  // datapath widths
  localparam integer DC_W = 24;
  localparam integer DC_FRAC = 16;
  localparam integer DC_SUM_W = 26;
  localparam integer ROUND_W = 2;
  localparam integer HYST_W = 2;
  localparam integer HYST_LSB = DC_FRAC - 4;
  localparam integer BAND_W = DC_SUM_W + 1;
  localparam integer MAG_W = X_W - 1;
  localparam integer SQ_W = 2 * MAG_W - 1;
  localparam integer FILT_FRAC = 8;
  localparam integer BASE_W = X_W + FILT_FRAC;
  localparam integer ENV_W = MAG_W + FILT_FRAC;
  localparam integer LEVEL_SCALE = FILT_FRAC + 1;
  localparam integer WEAK_W = 8;
  localparam integer ASYM_FRAC = 16;
  localparam integer ASYM_PROD_W = ALPHA_W + SQ_W;
  localparam integer ASYM_W = X_W + 1;
  localparam integer XQ_DIFF_W = X_W + 2;
  localparam integer DELAY_W = 2;
  localparam integer ADC_TAPS = FRAME_LEN;
  localparam integer WINDOW_W = 2;

  localparam signed [X_W-1:0] XQ_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam signed [X_W-1:0] XQ_MIN = {1'b1, {(X_W - 1) {1'b0}}};
  localparam signed [DC_W-1:0] DC_MAX = {1'b0, {(DC_W - 1) {1'b1}}};
  localparam signed [DC_W-1:0] DC_MIN = {1'b1, {(DC_W - 1) {1'b0}}};
  localparam signed [ADC_W-1:0] ADC_FULL_POS = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam signed [ADC_W-1:0] ADC_FULL_NEG = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam [WEAK_W-1:0] WEAK_MAX = {WEAK_W{1'b1}};
  localparam [WINDOW_W-1:0] WINDOW_REST = FRAME_LEN[WINDOW_W-1:0] - 1'b1;
  localparam [FRAME_LEN-1:0] SEL_RESET = {{(FRAME_LEN - 1) {1'b0}}, 1'b1};
  localparam [FRAME_LEN-1:0] SEL_RESET_S4 = {SEL_RESET[2:0], SEL_RESET[FRAME_LEN-1:3]};

  input wire clk;
  input wire rst_n;
  input wire [ADC_W-1:0] adc_sample;
  input wire adc_frame;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_fe_dc;
  input wire [TPL*REG_W-1:0] lregs_fe_asym;
  input wire [TPL*REG_W-1:0] lregs_fe_ta;
  input wire [TPL*REG_W-1:0] lregs_fe_dropout;
  input wire [TPL*REG_W-1:0] lregs_agc_loop;
  output reg fe_valid;
  output wire [SLOT_W-1:0] fe_track;
  output reg [X_W-1:0] fe_sample;
  output reg [FLAG_W-1:0] fe_flags;
  output reg [OFS_W-1:0] fe_ofs_code;
  output reg [EVT_W-1:0] fe_event;
  output wire [SLOT_W-1:0] fe_event_track;
  output reg [TPL-1:0] fe_ta_active;
  output reg [TPL-1:0] fe_dropout_active;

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

  // The same, with the slot given one-hot
  function [REG_W-1:0] track_reg_hot;
    input [TPL*REG_W-1:0] image;
    input [FRAME_LEN-1:0] select;
    integer k;
    begin
      track_reg_hot = {REG_W{1'b0}};
      for (k = 0; k < TPL; k = k + 1) begin
        track_reg_hot = track_reg_hot | (image[k*REG_W+:REG_W] & {REG_W{select[k]}});
      end
    end
  endfunction

  // slot counter and stage slots
  reg [SLOT_W-1:0] fe_slot_s1;
  // Stages 2 to 4 select their track's fields by a one-hot copy of the
  // counter, rotated by the stage, to keep the slot decode off the paths into
  // the asymmetry multiply and the DC loop. The binary slot of stage 4 is left
  // for the bound checkers.
  reg [FRAME_LEN-1:0] fe_sel_s1;
  wire [FRAME_LEN-1:0] fe_sel_s2 = {fe_sel_s1[0], fe_sel_s1[FRAME_LEN-1:1]};
  wire [FRAME_LEN-1:0] fe_sel_s3 = {fe_sel_s2[0], fe_sel_s2[FRAME_LEN-1:1]};
  wire [FRAME_LEN-1:0] fe_sel_s4 = {fe_sel_s3[0], fe_sel_s3[FRAME_LEN-1:1]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] fe_slot_s4 = fe_slot_s1 - 2'd3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Only a few fields of each register image are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] fe_ctrl_s1 = track_reg(lregs_trk_ctrl, fe_slot_s1);
  wire [REG_W-1:0] fe_ta_cfg_s2 = track_reg_hot(lregs_fe_ta, fe_sel_s2);
  wire [REG_W-1:0] fe_do_cfg_s2 = track_reg_hot(lregs_fe_dropout, fe_sel_s2);
  wire [REG_W-1:0] fe_asym_cfg_s3 = track_reg_hot(lregs_fe_asym, fe_sel_s3);
  wire [REG_W-1:0] fe_ta_cfg_s3 = track_reg_hot(lregs_fe_ta, fe_sel_s3);
  wire [REG_W-1:0] fe_do_cfg_s3 = track_reg_hot(lregs_fe_dropout, fe_sel_s3);
  wire [REG_W-1:0] fe_ctrl_s4 = track_reg_hot(lregs_trk_ctrl, fe_sel_s4);
  wire [REG_W-1:0] fe_dc_cfg_s4 = track_reg_hot(lregs_fe_dc, fe_sel_s4);
  wire [REG_W-1:0] fe_loop_cfg_s4 = track_reg_hot(lregs_agc_loop, fe_sel_s4);
  /* verilator lint_on UNUSEDSIGNAL */

  // ADC port and alignment delay
  reg [ADC_W-1:0] fe_adc_q;
  reg fe_frame_q;
  reg [(ADC_TAPS-1)*ADC_W-1:0] fe_adc_line;
  reg [ADC_TAPS-2:0] fe_frame_line;
  reg [DELAY_W-1:0] fe_delay;
  reg fe_armed;
  reg fe_locked;
  reg [WINDOW_W-1:0] fe_window_left;

  wire [ADC_TAPS*ADC_W-1:0] fe_adc_taps = {fe_adc_line, fe_adc_q};
  wire [ADC_TAPS-1:0] fe_frame_taps = {fe_frame_line, fe_frame_q};
  wire [DELAY_W-1:0] fe_delay_need = -fe_slot_s1;
  wire [DELAY_W-1:0] fe_delay_sel = fe_frame_q ? fe_delay_need : fe_delay;
  wire fe_realign = fe_frame_q & fe_armed & (fe_delay_need != fe_delay);

  // the sample taken into stage 1 and whether it is the marked one
  wire signed [ADC_W-1:0] fe_adc_s1 = fe_adc_taps[fe_delay_sel*ADC_W+:ADC_W];
  wire fe_mark_s1 = fe_frame_taps[fe_delay_sel];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_adc_q <= {ADC_W{1'b0}};
      fe_frame_q <= 1'b0;
      fe_adc_line <= {((ADC_TAPS - 1) * ADC_W) {1'b0}};
      fe_frame_line <= {(ADC_TAPS - 1) {1'b0}};
      fe_delay <= {DELAY_W{1'b0}};
      fe_armed <= 1'b0;
      fe_locked <= 1'b0;
      fe_window_left <= {WINDOW_W{1'b0}};
      fe_slot_s1 <= {SLOT_W{1'b0}};
      fe_sel_s1 <= SEL_RESET;
    end else begin
      fe_adc_q <= adc_sample;
      fe_frame_q <= adc_frame;
      fe_adc_line <= {fe_adc_line[(ADC_TAPS-2)*ADC_W-1:0], fe_adc_q};
      fe_frame_line <= {fe_frame_line[ADC_TAPS-3:0], fe_frame_q};
      fe_delay <= fe_delay_sel;
      fe_armed <= fe_armed | fe_frame_q;
      fe_locked <= fe_locked | fe_mark_s1;
      if (fe_realign) fe_window_left <= WINDOW_REST;
      else if (fe_window_left != {WINDOW_W{1'b0}}) fe_window_left <= fe_window_left - 1'b1;
      fe_slot_s1 <= fe_slot_s1 + 1'b1;
      fe_sel_s1  <= {fe_sel_s1[FRAME_LEN-2:0], fe_sel_s1[FRAME_LEN-1]};
    end
  end

  // Stage 1: residual and saturation
  reg signed [DC_W-1:0] fe_dc_s1;
  reg [OFS_W-1:0] fe_code_s1;
  reg [BASE_W-1:0] fe_base_s1;
  reg [ENV_W-1:0] fe_env_s1;
  reg [WEAK_W-1:0] fe_weak_s1;
  reg fe_ta_s1;
  reg fe_do_s1;

  wire fe_en_s1 = fe_ctrl_s1[F_CTRL_ENABLE];
  wire fe_valid_s1 = fe_en_s1 & (fe_locked | fe_mark_s1);
  wire fe_window_s1 = fe_realign | (fe_window_left != {WINDOW_W{1'b0}});
  // The residual against the code sent lies in -3/16 to 1 + 3/16 of a code,
  // so rounding 2r to whole half codes gives 0 to 2.
  wire [ROUND_W-1:0] fe_round_s1 = {fe_dc_s1[DC_FRAC] ^ fe_code_s1[0], fe_dc_s1[DC_FRAC-1]} +
      {1'b0, fe_dc_s1[DC_FRAC-2]};
  wire signed [X_W-1:0] fe_xd_s1 = {{(X_W - ADC_W - 1) {fe_adc_s1[ADC_W-1]}}, fe_adc_s1, 1'b0} -
      $signed(
      {{(X_W - ROUND_W) {1'b0}}, fe_round_s1}
  );
  wire [MAG_W-1:0] fe_xd_neg_s1 = -fe_xd_s1[MAG_W-1:0];
  wire [MAG_W-1:0] fe_mag_s1 = fe_xd_s1[X_W-1] ? fe_xd_neg_s1 : fe_xd_s1[MAG_W-1:0];
  wire fe_sat_s1 = fe_valid_s1 & ((fe_adc_s1 == ADC_FULL_POS) | (fe_adc_s1 == ADC_FULL_NEG));

  reg fe_en_s2;
  reg fe_valid_s2;
  reg fe_sat_s2;
  reg fe_ferr_s2;
  reg signed [X_W-1:0] fe_xd_s2;
  reg [MAG_W-1:0] fe_mag_s2;
  reg signed [DC_W-1:0] fe_dc_s2;
  reg [OFS_W-1:0] fe_code_s2;
  reg signed [BASE_W-1:0] fe_base_s2;
  reg [ENV_W-1:0] fe_env_s2;
  reg [WEAK_W-1:0] fe_weak_s2;
  reg fe_ta_s2;
  reg fe_do_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_en_s2 <= 1'b0;
      fe_valid_s2 <= 1'b0;
      fe_sat_s2 <= 1'b0;
      fe_ferr_s2 <= 1'b0;
      fe_xd_s2 <= {X_W{1'b0}};
      fe_mag_s2 <= {MAG_W{1'b0}};
      fe_dc_s2 <= {DC_W{1'b0}};
      fe_code_s2 <= {OFS_W{1'b0}};
      fe_base_s2 <= {BASE_W{1'b0}};
      fe_env_s2 <= {ENV_W{1'b0}};
      fe_weak_s2 <= {WEAK_W{1'b0}};
      fe_ta_s2 <= 1'b0;
      fe_do_s2 <= 1'b0;
    end else begin
      fe_en_s2 <= fe_en_s1;
      fe_valid_s2 <= fe_valid_s1;
      fe_sat_s2 <= fe_sat_s1;
      fe_ferr_s2 <= fe_valid_s1 & fe_window_s1;
      fe_xd_s2 <= fe_xd_s1;
      fe_mag_s2 <= fe_mag_s1;
      fe_dc_s2 <= fe_dc_s1;
      fe_code_s2 <= fe_code_s1;
      fe_base_s2 <= fe_base_s1;
      fe_env_s2 <= fe_env_s1;
      fe_weak_s2 <= fe_weak_s1;
      fe_ta_s2 <= fe_ta_s1;
      fe_do_s2 <= fe_do_s1;
    end
  end

  // Stage 2: baseline and envelope filters, square
  wire [SHIFT_W-1:0] fe_ta_shift_s2 = fe_ta_cfg_s2[TA_SHIFT_LSB+:SHIFT_W];
  wire [SHIFT_W-1:0] fe_env_shift_s2 = fe_do_cfg_s2[DO_ENV_SHIFT_LSB+:SHIFT_W];

  wire signed [BASE_W:0] fe_base_diff_s2 = $signed(
      {fe_xd_s2[X_W-1], fe_xd_s2, {FILT_FRAC{1'b0}}}
  ) - $signed(
      {fe_base_s2[BASE_W-1], fe_base_s2}
  );
  wire signed [BASE_W:0] fe_base_step_s2 = fe_base_diff_s2 >>> fe_ta_shift_s2;
  // The filter sums lie between the old state and the input, so their top
  // bit only copies the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [BASE_W:0] fe_base_sum_s2 = $signed(
      {fe_base_s2[BASE_W-1], fe_base_s2}
  ) + fe_base_step_s2;

  wire signed [ENV_W:0] fe_env_diff_s2 = $signed(
      {1'b0, fe_mag_s2, {FILT_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, fe_env_s2}
  );
  wire signed [ENV_W:0] fe_env_step_s2 = fe_env_diff_s2 >>> fe_env_shift_s2;
  wire signed [ENV_W:0] fe_env_sum_s2 = $signed({1'b0, fe_env_s2}) + fe_env_step_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SQ_W-1:0] fe_sq_s2 = fe_mag_s2 * fe_mag_s2;

  reg fe_en_s3;
  reg fe_valid_s3;
  reg fe_sat_s3;
  reg fe_ferr_s3;
  reg signed [X_W-1:0] fe_xd_s3;
  reg [SQ_W-1:0] fe_sq_s3;
  reg signed [DC_W-1:0] fe_dc_s3;
  reg [OFS_W-1:0] fe_code_s3;
  reg signed [BASE_W-1:0] fe_base_s3;
  reg [ENV_W-1:0] fe_env_s3;
  reg [WEAK_W-1:0] fe_weak_s3;
  reg fe_ta_s3;
  reg fe_do_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_en_s3 <= 1'b0;
      fe_valid_s3 <= 1'b0;
      fe_sat_s3 <= 1'b0;
      fe_ferr_s3 <= 1'b0;
      fe_xd_s3 <= {X_W{1'b0}};
      fe_sq_s3 <= {SQ_W{1'b0}};
      fe_dc_s3 <= {DC_W{1'b0}};
      fe_code_s3 <= {OFS_W{1'b0}};
      fe_base_s3 <= {BASE_W{1'b0}};
      fe_env_s3 <= {ENV_W{1'b0}};
      fe_weak_s3 <= {WEAK_W{1'b0}};
      fe_ta_s3 <= 1'b0;
      fe_do_s3 <= 1'b0;
    end else begin
      fe_en_s3 <= fe_en_s2;
      fe_valid_s3 <= fe_valid_s2;
      fe_sat_s3 <= fe_sat_s2;
      fe_ferr_s3 <= fe_ferr_s2;
      fe_xd_s3 <= fe_xd_s2;
      fe_sq_s3 <= fe_sq_s2;
      fe_dc_s3 <= fe_dc_s2;
      fe_code_s3 <= fe_code_s2;
      fe_weak_s3 <= fe_weak_s2;
      fe_ta_s3 <= fe_ta_s2;
      fe_do_s3 <= fe_do_s2;
      if (!fe_en_s2) begin
        fe_base_s3 <= {BASE_W{1'b0}};
        fe_env_s3  <= {ENV_W{1'b0}};
      end else if (fe_valid_s2) begin
        fe_base_s3 <= fe_base_sum_s2[BASE_W-1:0];
        fe_env_s3  <= fe_env_sum_s2[ENV_W-1:0];
      end else begin
        fe_base_s3 <= fe_base_s2;
        fe_env_s3  <= fe_env_s2;
      end
    end
  end

  // Stage 3: asperity and dropout detectors, asymmetry term
  wire signed [ALPHA_W-1:0] fe_alpha_s3 = fe_asym_cfg_s3[ASYM_ALPHA_LSB+:ALPHA_W];
  wire [LEVEL_W-1:0] fe_ta_thresh_s3 = fe_ta_cfg_s3[TA_THRESH_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] fe_ta_release_s3 = fe_ta_cfg_s3[TA_RELEASE_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] fe_do_thresh_s3 = fe_do_cfg_s3[DO_THRESH_LSB+:LEVEL_W];
  wire [WEAK_W-1:0] fe_do_count_s3 = fe_do_cfg_s3[DO_COUNT_LSB+:WEAK_W];

  wire [BASE_W-1:0] fe_base_neg_s3 = -fe_base_s3;
  wire [BASE_W-1:0] fe_base_mag_s3 = fe_base_s3[BASE_W-1] ? fe_base_neg_s3 : fe_base_s3;
  wire [LEVEL_W-1:0] fe_ta_level_s3 = fe_ta_s3 ? fe_ta_release_s3 : fe_ta_thresh_s3;
  wire fe_ta_next_s3 = fe_base_mag_s3 >= {1'b0, fe_ta_level_s3, {LEVEL_SCALE{1'b0}}};

  wire fe_weak_env_s3 = fe_env_s3 < {fe_do_thresh_s3, {LEVEL_SCALE{1'b0}}};
  wire [WEAK_W-1:0] fe_weak_inc_s3 = (fe_weak_s3 == WEAK_MAX) ? WEAK_MAX : fe_weak_s3 + 1'b1;
  wire [WEAK_W-1:0] fe_weak_next_s3 = fe_weak_env_s3 ? fe_weak_inc_s3 : {WEAK_W{1'b0}};
  wire fe_do_next_s3 = fe_weak_env_s3 & (fe_do_s3 | (fe_weak_next_s3 >= fe_do_count_s3));

  wire signed [ASYM_PROD_W-1:0] fe_asym_prod_s3 = fe_alpha_s3 * $signed({1'b0, fe_sq_s3});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ASYM_PROD_W-1:0] fe_asym_round_s3 = fe_asym_prod_s3 + $signed(
      {{(ASYM_PROD_W - ASYM_FRAC) {1'b0}}, 1'b1, {(ASYM_FRAC - 1) {1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ASYM_W-1:0] fe_asym_s3 = fe_asym_round_s3[ASYM_FRAC+:ASYM_W];

  // The corrected sample is formed here, a stage before the loop uses it,
  // to keep the subtract and its clip off the DC loop's carry chain.
  wire signed [XQ_DIFF_W-1:0] fe_xq_diff_s3 = $signed(
      {{(XQ_DIFF_W - X_W) {fe_xd_s3[X_W-1]}}, fe_xd_s3}
  ) - $signed(
      {{(XQ_DIFF_W - ASYM_W) {fe_asym_s3[ASYM_W-1]}}, fe_asym_s3}
  );
  wire fe_xq_over_s3 = (fe_xq_diff_s3[XQ_DIFF_W-1:X_W-1] != {(XQ_DIFF_W - X_W + 1) {1'b0}}) &
      (fe_xq_diff_s3[XQ_DIFF_W-1:X_W-1] != {(XQ_DIFF_W - X_W + 1) {1'b1}});
  wire signed [X_W-1:0] fe_xq_s3 = !fe_xq_over_s3 ? fe_xq_diff_s3[X_W-1:0] :
      fe_xq_diff_s3[XQ_DIFF_W-1] ? XQ_MIN : XQ_MAX;

  reg fe_en_s4;
  reg fe_valid_s4;
  reg fe_sat_s4;
  reg fe_ferr_s4;
  reg fe_ta_start_s4;
  reg fe_do_start_s4;
  reg signed [X_W-1:0] fe_xq_s4;
  reg signed [DC_W-1:0] fe_dc_s4;
  reg [OFS_W-1:0] fe_code_s4;
  reg signed [BASE_W-1:0] fe_base_s4;
  reg [ENV_W-1:0] fe_env_s4;
  reg [WEAK_W-1:0] fe_weak_s4;
  reg fe_ta_s4;
  reg fe_do_s4;
  // Stage 4 takes its DC shift by these selects, which already hold ta, so
  // that neither the counter's fan-out nor the ta multiplexer sits in front of
  // the DC loop. The fields themselves are still read in stage 4.
  reg [FRAME_LEN-1:0] fe_fast_sel_s4;
  reg [FRAME_LEN-1:0] fe_slow_sel_s4;
  wire fe_ta_load_s3 = fe_en_s3 & (fe_valid_s3 ? fe_ta_next_s3 : fe_ta_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_fast_sel_s4 <= {FRAME_LEN{1'b0}};
      fe_slow_sel_s4 <= SEL_RESET_S4;
    end else begin
      fe_fast_sel_s4 <= fe_sel_s3 & {FRAME_LEN{fe_ta_load_s3}};
      fe_slow_sel_s4 <= fe_sel_s3 & {FRAME_LEN{~fe_ta_load_s3}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_en_s4 <= 1'b0;
      fe_valid_s4 <= 1'b0;
      fe_sat_s4 <= 1'b0;
      fe_ferr_s4 <= 1'b0;
      fe_ta_start_s4 <= 1'b0;
      fe_do_start_s4 <= 1'b0;
      fe_xq_s4 <= {X_W{1'b0}};
      fe_dc_s4 <= {DC_W{1'b0}};
      fe_code_s4 <= {OFS_W{1'b0}};
      fe_base_s4 <= {BASE_W{1'b0}};
      fe_env_s4 <= {ENV_W{1'b0}};
      fe_weak_s4 <= {WEAK_W{1'b0}};
      fe_ta_s4 <= 1'b0;
      fe_do_s4 <= 1'b0;
    end else begin
      fe_en_s4 <= fe_en_s3;
      fe_valid_s4 <= fe_valid_s3;
      fe_sat_s4 <= fe_sat_s3;
      fe_ferr_s4 <= fe_ferr_s3;
      fe_ta_start_s4 <= fe_valid_s3 & fe_ta_next_s3 & ~fe_ta_s3;
      fe_do_start_s4 <= fe_valid_s3 & fe_do_next_s3 & ~fe_do_s3;
      fe_xq_s4 <= fe_xq_s3;
      fe_dc_s4 <= fe_dc_s3;
      fe_code_s4 <= fe_code_s3;
      fe_base_s4 <= fe_base_s3;
      fe_env_s4 <= fe_env_s3;
      if (!fe_en_s3) begin
        fe_weak_s4 <= {WEAK_W{1'b0}};
        fe_ta_s4   <= 1'b0;
        fe_do_s4   <= 1'b0;
      end else if (fe_valid_s3) begin
        fe_weak_s4 <= fe_weak_next_s3;
        fe_ta_s4   <= fe_ta_next_s3;
        fe_do_s4   <= fe_do_next_s3;
      end else begin
        fe_weak_s4 <= fe_weak_s3;
        fe_ta_s4   <= fe_ta_s3;
        fe_do_s4   <= fe_do_s3;
      end
    end
  end

  // Stage 4: corrected sample and DC loop update
  wire fe_dc_loop_en_s4 = fe_ctrl_s4[F_CTRL_DC_LOOP_EN];
  wire fe_adapt_hold_s4 = fe_ctrl_s4[F_CTRL_ADAPT_HOLD];
  wire [OFS_W-1:0] fe_ofs_init_s4 = fe_dc_cfg_s4[DC_OFS_INIT_LSB+:OFS_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] fe_dc_fast_cfg_s4 = track_reg_hot(lregs_fe_dc, fe_fast_sel_s4);
  wire [REG_W-1:0] fe_dc_slow_cfg_s4 = track_reg_hot(lregs_fe_dc, fe_slow_sel_s4);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] fe_dc_shift_s4 = fe_dc_fast_cfg_s4[DC_FAST_SHIFT_LSB+:SHIFT_W] |
      fe_dc_slow_cfg_s4[DC_SHIFT_LSB+:SHIFT_W];

  // The update gain 2^-shift on a half-code sample is a left shift by
  // 15 - shift into the 16 fractional bits, and 15 - shift is ~shift.
  wire signed [DC_SUM_W-1:0] fe_dc_step_s4 = $signed(
      {{(DC_SUM_W - X_W) {fe_xq_s4[X_W-1]}}, fe_xq_s4}
  ) <<< (~fe_dc_shift_s4);
  wire signed [DC_SUM_W-1:0] fe_dc_sum_s4 = $signed(
      {{(DC_SUM_W - DC_W) {fe_dc_s4[DC_W-1]}}, fe_dc_s4}
  ) + fe_dc_step_s4;
  wire fe_dc_over_s4 = (fe_dc_sum_s4[DC_SUM_W-1:DC_W-1] != {(DC_SUM_W - DC_W + 1) {1'b0}}) &
      (fe_dc_sum_s4[DC_SUM_W-1:DC_W-1] != {(DC_SUM_W - DC_W + 1) {1'b1}});
  wire signed [DC_W-1:0] fe_dc_int_s4 = !fe_dc_over_s4 ? fe_dc_sum_s4[DC_W-1:0] :
      fe_dc_sum_s4[DC_SUM_W-1] ? DC_MIN : DC_MAX;

  wire fe_dc_hold_s4 = ~fe_valid_s4 | fe_adapt_hold_s4 | fe_sat_s4 | fe_ferr_s4 | fe_do_s4;
  wire fe_erase_s4 = fe_valid_s4 & (fe_sat_s4 | fe_ferr_s4 | fe_ta_s4 | fe_do_s4);

  reg signed [DC_W-1:0] fe_dc_next_s4;
  always @(*) begin
    if (!fe_en_s4 || !fe_dc_loop_en_s4) fe_dc_next_s4 = {fe_ofs_init_s4, {DC_FRAC{1'b0}}};
    else if (fe_dc_hold_s4) fe_dc_next_s4 = fe_dc_s4;
    else fe_dc_next_s4 = fe_dc_int_s4;
  end

  // Offset code with hysteresis: the code moves only when the estimate
  // leaves [c - H, c + 1 + H), H = OFS_HYST/16 of a code, and then to its
  // integer part. H = 0 gives the plain integer part. To keep the band test
  // off the end of the estimate's adder, both band edges are taken relative
  // to E from registers and the step is added to each in parallel. A held
  // word takes the same test on E alone, because a smaller OFS_HYST can
  // leave a held estimate outside its narrowed band. A saturated estimate
  // leaves the code at the end of the range.
  wire [HYST_W-1:0] fe_hyst_s4 = fe_loop_cfg_s4[F_AGC_OFS_HYST_LSB+:HYST_W];
  wire signed [BAND_W-1:0] fe_hyst_value_s4 = $signed(
      {{(BAND_W - HYST_W - HYST_LSB) {1'b0}}, fe_hyst_s4, {HYST_LSB{1'b0}}}
  );
  wire signed [BAND_W-1:0] fe_resid_s4 = $signed(
      {{(BAND_W - DC_W) {fe_dc_s4[DC_W-1]}}, fe_dc_s4}
  ) - $signed(
      {{(BAND_W - OFS_W - DC_FRAC) {fe_code_s4[OFS_W-1]}}, fe_code_s4, {DC_FRAC{1'b0}}}
  );
  wire signed [BAND_W-1:0] fe_band_low_s4 = fe_resid_s4 + fe_hyst_value_s4;
  wire signed [BAND_W-1:0] fe_band_high_s4 = fe_resid_s4 - fe_hyst_value_s4 - $signed(
      {{(BAND_W - DC_FRAC - 1) {1'b0}}, 1'b1, {DC_FRAC{1'b0}}}
  );
  wire signed [BAND_W-1:0] fe_step_wide_s4 = {
    {(BAND_W - DC_SUM_W) {fe_dc_step_s4[DC_SUM_W-1]}}, fe_dc_step_s4
  };
  wire signed [BAND_W-1:0] fe_above_low_s4 = fe_band_low_s4 + fe_step_wide_s4;
  wire signed [BAND_W-1:0] fe_below_high_s4 = fe_band_high_s4 + fe_step_wide_s4;
  wire fe_code_keep_s4 = ~fe_above_low_s4[BAND_W-1] & fe_below_high_s4[BAND_W-1];
  wire fe_code_keep_held_s4 = ~fe_band_low_s4[BAND_W-1] & fe_band_high_s4[BAND_W-1];

  reg [OFS_W-1:0] fe_code_next_s4;
  always @(*) begin
    if (!fe_en_s4 || !fe_dc_loop_en_s4) fe_code_next_s4 = fe_ofs_init_s4;
    else if (fe_dc_hold_s4 && fe_code_keep_held_s4) fe_code_next_s4 = fe_code_s4;
    else if (fe_dc_hold_s4) fe_code_next_s4 = fe_dc_s4[DC_FRAC+:OFS_W];
    else if (fe_code_keep_s4) fe_code_next_s4 = fe_code_s4;
    else fe_code_next_s4 = fe_dc_int_s4[DC_FRAC+:OFS_W];
  end

  // ring closure: stage 4 and stage 1 state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_code_s1 <= {OFS_W{1'b0}};
      fe_dc_s1   <= {DC_W{1'b0}};
      fe_base_s1 <= {BASE_W{1'b0}};
      fe_env_s1  <= {ENV_W{1'b0}};
      fe_weak_s1 <= {WEAK_W{1'b0}};
      fe_ta_s1   <= 1'b0;
      fe_do_s1   <= 1'b0;
    end else begin
      fe_code_s1 <= fe_code_next_s4;
      fe_dc_s1   <= fe_dc_next_s4;
      fe_base_s1 <= fe_base_s4;
      fe_env_s1  <= fe_env_s4;
      fe_weak_s1 <= fe_weak_s4;
      fe_ta_s1   <= fe_ta_s4;
      fe_do_s1   <= fe_do_s4;
    end
  end

  // output word, events and status
  reg [FLAG_W-1:0] fe_flags_s4;
  reg [ EVT_W-1:0] fe_event_s4;
  always @(*) begin
    fe_flags_s4 = {FLAG_W{1'b0}};
    fe_flags_s4[FLAG_ERASE] = fe_erase_s4;
    fe_flags_s4[FLAG_FREEZE] = fe_erase_s4;
    fe_event_s4 = {EVT_W{1'b0}};
    fe_event_s4[EVT_SAT] = fe_sat_s4;
    fe_event_s4[EVT_TA] = fe_ta_start_s4;
    fe_event_s4[EVT_DROPOUT] = fe_do_start_s4;
    fe_event_s4[EVT_FRAME_ERR] = fe_ferr_s4;
  end

  assign fe_track = fe_slot_s1;
  assign fe_event_track = fe_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid <= 1'b0;
      fe_sample <= {X_W{1'b0}};
      fe_flags <= {FLAG_W{1'b0}};
      fe_ofs_code <= {OFS_W{1'b0}};
      fe_event <= {EVT_W{1'b0}};
    end else begin
      fe_valid <= fe_valid_s4;
      fe_sample <= fe_valid_s4 ? fe_xq_s4 : {X_W{1'b0}};
      fe_flags <= fe_flags_s4;
      fe_ofs_code <= fe_code_next_s4;
      fe_event <= fe_event_s4;
    end
  end

  genvar t;
  generate
    for (t = 0; t < TPL; t = t + 1) begin : g_status
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_ta_active[t] <= 1'b0;
          fe_dropout_active[t] <= 1'b0;
        end else if (fe_sel_s4[t]) begin
          fe_ta_active[t] <= fe_ta_s4;
          fe_dropout_active[t] <= fe_do_s4;
        end
      end
    end
  endgenerate

endmodule

// Servo input slots and conditioning. The registered port gets its head from
// a slot counter that follows servo_frame, and a marker in an unexpected
// cycle forces one inactive visit on every head so that each restarts. Each
// head's sample then loses its DC estimate, joins an integrate-and-dump
// window of 2^D samples, and every completed window updates the amplitude
// tracker and the threshold. The per-head state rides in four-entry rings,
// in which only the run flag is reset, because the rest is loaded before a
// head reads it.
module rft_srv_cond (
    clk,
    rst_n,
    servo_sample,
    servo_frame,
    srv_enable,
    srv_pitch_init,
    srv_thr_frac,
    srv_amp_decay,
    srv_dc_shift,
    srv_thr_min,
    srv_amp_init,
    frm_d,
    cond_head,
    cond_active,
    cond_count,
    cond_y_valid,
    cond_y,
    cond_thr,
    cond_d,
    cond_restart,
    cond_amp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WIN_W = 3;
  localparam integer CDIFF_W = SRV_DC_W + 1;
  localparam integer AMP_SUM_W = SRV_AMP_W + 2;
  localparam integer AMP_INT_W = SRV_AMP_W - SRV_AMP_FRAC;
  localparam integer THR_PROD_W = AMP_INT_W + SRV_SHIFT_W;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] REALIGN_HOLD = 2'd3;
  // The input registers leave reset one cycle ahead of the first sample, so
  // the slot resets two behind and the first sample out of reset is head 0.
  localparam [SRV_HEAD_W-1:0] SLOT_RESET = 2'd2;

  // smoothing length at enable
  localparam [SRV_PITCH_INIT_W-1:0] PITCH_D1 = 13'd80;
  localparam [SRV_PITCH_INIT_W-1:0] PITCH_D2 = 13'd160;
  localparam [SRV_PITCH_INIT_W-1:0] PITCH_D3 = 13'd320;

  input wire clk;
  input wire rst_n;
  input wire [SRV_ADC_W-1:0] servo_sample;
  input wire servo_frame;
  input wire [SRV_HEADS-1:0] srv_enable;
  input wire [SRV_HEADS*SRV_PITCH_INIT_W-1:0] srv_pitch_init;
  input wire [SRV_HEADS*SRV_SHIFT_W-1:0] srv_thr_frac;
  input wire [SRV_HEADS*SRV_SHIFT_W-1:0] srv_amp_decay;
  input wire [SRV_HEADS*SRV_SHIFT_W-1:0] srv_dc_shift;
  input wire [SRV_HEADS*SRV_THR_W-1:0] srv_thr_min;
  input wire [SRV_HEADS*SRV_THR_W-1:0] srv_amp_init;
  input wire [SRV_HEADS*SRV_D_W-1:0] frm_d;
  output reg [SRV_HEAD_W-1:0] cond_head;
  output wire cond_active;
  output wire [SRV_COUNT_W-1:0] cond_count;
  output reg cond_y_valid;
  output wire [SRV_Y_W-1:0] cond_y;
  output wire [SRV_THR_W-1:0] cond_thr;
  output wire [SRV_D_W-1:0] cond_d;
  output wire cond_restart;
  output reg [SRV_HEADS*AMP_INT_W-1:0] cond_amp;

  integer head;

  // input registers
  reg [SRV_ADC_W-1:0] cond_x_s1;
  reg cond_frame_s1;
  reg [SRV_HEADS-1:0] cond_en_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_frame_s1 <= 1'b0;
      cond_en_s1 <= {SRV_HEADS{1'b0}};
    end else begin
      cond_frame_s1 <= servo_frame;
      cond_en_s1 <= srv_enable;
    end
  end

  // slot counter and realign
  reg [SRV_HEAD_W-1:0] cond_slot_s2;
  reg [HOLD_W-1:0] cond_hold;
  reg [SRV_HEADS-1:0] cond_low_seen;

  wire [SRV_HEAD_W-1:0] cond_slot_next_s1 = cond_slot_s2 + 2'd1;
  wire cond_realign_s1 = cond_frame_s1 && (cond_slot_next_s1 != {SRV_HEAD_W{1'b0}});
  wire [SRV_HEAD_W-1:0] cond_slot_s1 = cond_frame_s1 ? {SRV_HEAD_W{1'b0}} : cond_slot_next_s1;
  wire cond_force_s1 = cond_realign_s1 || (cond_hold != {HOLD_W{1'b0}});

  wire cond_active_s1 = cond_en_s1[cond_slot_s1] && !cond_force_s1;

  reg [SRV_HEAD_W-1:0] cond_head_s2;
  reg cond_active_s2;
  reg cond_low_s2;
  reg [SRV_ADC_W-1:0] cond_x_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_slot_s2 <= SLOT_RESET;
      cond_hold <= {HOLD_W{1'b0}};
      cond_low_seen <= {SRV_HEADS{1'b0}};
      cond_head_s2 <= {SRV_HEAD_W{1'b0}};
      cond_active_s2 <= 1'b0;
      cond_low_s2 <= 1'b0;
    end else begin
      cond_slot_s2 <= cond_slot_s1;
      if (cond_realign_s1) cond_hold <= REALIGN_HOLD;
      else if (cond_hold != {HOLD_W{1'b0}}) cond_hold <= cond_hold - 2'd1;
      for (head = 0; head < SRV_HEADS; head = head + 1) begin
        if (cond_slot_s1 == head[SRV_HEAD_W-1:0]) cond_low_seen[head] <= 1'b0;
        else if (!cond_en_s1[head]) cond_low_seen[head] <= 1'b1;
      end
      cond_head_s2 <= cond_slot_s1;
      cond_active_s2 <= cond_active_s1;
      cond_low_s2 <= cond_low_seen[cond_slot_s1];
    end
  end

  // samples
  always @(posedge clk) begin
    cond_x_s1 <= servo_sample;
    cond_x_s2 <= cond_x_s1;
  end

  // ring state read in stage 2
  reg cond_run_s6;
  reg [SRV_COUNT_W-1:0] cond_n_s6;
  reg [WIN_W-1:0] cond_win_s6;
  reg [SRV_Y_W-1:0] cond_acc_s6;
  reg [SRV_D_W-1:0] cond_dwin_s6;
  reg [SRV_D_W-1:0] cond_dreq_s6;
  reg [SRV_D_W-1:0] cond_dseen_s6;
  reg cond_wrestart_s6;
  reg [SRV_DC_W-1:0] cond_c_s6;

  // stage 2: count, window, DC removal
  wire [SRV_PITCH_INIT_W-1:0] cond_pitch_init_s2 = srv_pitch_init[cond_head_s2*SRV_PITCH_INIT_W+:SRV_PITCH_INIT_W];
  wire [SRV_D_W-1:0] cond_frm_d_s2 = frm_d[cond_head_s2*SRV_D_W+:SRV_D_W];
  wire [SRV_SHIFT_W-1:0] cond_dc_shift_s2 = srv_dc_shift[cond_head_s2*SRV_SHIFT_W+:SRV_SHIFT_W];

  reg [SRV_D_W-1:0] cond_dinit_s2;
  always @(*) begin
    if (cond_pitch_init_s2 < PITCH_D1) cond_dinit_s2 = 2'd0;
    else if (cond_pitch_init_s2 < PITCH_D2) cond_dinit_s2 = 2'd1;
    else if (cond_pitch_init_s2 < PITCH_D3) cond_dinit_s2 = 2'd2;
    else cond_dinit_s2 = 2'd3;
  end

  // A low ENABLE in a cycle between two samples of a running head makes it
  // skip the next one, so that every unit sees the restart even when the
  // register write was too short to cover a sample.
  wire cond_take_s2 = cond_active_s2 && !(cond_low_s2 && cond_run_s6);
  wire cond_first_s2 = cond_take_s2 && !cond_run_s6;
  wire cond_dchange_s2 = !cond_first_s2 && (cond_frm_d_s2 != cond_dseen_s6);

  reg [SRV_D_W-1:0] cond_dreq_s2;
  always @(*) begin
    if (cond_first_s2) cond_dreq_s2 = cond_dinit_s2;
    else if (cond_dchange_s2) cond_dreq_s2 = cond_frm_d_s2;
    else cond_dreq_s2 = cond_dreq_s6;
  end

  wire cond_wstart_s2 = cond_first_s2 || (cond_win_s6 == {WIN_W{1'b0}});
  wire [SRV_D_W-1:0] cond_dwin_s2 = cond_wstart_s2 ? cond_dreq_s2 : cond_dwin_s6;
  wire cond_wrestart_s2 = cond_wstart_s2 ? (cond_first_s2 || (cond_dreq_s2 != cond_dwin_s6)) : cond_wrestart_s6;
  wire [WIN_W-1:0] cond_win_used_s2 = cond_wstart_s2 ? {WIN_W{1'b0}} : cond_win_s6;
  wire [WIN_W-1:0] cond_win_last_s2 = (3'd1 << cond_dwin_s2) - 3'd1;
  wire cond_wend_s2 = (cond_win_used_s2 == cond_win_last_s2);

  wire [SRV_DC_W-1:0] cond_c_used_s2 = cond_first_s2 ? {SRV_DC_W{1'b0}} : cond_c_s6;
  wire signed [SRV_U_W-1:0] cond_u_s2 = $signed(
      {cond_x_s2[SRV_ADC_W-1], cond_x_s2}
  ) - $signed(
      {cond_c_used_s2[SRV_DC_W-1], cond_c_used_s2[SRV_DC_W-1:SRV_DC_W-SRV_ADC_W]}
  );
  wire signed [SRV_Y_W-1:0] cond_acc_used_s2 = cond_wstart_s2 ? {SRV_Y_W{1'b0}} : cond_acc_s6;
  wire signed [SRV_Y_W-1:0] cond_sum_s2 = cond_acc_used_s2 + {{(SRV_Y_W - SRV_U_W) {cond_u_s2[SRV_U_W-1]}}, cond_u_s2};
  // A completed window is scaled to eight samples on its way into the ring,
  // whose sum the next visit no longer reads.
  wire [SRV_D_W-1:0] cond_scale_s2 = cond_wend_s2 ? 2'd3 - cond_dwin_s2 : 2'd0;
  wire [SRV_Y_W-1:0] cond_acc_next_s2 = cond_sum_s2 << cond_scale_s2;

  wire signed [CDIFF_W-1:0] cond_cdiff_s2 = $signed(
      {cond_x_s2[SRV_ADC_W-1], cond_x_s2, {(SRV_DC_W - SRV_ADC_W) {1'b0}}}
  ) - $signed(
      {cond_c_used_s2[SRV_DC_W-1], cond_c_used_s2}
  );
  // The step fits 16 bits for every shift from 1 on, and a shift of 0 holds
  // the estimate, so the top bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CDIFF_W-1:0] cond_cstep_s2 = cond_cdiff_s2 >>> cond_dc_shift_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SRV_DC_W-1:0] cond_c_next_s2 = (cond_dc_shift_s2 == {SRV_SHIFT_W{1'b0}}) ?
      cond_c_used_s2 : cond_c_used_s2 + cond_cstep_s2[SRV_DC_W-1:0];

  // ring: stages 3 to 6
  reg cond_run_s3;
  reg [SRV_COUNT_W-1:0] cond_n_s3;
  reg [WIN_W-1:0] cond_win_s3;
  reg [SRV_Y_W-1:0] cond_acc_s3;
  reg [SRV_D_W-1:0] cond_dwin_s3;
  reg [SRV_D_W-1:0] cond_dreq_s3;
  reg [SRV_D_W-1:0] cond_dseen_s3;
  reg cond_wrestart_s3;
  reg [SRV_DC_W-1:0] cond_c_s3;
  reg cond_run_s4;
  reg [SRV_COUNT_W-1:0] cond_n_s4;
  reg [WIN_W-1:0] cond_win_s4;
  reg [SRV_Y_W-1:0] cond_acc_s4;
  reg [SRV_D_W-1:0] cond_dwin_s4;
  reg [SRV_D_W-1:0] cond_dreq_s4;
  reg [SRV_D_W-1:0] cond_dseen_s4;
  reg cond_wrestart_s4;
  reg [SRV_DC_W-1:0] cond_c_s4;
  reg cond_run_s5;
  reg [SRV_COUNT_W-1:0] cond_n_s5;
  reg [WIN_W-1:0] cond_win_s5;
  reg [SRV_Y_W-1:0] cond_acc_s5;
  reg [SRV_D_W-1:0] cond_dwin_s5;
  reg [SRV_D_W-1:0] cond_dreq_s5;
  reg [SRV_D_W-1:0] cond_dseen_s5;
  reg cond_wrestart_s5;
  reg [SRV_DC_W-1:0] cond_c_s5;

  // The run flag of an entry is the active flag of its word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_run_s3 <= 1'b0;
      cond_run_s4 <= 1'b0;
      cond_run_s5 <= 1'b0;
      cond_run_s6 <= 1'b0;
    end else begin
      cond_run_s3 <= cond_take_s2;
      cond_run_s4 <= cond_run_s3;
      cond_run_s5 <= cond_run_s4;
      cond_run_s6 <= cond_run_s5;
    end
  end

  always @(posedge clk) begin
    cond_n_s3 <= cond_first_s2 ? {SRV_COUNT_W{1'b0}} : cond_n_s6 + 16'd1;
    cond_win_s3 <= cond_wend_s2 ? {WIN_W{1'b0}} : cond_win_used_s2 + 3'd1;
    cond_acc_s3 <= cond_acc_next_s2;
    cond_dwin_s3 <= cond_dwin_s2;
    cond_dreq_s3 <= cond_dreq_s2;
    cond_dseen_s3 <= cond_frm_d_s2;
    cond_wrestart_s3 <= cond_wrestart_s2;
    cond_c_s3 <= cond_c_next_s2;
    cond_n_s4 <= cond_n_s3;
    cond_win_s4 <= cond_win_s3;
    cond_acc_s4 <= cond_acc_s3;
    cond_dwin_s4 <= cond_dwin_s3;
    cond_dreq_s4 <= cond_dreq_s3;
    cond_dseen_s4 <= cond_dseen_s3;
    cond_wrestart_s4 <= cond_wrestart_s3;
    cond_c_s4 <= cond_c_s3;
    cond_n_s5 <= cond_n_s4;
    cond_win_s5 <= cond_win_s4;
    cond_acc_s5 <= cond_acc_s4;
    cond_dwin_s5 <= cond_dwin_s4;
    cond_dreq_s5 <= cond_dreq_s4;
    cond_dseen_s5 <= cond_dseen_s4;
    cond_wrestart_s5 <= cond_wrestart_s4;
    cond_c_s5 <= cond_c_s4;
    cond_n_s6 <= cond_n_s5;
    cond_win_s6 <= cond_win_s5;
    cond_acc_s6 <= cond_acc_s5;
    cond_dwin_s6 <= cond_dwin_s5;
    cond_dreq_s6 <= cond_dreq_s5;
    cond_dseen_s6 <= cond_dseen_s5;
    cond_wrestart_s6 <= cond_wrestart_s5;
    cond_c_s6 <= cond_c_s5;
  end

  // word of stage 3
  reg [SRV_HEAD_W-1:0] cond_head_s3;
  reg cond_y_valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_head_s3 <= {SRV_HEAD_W{1'b0}};
      cond_y_valid_s3 <= 1'b0;
    end else begin
      cond_head_s3 <= cond_head_s2;
      cond_y_valid_s3 <= cond_take_s2 && cond_wend_s2;
    end
  end

  reg [SRV_HEAD_W-1:0] cond_head_s4;
  reg cond_y_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_head_s4 <= {SRV_HEAD_W{1'b0}};
      cond_y_valid_s4 <= 1'b0;
    end else begin
      cond_head_s4 <= cond_head_s3;
      cond_y_valid_s4 <= cond_y_valid_s3;
    end
  end

  // stage 4: amplitude update
  reg [SRV_AMP_W-1:0] cond_amp_s8;
  // The entry written in this cycle is read next by the head that stage 1
  // holds in the next cycle, the one after cond_slot_s1. cond_head_s4 names
  // the same head except around a realign, whose entries no active visit
  // reads, and in the first cycles out of reset, where it still reads 0 and
  // would give the heads that start then the AMP_INIT of head 0.
  wire [SRV_HEAD_W-1:0] cond_reader_s4 = cond_slot_s1 + 2'd1;
  wire [SRV_THR_W-1:0] cond_amp_init_s4 = srv_amp_init[cond_reader_s4*SRV_THR_W+:SRV_THR_W];
  wire [SRV_SHIFT_W-1:0] cond_amp_decay_s4 = srv_amp_decay[cond_head_s4*SRV_SHIFT_W+:SRV_SHIFT_W];
  // A visit that is not taken leaves AMP_INIT in the ring, so the first
  // sample after an enable finds it there.
  wire [SRV_AMP_W-1:0] cond_amp_used_s4 = cond_amp_s8;
  // The filtered sample y sits in stage 4 of the ring, and m = |y| is
  // taken as (y ^ s) + s with s its sign, the s going into the compare and
  // the sum as a carry.
  wire cond_sign_s4 = cond_acc_s4[SRV_Y_W-1];
  wire [SRV_Y_W-1:0] cond_ones_s4 = cond_acc_s4 ^ {SRV_Y_W{cond_sign_s4}};
  // The attack step A + ((m << 12) - A) >> 2 is taken as (3A + (m << 12)) >> 2,
  // one sum, and (m << 12) > A as m > A >> 12, so neither waits for the
  // difference.
  wire cond_attack_s4 = {cond_ones_s4, cond_sign_s4} > {cond_amp_used_s4[SRV_AMP_W-1:SRV_AMP_FRAC], 1'b0};
  // The sum's two low bits fall to the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMP_SUM_W-1:0] cond_amp_sum_s4 = {2'b00, cond_amp_used_s4} + {1'b0, cond_amp_used_s4, 1'b0} +
      {2'b00, cond_ones_s4, {SRV_AMP_FRAC{1'b0}}} +
      {{(AMP_SUM_W - SRV_AMP_FRAC - 1) {1'b0}}, cond_sign_s4, {SRV_AMP_FRAC{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SRV_AMP_W-1:0] cond_amp_rise_s4 = cond_amp_sum_s4[AMP_SUM_W-1:2];
  wire [SRV_AMP_W-1:0] cond_amp_fall_s4 = cond_amp_used_s4 - (cond_amp_used_s4 >> cond_amp_decay_s4);

  reg [SRV_AMP_W-1:0] cond_amp_next_s4;
  always @(*) begin
    if (!cond_run_s4) cond_amp_next_s4 = {cond_amp_init_s4, {SRV_AMP_FRAC{1'b0}}};
    else if (!cond_y_valid_s4) cond_amp_next_s4 = cond_amp_used_s4;
    else if (cond_attack_s4) cond_amp_next_s4 = cond_amp_rise_s4;
    else cond_amp_next_s4 = cond_amp_fall_s4;
  end

  reg [SRV_HEAD_W-1:0] cond_head_s5;
  reg cond_y_valid_s5;
  reg [SRV_AMP_W-1:0] cond_amp_s5;
  reg [SRV_AMP_W-1:0] cond_amp_s6;
  reg [SRV_AMP_W-1:0] cond_amp_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_head_s5 <= {SRV_HEAD_W{1'b0}};
      cond_y_valid_s5 <= 1'b0;
      cond_amp <= {(SRV_HEADS * AMP_INT_W) {1'b0}};
    end else begin
      cond_head_s5 <= cond_head_s4;
      cond_y_valid_s5 <= cond_y_valid_s4;
      for (head = 0; head < SRV_HEADS; head = head + 1) begin
        if (cond_run_s4 && (cond_head_s4 == head[SRV_HEAD_W-1:0]))
          cond_amp[head*AMP_INT_W+:AMP_INT_W] <= cond_amp_next_s4[SRV_AMP_W-1:SRV_AMP_FRAC];
      end
    end
  end

  // The amplitude ring is written in every visit, active or not, so it is
  // loaded before the first active visit reads it.
  always @(posedge clk) begin
    cond_amp_s5 <= cond_amp_next_s4;
    cond_amp_s6 <= cond_amp_s5;
    cond_amp_s7 <= cond_amp_s6;
    cond_amp_s8 <= cond_amp_s7;
  end

  // output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_head <= {SRV_HEAD_W{1'b0}};
      cond_y_valid <= 1'b0;
    end else begin
      cond_head <= cond_head_s5;
      cond_y_valid <= cond_y_valid_s5;
    end
  end

  // The threshold is formed at the output from stage 6 of the amplitude
  // ring, so it needs no register of its own.
  wire [SRV_SHIFT_W-1:0] cond_thr_frac_s6 = srv_thr_frac[cond_head*SRV_SHIFT_W+:SRV_SHIFT_W];
  wire [SRV_THR_W-1:0] cond_thr_min_s6 = srv_thr_min[cond_head*SRV_THR_W+:SRV_THR_W];
  // The product's four fraction bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [THR_PROD_W-1:0] cond_thr_prod_s6 = cond_amp_s6[SRV_AMP_W-1:SRV_AMP_FRAC] * cond_thr_frac_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SRV_THR_W-1:0] cond_thr_amp_s6 = cond_thr_prod_s6[THR_PROD_W-1:SRV_SHIFT_W];
  wire [SRV_THR_W-1:0] cond_thr_s6 = (cond_thr_amp_s6 > cond_thr_min_s6) ? cond_thr_amp_s6 : cond_thr_min_s6;

  // The ring entries travel with their word, so the output reads the
  // filtered sample, restart flag, count and D from stage 6 of the ring.
  assign cond_active = cond_run_s6;
  assign cond_y = cond_y_valid ? cond_acc_s6 : {SRV_Y_W{1'b0}};
  assign cond_restart = cond_y_valid && cond_wrestart_s6;
  assign cond_thr = cond_run_s6 ? cond_thr_s6 : {SRV_THR_W{1'b0}};
  assign cond_count = cond_run_s6 ? cond_n_s6 : {SRV_COUNT_W{1'b0}};
  assign cond_d = cond_run_s6 ? cond_dwin_s6 : {SRV_D_W{1'b0}};

endmodule

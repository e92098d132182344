// Post-processor correlator: forms the residual w and the target-matched
// error of every decision, scores each event of the list on the window that
// ends two decisions back, and keeps the best odd event of the codeword. The
// histories sit in rings of four registers at the stage that uses them, so a
// track's recursion closes within its frame. After the placement on bit 63
// the kept event leaves with a close pulse.
module rft_ppp_corr #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    in_dec_valid,
    in_track,
    in_bit,
    in_y,
    in_cw,
    in_bitpos,
    stat_target,
    lregs_trk_ctrl,
    ppp_event_list,
    energy_wr_valid,
    energy_wr_track,
    energy_wr_event,
    energy_wr_value,
    corr_close,
    corr_close_track,
    corr_keep_valid,
    corr_keep_metric,
    corr_keep_mask,
    corr_keep_end
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer NEV = NUM_PPP_EVENTS;
  localparam integer EV_W = 3;
  localparam integer HIST_W = 9;
  localparam integer WIN = PPP_MASK_W;
  localparam integer S_W = TDET_S_W + 1;
  localparam integer P_W = PPP_V_W;
  localparam integer Q_SHIFT = 4;
  localparam integer ETAB_W = NEV * PPP_EN_W;
  localparam integer INFO_W = 1 + CW_BIT_W;
  localparam integer QHIST_W = (WIN - 1) * PPP_Q_W;
  localparam integer KEEP_W = 1 + PPP_M_W + EV_W + CW_BIT_W;
  localparam signed [PPP_V_W-1:0] Q_MAX = 19'sd2047;
  localparam signed [PPP_V_W-1:0] Q_MIN = -19'sd2048;
  localparam [CW_BIT_W-1:0] BIT_LAST = 6'd63;

  input wire clk;
  input wire rst_n;
  input wire in_dec_valid;
  input wire [SLOT_W-1:0] in_track;
  input wire in_bit;
  input wire [Y_W-1:0] in_y;
  input wire in_cw;
  input wire [CW_BIT_W-1:0] in_bitpos;
  // Only the target bytes, ENABLE and the event fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] stat_target;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [NEV*REG_W-1:0] ppp_event_list;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire energy_wr_valid;
  input wire [SLOT_W-1:0] energy_wr_track;
  input wire [EV_W-1:0] energy_wr_event;
  input wire [PPP_EN_W-1:0] energy_wr_value;
  output reg corr_close;
  output reg [SLOT_W-1:0] corr_close_track;
  output reg corr_keep_valid;
  output reg [PPP_M_W-1:0] corr_keep_metric;
  output reg [PPP_MASK_W-1:0] corr_keep_mask;
  output reg [CW_BIT_W-1:0] corr_keep_end;

  integer t;
  integer n;
  integer e;
  genvar ev;

  // per-slot enable
  wire [FRAME_LEN-1:0] slot_enable;

  generate
    for (ev = 0; ev < FRAME_LEN; ev = ev + 1) begin : g_enable
      if (ev < TPL) begin : g_track
        assign slot_enable[ev] = lregs_trk_ctrl[ev*REG_W+F_CTRL_ENABLE];
      end else begin : g_empty
        assign slot_enable[ev] = 1'b0;
      end
    end
  endgenerate

  // event list decode
  wire [PPP_MASK_W-1:0] ev_mask[0:NEV-1];
  wire [PPP_MASK_W-1:0] ev_sign[0:NEV-1];
  wire [NEV-1:0] ev_usable;
  reg [CW_BIT_W-1:0] ev_span[0:NEV-1];

  generate
    for (ev = 0; ev < NEV; ev = ev + 1) begin : g_event
      assign ev_mask[ev]   = ppp_event_list[ev*REG_W+F_PPP_EVENT_MASK_LSB+:PPP_MASK_W];
      assign ev_sign[ev]   = ppp_event_list[ev*REG_W+F_PPP_EVENT_SIGN_LSB+:PPP_MASK_W];
      assign ev_usable[ev] = ppp_event_list[ev*REG_W+F_PPP_EVENT_EN] && ^ev_mask[ev];
    end
  endgenerate

  always @(*) begin
    for (e = 0; e < NEV; e = e + 1) begin
      ev_span[e] = {CW_BIT_W{1'b0}};
      for (n = 0; n < WIN; n = n + 1) begin
        if (ev_mask[e][n]) begin
          ev_span[e] = n[CW_BIT_W-1:0];
        end
      end
    end
  end

  // stage 0: residual of the incoming decision
  reg [HIST_W-1:0] bits_s0;
  reg [HIST_W-1:0] bits_r1;
  reg [HIST_W-1:0] bits_r2;
  reg [HIST_W-1:0] bits_r3;

  reg signed [TGT_W-1:0] tap0_s0;
  reg signed [TGT_W-1:0] tap1_s0;
  reg signed [TGT_W-1:0] tap2_s0;

  always @(*) begin
    tap0_s0 = {TGT_W{1'b0}};
    tap1_s0 = {TGT_W{1'b0}};
    tap2_s0 = {TGT_W{1'b0}};
    for (t = 0; t < TPL; t = t + 1) begin
      if (in_track == t[SLOT_W-1:0]) begin
        tap0_s0 = stat_target[t*REG_W+:TGT_W];
        tap1_s0 = stat_target[t*REG_W+TGT_W+:TGT_W];
        tap2_s0 = stat_target[t*REG_W+2*TGT_W+:TGT_W];
      end
    end
  end

  function signed [S_W-1:0] signed_tap;
    input signed [TGT_W-1:0] tap;
    input bit_value;
    reg signed [S_W-1:0] wide;
    begin
      wide = {{(S_W - TGT_W) {tap[TGT_W-1]}}, tap};
      signed_tap = bit_value ? wide : -wide;
    end
  endfunction

  wire en_s0 = slot_enable[in_track];
  wire dec_s0 = in_dec_valid && en_s0;
  wire signed [S_W-1:0] shat_s0 = signed_tap(
      tap0_s0, in_bit
  ) + signed_tap(
      tap1_s0, bits_s0[0]
  ) + signed_tap(
      tap2_s0, bits_s0[1]
  );
  wire signed [PPP_W_W-1:0] w_s0 = {{(PPP_W_W - Y_W) {in_y[Y_W-1]}}, in_y} - shat_s0[PPP_W_W-1:0];
  wire [HIST_W-1:0] bits_next_s0 = !en_s0 ? {HIST_W{1'b0}} :
      in_dec_valid ? {bits_s0[HIST_W-2:0], in_bit} : bits_s0;

  // stage 1: products of the window that ends two decisions back
  reg act_s1;
  reg [SLOT_W-1:0] track_s1;
  reg signed [PPP_W_W-1:0] w_s1;
  reg signed [TGT_W-1:0] tap0_s1;
  reg signed [TGT_W-1:0] tap1_s1;
  reg signed [TGT_W-1:0] tap2_s1;
  reg [WIN-1:0] win_bits_s1;
  reg [INFO_W-1:0] info_s1;

  reg [2*PPP_W_W+2*INFO_W-1:0] past_s1;
  reg [2*PPP_W_W+2*INFO_W-1:0] past_r1;
  reg [2*PPP_W_W+2*INFO_W-1:0] past_r2;
  reg [2*PPP_W_W+2*INFO_W-1:0] past_r3;

  wire signed [PPP_W_W-1:0] w1_s1 = past_s1[0+:PPP_W_W];
  wire signed [PPP_W_W-1:0] w2_s1 = past_s1[PPP_W_W+:PPP_W_W];
  wire [INFO_W-1:0] info1_s1 = past_s1[2*PPP_W_W+:INFO_W];
  wire [INFO_W-1:0] info2_s1 = past_s1[2*PPP_W_W+INFO_W+:INFO_W];
  wire en_s1 = slot_enable[track_s1];
  wire [2*PPP_W_W+2*INFO_W-1:0] past_next_s1 = !en_s1 ? {(2 * PPP_W_W + 2 * INFO_W) {1'b0}} :
      act_s1 ? {info1_s1, info_s1, w1_s1, w_s1} : past_s1;

  wire signed [P_W-1:0] prod0_s1 = tap0_s1 * w2_s1;
  wire signed [P_W-1:0] prod1_s1 = tap1_s1 * w1_s1;
  wire signed [P_W-1:0] prod2_s1 = tap2_s1 * w_s1;

  // stage 2: target-matched error, scaled and saturated
  reg act_s2;
  reg [SLOT_W-1:0] track_s2;
  reg [WIN-1:0] win_bits_s2;
  reg [INFO_W-1:0] info_j_s2;
  reg signed [P_W-1:0] prod0_s2;
  reg signed [P_W-1:0] prod1_s2;
  reg signed [P_W-1:0] prod2_s2;

  wire signed [PPP_V_W-1:0] v_s2 = prod0_s2 + prod1_s2 + prod2_s2;
  wire signed [PPP_V_W-1:0] v_shift_s2 = v_s2 >>> Q_SHIFT;
  wire signed [PPP_Q_W-1:0] q_s2 = v_shift_s2 > Q_MAX ? Q_MAX[PPP_Q_W-1:0] :
      v_shift_s2 < Q_MIN ? Q_MIN[PPP_Q_W-1:0] : v_shift_s2[PPP_Q_W-1:0];

  // An event counts only where each flipped bit equals its sign, so the term
  // -sign * Q of the metric is -a * Q, the same for every event. We keep it
  // as the complement of Q for a decided 1, and the energy table holds the
  // missing ones.
  wire signed [PPP_Q_W-1:0] r_s2 = q_s2 ^ {PPP_Q_W{win_bits_s2[0]}};

  // stage 3: metric of every event. The energy of each event sits in a ring
  // that meets the track's word here, and a new value from the energy engine
  // waits in a pending register for its track's slot.
  reg act_s3;
  reg [SLOT_W-1:0] track_s3;
  reg [WIN-1:0] win_bits_s3;
  reg [INFO_W-1:0] info_j_s3;
  reg signed [PPP_Q_W-1:0] q_s3;

  reg [QHIST_W-1:0] qhist_s3;
  reg [QHIST_W-1:0] qhist_r1;
  reg [QHIST_W-1:0] qhist_r2;
  reg [QHIST_W-1:0] qhist_r3;

  reg [ETAB_W-1:0] energy_s3;
  reg [ETAB_W-1:0] energy_r1;
  reg [ETAB_W-1:0] energy_r2;
  reg [ETAB_W-1:0] energy_r3;
  reg energy_pend;
  reg [SLOT_W-1:0] energy_pend_track;
  reg [EV_W-1:0] energy_pend_event;
  reg [PPP_EN_W-1:0] energy_pend_value;
  wire energy_load_s3 = energy_pend && energy_pend_track == track_s3;
  reg [ETAB_W-1:0] energy_next_s3;

  always @(*) begin
    energy_next_s3 = energy_s3;
    if (energy_load_s3) begin
      energy_next_s3[energy_pend_event*PPP_EN_W+:PPP_EN_W] = energy_pend_value;
    end
  end

  wire en_s3 = slot_enable[track_s3];
  wire [QHIST_W-1:0] qhist_next_s3 = !en_s3 ? {QHIST_W{1'b0}} :
      act_s3 ? {qhist_s3[QHIST_W-PPP_Q_W-1:0], q_s3} : qhist_s3;
  wire cw_j_s3 = info_j_s3[CW_BIT_W];
  wire [CW_BIT_W-1:0] bitpos_j_s3 = info_j_s3[CW_BIT_W-1:0];

  reg signed [PPP_M_W-1:0] q_win_s3[0:WIN-1];
  reg signed [PPP_M_W-1:0] term_s3[0:NEV-1][0:WIN-1];
  reg signed [PPP_M_W-1:0] metric_s3[0:NEV-1];
  reg [NEV-1:0] ok_s3;

  always @(*) begin
    q_win_s3[0] = {{(PPP_M_W - PPP_Q_W) {q_s3[PPP_Q_W-1]}}, q_s3};
    for (n = 1; n < WIN; n = n + 1) begin
      q_win_s3[n] = {
        {(PPP_M_W - PPP_Q_W) {qhist_s3[(n-1)*PPP_Q_W+PPP_Q_W-1]}}, qhist_s3[(n-1)*PPP_Q_W+:PPP_Q_W]
      };
    end
    for (e = 0; e < NEV; e = e + 1) begin
      for (n = 0; n < WIN; n = n + 1) begin
        term_s3[e][n] = ev_mask[e][n] ? q_win_s3[n] : {PPP_M_W{1'b0}};
      end
      // one multi-operand add, like the partial products of a multiplier
      metric_s3[e] = term_s3[e][0] + term_s3[e][1] + term_s3[e][2] + term_s3[e][3] +
          term_s3[e][4] + term_s3[e][5] + term_s3[e][6] + term_s3[e][7] - {
        {(PPP_M_W - PPP_EN_W) {energy_s3[e*PPP_EN_W+PPP_EN_W-1]}},
        energy_s3[e*PPP_EN_W+:PPP_EN_W]
      };
      ok_s3[e] = act_s3 && en_s3 && ev_usable[e] && cw_j_s3 && bitpos_j_s3 >= ev_span[e] &&
          ((win_bits_s3 ^ ev_sign[e]) & ev_mask[e]) == {WIN{1'b0}};
    end
  end

  // stages 4 and 5: best event, the lower index wins a tie
  localparam integer CAND_W = 1 + PPP_M_W + EV_W;

  function [CAND_W-1:0] better;
    input [CAND_W-1:0] left;
    input [CAND_W-1:0] right;
    begin
      if (left[CAND_W-1] && (!right[CAND_W-1] || $signed(
              left[EV_W+:PPP_M_W]
          ) >= $signed(
              right[EV_W+:PPP_M_W]
          ))) begin
        better = left;
      end else begin
        better = right;
      end
    end
  endfunction

  reg act_s4;
  reg [SLOT_W-1:0] track_s4;
  reg [INFO_W-1:0] info_j_s4;
  reg [CAND_W-1:0] cand_s4[0:NEV-1];
  wire [CAND_W-1:0] pair0_s4 = better(cand_s4[0], cand_s4[1]);
  wire [CAND_W-1:0] pair1_s4 = better(cand_s4[2], cand_s4[3]);
  wire [CAND_W-1:0] pair2_s4 = better(cand_s4[4], cand_s4[5]);
  wire [CAND_W-1:0] pair3_s4 = better(cand_s4[6], cand_s4[7]);

  reg act_s5;
  reg [SLOT_W-1:0] track_s5;
  reg [INFO_W-1:0] info_j_s5;
  reg [CAND_W-1:0] quad0_s5;
  reg [CAND_W-1:0] quad1_s5;
  wire [CAND_W-1:0] best_s5 = better(quad0_s5, quad1_s5);

  reg [KEEP_W-1:0] keep_s5;
  reg [KEEP_W-1:0] keep_r1;
  reg [KEEP_W-1:0] keep_r2;
  reg [KEEP_W-1:0] keep_r3;

  wire en_s5 = slot_enable[track_s5];
  wire cw_j_s5 = info_j_s5[CW_BIT_W];
  wire [CW_BIT_W-1:0] bitpos_j_s5 = info_j_s5[CW_BIT_W-1:0];
  wire first_s5 = cw_j_s5 && bitpos_j_s5 == {CW_BIT_W{1'b0}};
  wire [KEEP_W-1:0] base_s5 = first_s5 ? {KEEP_W{1'b0}} : keep_s5;
  wire take_s5 = best_s5[CAND_W-1] && (!base_s5[KEEP_W-1] || $signed(
      best_s5[EV_W+:PPP_M_W]
  ) > $signed(
      base_s5[EV_W+CW_BIT_W+:PPP_M_W]
  ));
  wire [KEEP_W-1:0] keep_next_s5 = !en_s5 ? {KEEP_W{1'b0}} : !act_s5 ? keep_s5 :
      take_s5 ? {best_s5, bitpos_j_s5} : base_s5;
  wire [EV_W-1:0] keep_index_s5 = keep_next_s5[CW_BIT_W+:EV_W];

  // history rings and word pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_s0 <= {HIST_W{1'b0}};
      bits_r1 <= {HIST_W{1'b0}};
      bits_r2 <= {HIST_W{1'b0}};
      bits_r3 <= {HIST_W{1'b0}};
      past_s1 <= {(2 * PPP_W_W + 2 * INFO_W) {1'b0}};
      past_r1 <= {(2 * PPP_W_W + 2 * INFO_W) {1'b0}};
      past_r2 <= {(2 * PPP_W_W + 2 * INFO_W) {1'b0}};
      past_r3 <= {(2 * PPP_W_W + 2 * INFO_W) {1'b0}};
      qhist_s3 <= {QHIST_W{1'b0}};
      qhist_r1 <= {QHIST_W{1'b0}};
      qhist_r2 <= {QHIST_W{1'b0}};
      qhist_r3 <= {QHIST_W{1'b0}};
      energy_s3 <= {ETAB_W{1'b0}};
      energy_r1 <= {ETAB_W{1'b0}};
      energy_r2 <= {ETAB_W{1'b0}};
      energy_r3 <= {ETAB_W{1'b0}};
      energy_pend <= 1'b0;
      energy_pend_track <= {SLOT_W{1'b0}};
      energy_pend_event <= {EV_W{1'b0}};
      energy_pend_value <= {PPP_EN_W{1'b0}};
      keep_s5 <= {KEEP_W{1'b0}};
      keep_r1 <= {KEEP_W{1'b0}};
      keep_r2 <= {KEEP_W{1'b0}};
      keep_r3 <= {KEEP_W{1'b0}};
      act_s1 <= 1'b0;
      track_s1 <= {SLOT_W{1'b0}};
      w_s1 <= {PPP_W_W{1'b0}};
      tap0_s1 <= {TGT_W{1'b0}};
      tap1_s1 <= {TGT_W{1'b0}};
      tap2_s1 <= {TGT_W{1'b0}};
      win_bits_s1 <= {WIN{1'b0}};
      info_s1 <= {INFO_W{1'b0}};
      act_s2 <= 1'b0;
      track_s2 <= {SLOT_W{1'b0}};
      win_bits_s2 <= {WIN{1'b0}};
      info_j_s2 <= {INFO_W{1'b0}};
      prod0_s2 <= {P_W{1'b0}};
      prod1_s2 <= {P_W{1'b0}};
      prod2_s2 <= {P_W{1'b0}};
      act_s3 <= 1'b0;
      track_s3 <= {SLOT_W{1'b0}};
      win_bits_s3 <= {WIN{1'b0}};
      info_j_s3 <= {INFO_W{1'b0}};
      q_s3 <= {PPP_Q_W{1'b0}};
      act_s4 <= 1'b0;
      track_s4 <= {SLOT_W{1'b0}};
      info_j_s4 <= {INFO_W{1'b0}};
      act_s5 <= 1'b0;
      track_s5 <= {SLOT_W{1'b0}};
      info_j_s5 <= {INFO_W{1'b0}};
      quad0_s5 <= {CAND_W{1'b0}};
      quad1_s5 <= {CAND_W{1'b0}};
      for (e = 0; e < NEV; e = e + 1) begin
        cand_s4[e] <= {CAND_W{1'b0}};
      end
    end else begin
      bits_s0   <= bits_r3;
      bits_r3   <= bits_r2;
      bits_r2   <= bits_r1;
      bits_r1   <= bits_next_s0;
      past_s1   <= past_r3;
      past_r3   <= past_r2;
      past_r2   <= past_r1;
      past_r1   <= past_next_s1;
      qhist_s3  <= qhist_r3;
      qhist_r3  <= qhist_r2;
      qhist_r2  <= qhist_r1;
      qhist_r1  <= qhist_next_s3;
      keep_s5   <= keep_r3;
      keep_r3   <= keep_r2;
      keep_r2   <= keep_r1;
      keep_r1   <= keep_next_s5;
      energy_s3 <= energy_r3;
      energy_r3 <= energy_r2;
      energy_r2 <= energy_r1;
      energy_r1 <= energy_next_s3;
      if (energy_wr_valid) begin
        energy_pend <= 1'b1;
        energy_pend_track <= energy_wr_track;
        energy_pend_event <= energy_wr_event;
        energy_pend_value <= energy_wr_value;
      end else if (energy_load_s3) begin
        energy_pend <= 1'b0;
      end

      act_s1 <= dec_s0;
      track_s1 <= in_track;
      w_s1 <= w_s0;
      tap0_s1 <= tap0_s0;
      tap1_s1 <= tap1_s0;
      tap2_s1 <= tap2_s0;
      win_bits_s1 <= bits_s0[HIST_W-1:1];
      info_s1 <= {in_cw, in_bitpos};

      act_s2 <= act_s1 && en_s1;
      track_s2 <= track_s1;
      win_bits_s2 <= win_bits_s1;
      info_j_s2 <= info2_s1;
      prod0_s2 <= prod0_s1;
      prod1_s2 <= prod1_s1;
      prod2_s2 <= prod2_s1;

      act_s3 <= act_s2;
      track_s3 <= track_s2;
      win_bits_s3 <= win_bits_s2;
      info_j_s3 <= info_j_s2;
      q_s3 <= r_s2;

      act_s4 <= act_s3 && en_s3;
      track_s4 <= track_s3;
      info_j_s4 <= info_j_s3;
      for (e = 0; e < NEV; e = e + 1) begin
        cand_s4[e] <= {ok_s3[e], metric_s3[e], e[EV_W-1:0]};
      end

      act_s5 <= act_s4;
      track_s5 <= track_s4;
      info_j_s5 <= info_j_s4;
      quad0_s5 <= better(pair0_s4, pair1_s4);
      quad1_s5 <= better(pair2_s4, pair3_s4);
    end
  end

  // close of a codeword after its last placement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_close <= 1'b0;
      corr_close_track <= {SLOT_W{1'b0}};
      corr_keep_valid <= 1'b0;
      corr_keep_metric <= {PPP_M_W{1'b0}};
      corr_keep_mask <= {PPP_MASK_W{1'b0}};
      corr_keep_end <= {CW_BIT_W{1'b0}};
    end else begin
      corr_close <= act_s5 && en_s5 && cw_j_s5 && bitpos_j_s5 == BIT_LAST;
      corr_close_track <= track_s5;
      corr_keep_valid <= keep_next_s5[KEEP_W-1];
      corr_keep_metric <= keep_next_s5[EV_W+CW_BIT_W+:PPP_M_W];
      corr_keep_mask <= ev_mask[keep_index_s5];
      corr_keep_end <= keep_next_s5[CW_BIT_W-1:0];
    end
  end

endmodule

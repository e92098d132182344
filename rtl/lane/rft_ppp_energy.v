// Post-processor energies: one squarer visits every track, event and output
// position in turn and sends E = floor(sum of squares / 64) of each track and
// event to the correlator's table, so the table follows the event list and
// the targets. A value is E less the number of flips with a sign bit of 1,
// which the correlator adds back because it negates Q by complement.
module rft_ppp_energy #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    stat_target,
    ppp_event_list,
    energy_wr_valid,
    energy_wr_track,
    energy_wr_event,
    energy_wr_value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer NEV = NUM_PPP_EVENTS;
  localparam integer EV_W = 3;
  localparam integer MASK_W = 8;
  localparam integer POS_LAST = 9;
  localparam integer POS_CNT_W = 4;
  localparam integer DS_W = 11;
  localparam integer SQ_W = 20;
  localparam integer ACC_W = 23;
  localparam integer E_SHIFT = 6;
  localparam integer NEG_W = 4;
  localparam [PPP_E_W-1:0] E_MAX = 17'd32767;

  input wire clk;
  input wire rst_n;
  // Only the target bytes and the event fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] stat_target;
  input wire [NEV*REG_W-1:0] ppp_event_list;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg energy_wr_valid;
  output reg [SLOT_W-1:0] energy_wr_track;
  output reg [EV_W-1:0] energy_wr_event;
  output reg [PPP_EN_W-1:0] energy_wr_value;

  integer t;

  // visit counter: position, event, track
  reg [POS_CNT_W-1:0] ppp_pos_s0;
  reg [EV_W-1:0] ppp_ev_s0;
  reg [SLOT_W-1:0] ppp_trk_s0;
  wire ppp_pos_last_s0 = ppp_pos_s0 == POS_LAST[POS_CNT_W-1:0];

  // target of the visited track, zero for slots without one
  reg signed [TGT_W-1:0] ppp_t0_s0;
  reg signed [TGT_W-1:0] ppp_t1_s0;
  reg signed [TGT_W-1:0] ppp_t2_s0;

  always @(*) begin
    ppp_t0_s0 = {TGT_W{1'b0}};
    ppp_t1_s0 = {TGT_W{1'b0}};
    ppp_t2_s0 = {TGT_W{1'b0}};
    for (t = 0; t < TPL; t = t + 1) begin
      if (ppp_trk_s0 == t[SLOT_W-1:0]) begin
        ppp_t0_s0 = stat_target[t*REG_W+:TGT_W];
        ppp_t1_s0 = stat_target[t*REG_W+TGT_W+:TGT_W];
        ppp_t2_s0 = stat_target[t*REG_W+2*TGT_W+:TGT_W];
      end
    end
  end

  // flips of the visited event, oldest first: e'_p from mask bit 7 - p
  wire [MASK_W-1:0] ppp_mask_s0 = ppp_event_list[ppp_ev_s0*REG_W+F_PPP_EVENT_MASK_LSB+:MASK_W];
  wire [MASK_W-1:0] ppp_sign_s0 = ppp_event_list[ppp_ev_s0*REG_W+F_PPP_EVENT_SIGN_LSB+:MASK_W];

  // flips that expect a decided 1
  reg [NEG_W-1:0] ppp_neg_s0;
  integer bit_index;

  always @(*) begin
    ppp_neg_s0 = {NEG_W{1'b0}};
    for (bit_index = 0; bit_index < MASK_W; bit_index = bit_index + 1) begin
      ppp_neg_s0 = ppp_neg_s0 + {{(NEG_W - 1) {1'b0}},
                                  ppp_mask_s0[bit_index] & ppp_sign_s0[bit_index]};
    end
  end

  // the tap of target i meets flip p = q - i
  function signed [DS_W-1:0] flip_term;
    input signed [TGT_W-1:0] tap;
    input [MASK_W-1:0] mask;
    input [MASK_W-1:0] sign;
    input integer p;
    reg signed [DS_W-1:0] twice;
    begin
      twice = {{(DS_W - TGT_W - 1) {tap[TGT_W-1]}}, tap, 1'b0};
      if (p < 0 || p > MASK_W - 1) begin
        flip_term = {DS_W{1'b0}};
      end else if (!mask[MASK_W-1-p]) begin
        flip_term = {DS_W{1'b0}};
      end else if (sign[MASK_W-1-p]) begin
        flip_term = -twice;
      end else begin
        flip_term = twice;
      end
    end
  endfunction

  reg signed [DS_W-1:0] ppp_ds_s0;
  integer q;

  always @(*) begin
    ppp_ds_s0 = {DS_W{1'b0}};
    for (q = 0; q <= POS_LAST; q = q + 1) begin
      if (ppp_pos_s0 == q[POS_CNT_W-1:0]) begin
        ppp_ds_s0 = flip_term(ppp_t0_s0, ppp_mask_s0, ppp_sign_s0, q) +
            flip_term(ppp_t1_s0, ppp_mask_s0, ppp_sign_s0, q - 1) +
            flip_term(ppp_t2_s0, ppp_mask_s0, ppp_sign_s0, q - 2);
      end
    end
  end

  // square, then accumulate
  reg signed [DS_W-1:0] ppp_ds_s1;
  reg ppp_first_s1;
  reg ppp_last_s1;
  reg [EV_W-1:0] ppp_ev_s1;
  reg [SLOT_W-1:0] ppp_trk_s1;
  reg [SQ_W-1:0] ppp_sq_s2;
  reg ppp_first_s2;
  reg ppp_last_s2;
  reg [EV_W-1:0] ppp_ev_s2;
  reg [NEG_W-1:0] ppp_neg_s1;
  reg [NEG_W-1:0] ppp_neg_s2;
  reg [SLOT_W-1:0] ppp_trk_s2;
  reg [ACC_W-1:0] ppp_acc;

  // |ds| is at most 768, so the square never reaches the top two bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*DS_W-1:0] ppp_sq_full_s1 = ppp_ds_s1 * ppp_ds_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ACC_W-1:0] ppp_acc_next = (ppp_first_s2 ? {ACC_W{1'b0}} : ppp_acc) +
      {{(ACC_W - SQ_W) {1'b0}}, ppp_sq_s2};

  // An energy above E_MAX gives a metric below zero, which never corrects and
  // never displaces an event that would, so it is saturated there.
  wire [PPP_E_W-1:0] ppp_energy_full_s2 = ppp_acc_next[E_SHIFT+:PPP_E_W];
  wire [PPP_EN_W-1:0] ppp_energy_s2 = ppp_energy_full_s2 > E_MAX ?
      E_MAX[PPP_EN_W-1:0] : ppp_energy_full_s2[PPP_EN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppp_pos_s0 <= {POS_CNT_W{1'b0}};
      ppp_ev_s0 <= {EV_W{1'b0}};
      ppp_trk_s0 <= {SLOT_W{1'b0}};
      ppp_ds_s1 <= {DS_W{1'b0}};
      ppp_first_s1 <= 1'b0;
      ppp_last_s1 <= 1'b0;
      ppp_ev_s1 <= {EV_W{1'b0}};
      ppp_neg_s1 <= {NEG_W{1'b0}};
      ppp_neg_s2 <= {NEG_W{1'b0}};
      ppp_trk_s1 <= {SLOT_W{1'b0}};
      ppp_sq_s2 <= {SQ_W{1'b0}};
      ppp_first_s2 <= 1'b0;
      ppp_last_s2 <= 1'b0;
      ppp_ev_s2 <= {EV_W{1'b0}};
      ppp_trk_s2 <= {SLOT_W{1'b0}};
      ppp_acc <= {ACC_W{1'b0}};
      energy_wr_valid <= 1'b0;
      energy_wr_track <= {SLOT_W{1'b0}};
      energy_wr_event <= {EV_W{1'b0}};
      energy_wr_value <= {PPP_EN_W{1'b0}};
    end else begin
      if (ppp_pos_last_s0) begin
        ppp_pos_s0 <= {POS_CNT_W{1'b0}};
        if (ppp_ev_s0 == NEV[EV_W-1:0] - 1'b1) begin
          ppp_ev_s0  <= {EV_W{1'b0}};
          ppp_trk_s0 <= ppp_trk_s0 + 1'b1;
        end else begin
          ppp_ev_s0 <= ppp_ev_s0 + 1'b1;
        end
      end else begin
        ppp_pos_s0 <= ppp_pos_s0 + 1'b1;
      end

      ppp_ds_s1 <= ppp_ds_s0;
      ppp_first_s1 <= ppp_pos_s0 == {POS_CNT_W{1'b0}};
      ppp_last_s1 <= ppp_pos_last_s0;
      ppp_ev_s1 <= ppp_ev_s0;
      ppp_neg_s1 <= ppp_neg_s0;
      ppp_neg_s2 <= ppp_neg_s1;
      ppp_trk_s1 <= ppp_trk_s0;

      ppp_sq_s2 <= ppp_sq_full_s1[SQ_W-1:0];
      ppp_first_s2 <= ppp_first_s1;
      ppp_last_s2 <= ppp_last_s1;
      ppp_ev_s2 <= ppp_ev_s1;
      ppp_trk_s2 <= ppp_trk_s1;

      ppp_acc <= ppp_acc_next;
      energy_wr_valid <= ppp_last_s2;
      energy_wr_track <= ppp_trk_s2;
      energy_wr_event <= ppp_ev_s2;
      energy_wr_value <= ppp_energy_s2 - {{(PPP_EN_W - NEG_W) {1'b0}}, ppp_neg_s2};
    end
  end

endmodule

// Servo divider for the pulse fractions and the position ratios of every
// head. It is a four-stage ring in the heads' slots: in each visit a head
// gets a whole fraction, two restoring steps of 15 bits per stage, or four
// more bits of its ratio, one step of 24 bits per stage. A ratio of 16 bits
// takes four visits and waits in the ring, untouched, through every visit in
// which its head starts a fraction.
module rft_srv_div (
    clk,
    rst_n,
    pulse_div_head,
    pulse_div_active,
    pulse_frac_valid,
    pulse_frac_num,
    pulse_frac_den,
    pos_ratio_start,
    pos_ratio_head,
    pos_ratio_num,
    pos_ratio_den,
    div_head,
    div_active,
    div_frac_valid,
    div_frac_f,
    div_ratio_valid,
    div_ratio_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGES = 4;
  localparam integer NUM_W = SRV_Y_W;
  localparam integer DEN_W = SRV_Y_W + 1;
  localparam integer FREM_W = DEN_W + 1;
  localparam integer FQ_W = SRV_FRAC_Q_W + 2;
  localparam integer VISIT_W = 2;
  localparam [VISIT_W-1:0] LAST_VISIT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [SRV_HEAD_W-1:0] pulse_div_head;
  input wire pulse_div_active;
  input wire pulse_frac_valid;
  input wire [NUM_W-1:0] pulse_frac_num;
  input wire [DEN_W-1:0] pulse_frac_den;
  input wire pos_ratio_start;
  // The head of a ratio request is checked against the slot by the bound
  // checker only, because the slot comes with the pulse word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SRV_HEAD_W-1:0] pos_ratio_head;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SRV_ACC_W-1:0] pos_ratio_num;
  input wire [SRV_ACC_W-1:0] pos_ratio_den;
  output wire [SRV_HEAD_W-1:0] div_head;
  output wire div_active;
  output wire div_frac_valid;
  output wire [SRV_FRAC_Q_W-1:0] div_frac_f;
  output reg div_ratio_valid;
  output wire [SRV_RATIO_W-1:0] div_ratio_q;

  // One restoring step of a ratio: doubles the remainder and takes the
  // divisor off when it fits. The remainder stays below the divisor.
  function [SRV_ACC_W:0] ratio_step;
    input [SRV_ACC_W-1:0] rem;
    input [SRV_ACC_W-1:0] den;
    reg [SRV_ACC_W+1:0] diff;
    begin
      diff = {1'b0, rem, 1'b0} - {2'b00, den};
      if (diff[SRV_ACC_W+1]) ratio_step = {1'b0, rem[SRV_ACC_W-2:0], 1'b0};
      else ratio_step = {1'b1, diff[SRV_ACC_W-1:0]};
    end
  endfunction

  // The same step for a fraction, whose divisor 2 |q| has 14 bits.
  function [FREM_W:0] frac_step;
    input [FREM_W-1:0] rem;
    input [FREM_W-1:0] den;
    reg [FREM_W+1:0] diff;
    begin
      diff = {1'b0, rem, 1'b0} - {2'b00, den};
      if (diff[FREM_W+1]) frac_step = {1'b0, rem[FREM_W-2:0], 1'b0};
      else frac_step = {1'b1, diff[FREM_W-1:0]};
    end
  endfunction

  // stage inputs; index 0 is the visit's entry into stage 1
  wire [SRV_HEAD_W-1:0] div_head_w[0:STAGES];
  wire div_active_w[0:STAGES];
  wire div_run_w[0:STAGES];
  wire [VISIT_W-1:0] div_visit_w[0:STAGES];
  wire div_rgo_w[0:STAGES];
  wire div_fgo_w[0:STAGES];
  wire [SRV_ACC_W-1:0] div_rem_w[0:STAGES];
  wire [SRV_ACC_W-1:0] div_den_w[0:STAGES];
  wire [SRV_RATIO_W-1:0] div_q_w[0:STAGES];
  wire [FREM_W-1:0] div_frem_w[0:STAGES];
  wire [FREM_W-1:0] div_fden_w[0:STAGES];
  wire [FQ_W-1:0] div_fq_w[0:STAGES];

  // Entry: a new ratio loads over the ring, and a fraction takes the visit.
  // The position logic learns of a restart seven cycles after the divider,
  // so its request in the first visit after an inactive one is stale and is
  // dropped here.
  wire div_running_s0 = div_run_w[STAGES];
  wire div_load_s0 = pulse_div_active && div_active_w[STAGES] && pos_ratio_start;
  wire div_run_s0 = pulse_div_active && (div_load_s0 || div_running_s0);
  wire div_fgo_s0 = pulse_div_active && pulse_frac_valid;

  assign div_head_w[0] = pulse_div_head;
  assign div_active_w[0] = pulse_div_active;
  assign div_run_w[0] = div_run_s0;
  assign div_visit_w[0] = div_load_s0 ? {VISIT_W{1'b0}} : div_visit_w[STAGES];
  assign div_rgo_w[0] = div_run_s0 && !div_fgo_s0;
  assign div_fgo_w[0] = div_fgo_s0;

  // The operands follow the request alone, so the late active flag only
  // steers the write at the end of the stage. A request that is not taken
  // leaves a ring entry that does not run, whose operands are free.
  assign div_rem_w[0] = pos_ratio_start ? pos_ratio_num : div_rem_w[STAGES];
  assign div_den_w[0] = pos_ratio_start ? pos_ratio_den : div_den_w[STAGES];
  assign div_q_w[0] = pos_ratio_start ? {SRV_RATIO_W{1'b0}} : div_q_w[STAGES];
  assign div_frem_w[0] = {{(FREM_W - NUM_W) {1'b0}}, pulse_frac_num};
  assign div_fden_w[0] = {pulse_frac_den, 1'b0};
  assign div_fq_w[0] = {FQ_W{1'b0}};

  // The extremum rules keep |p| <= |q|, so the first step of a fraction only
  // finds out whether the two are equal.
  wire div_frac_equal_s0 = {1'b0, pulse_frac_num} == pulse_frac_den;
  wire [FREM_W:0] div_frac_lead_s0 = div_frac_equal_s0 ? {1'b1, {FREM_W{1'b0}}} :
      {1'b0, div_frem_w[0][FREM_W-2:0], 1'b0};

  genvar stage;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      // one ratio step, two fraction steps
      wire [SRV_ACC_W:0] div_ratio_next = ratio_step(div_rem_w[stage-1], div_den_w[stage-1]);
      wire [FREM_W:0] div_frac_first = (stage == 1) ? div_frac_lead_s0 : frac_step(
          div_frem_w[stage-1], div_fden_w[stage-1]
      );
      wire [FREM_W:0] div_frac_second = frac_step(div_frac_first[FREM_W-1:0], div_fden_w[stage-1]);

      reg [SRV_HEAD_W-1:0] div_head_r;
      reg div_active_r;
      reg div_run_r;
      reg [VISIT_W-1:0] div_visit_r;
      reg div_rgo_r;
      reg div_fgo_r;
      reg [SRV_ACC_W-1:0] div_rem_r;
      reg [SRV_ACC_W-1:0] div_den_r;
      reg [SRV_RATIO_W-1:0] div_q_r;
      reg [FREM_W-1:0] div_frem_r;
      reg [FREM_W-1:0] div_fden_r;
      reg [FQ_W-1:0] div_fq_r;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          div_head_r <= {SRV_HEAD_W{1'b0}};
          div_active_r <= 1'b0;
          div_run_r <= 1'b0;
          div_rgo_r <= 1'b0;
          div_fgo_r <= 1'b0;
        end else begin
          div_head_r <= div_head_w[stage-1];
          div_active_r <= div_active_w[stage-1];
          div_rgo_r <= div_rgo_w[stage-1];
          div_fgo_r <= div_fgo_w[stage-1];
          if (stage == STAGES)
            div_run_r <= div_run_w[stage-1] &&
                !(div_rgo_w[stage-1] && div_visit_w[stage-1] == LAST_VISIT);
          else div_run_r <= div_run_w[stage-1];
        end
      end

      // The visit count, operands and partial results are read only under
      // the run and go flags.
      always @(posedge clk) begin
        if (stage == STAGES)
          div_visit_r <= div_visit_w[stage-1] + {{(VISIT_W - 1) {1'b0}}, div_rgo_w[stage-1]};
        else div_visit_r <= div_visit_w[stage-1];
        div_den_r  <= div_den_w[stage-1];
        div_fden_r <= div_fden_w[stage-1];
        if (div_rgo_w[stage-1]) begin
          div_rem_r <= div_ratio_next[SRV_ACC_W-1:0];
          div_q_r   <= {div_q_w[stage-1][SRV_RATIO_W-2:0], div_ratio_next[SRV_ACC_W]};
        end else begin
          div_rem_r <= div_rem_w[stage-1];
          div_q_r   <= div_q_w[stage-1];
        end
        div_frem_r <= div_frac_second[FREM_W-1:0];
        div_fq_r <= {div_fq_w[stage-1][FQ_W-3:0], div_frac_first[FREM_W], div_frac_second[FREM_W]};
      end

      assign div_head_w[stage] = div_head_r;
      assign div_active_w[stage] = div_active_r;
      assign div_run_w[stage] = div_run_r;
      assign div_visit_w[stage] = div_visit_r;
      assign div_rgo_w[stage] = div_rgo_r;
      assign div_fgo_w[stage] = div_fgo_r;
      assign div_rem_w[stage] = div_rem_r;
      assign div_den_w[stage] = div_den_r;
      assign div_q_w[stage] = div_q_r;
      assign div_frem_w[stage] = div_frem_r;
      assign div_fden_w[stage] = div_fden_r;
      assign div_fq_w[stage] = div_fq_r;
    end
  endgenerate

  // results of the visit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) div_ratio_valid <= 1'b0;
    else div_ratio_valid <= div_rgo_w[STAGES-1] && div_visit_w[STAGES-1] == LAST_VISIT;
  end

  // Eight steps give floor(128 |p| / |q|) against the doubled divisor, and
  // the fraction keeps its top six bits.
  assign div_head = div_head_w[STAGES];
  assign div_active = div_active_w[STAGES];
  assign div_frac_valid = div_fgo_w[STAGES];
  assign div_frac_f = div_fgo_w[STAGES] ? div_fq_w[STAGES][FQ_W-1:FQ_W-SRV_FRAC_Q_W] : {SRV_FRAC_Q_W{1'b0}};
  assign div_ratio_q = div_q_w[STAGES];

endmodule

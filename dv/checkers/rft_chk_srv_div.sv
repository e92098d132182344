// Servo divider rules, bound to rft_srv_div
module rft_chk_srv_div (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] pulse_div_head,
    input logic        pulse_div_active,
    input logic        pulse_frac_valid,
    input logic [11:0] pulse_frac_num,
    input logic [12:0] pulse_frac_den,
    input logic        pos_ratio_start,
    input logic [ 1:0] pos_ratio_head,
    input logic [22:0] pos_ratio_num,
    input logic [22:0] pos_ratio_den,
    input logic        div_running_s0,
    input logic [ 1:0] div_head,
    input logic        div_active,
    input logic        div_frac_valid,
    input logic [ 5:0] div_frac_f,
    input logic        div_ratio_valid,
    input logic [15:0] div_ratio_q
);

  localparam int STAGES = 4;
  localparam int RATIO_VISITS = 4;

  logic [1:0] chk_head_line[STAGES];
  logic [STAGES-1:0] chk_active_line;
  // per ring position: visits without a fraction since the ratio started
  int chk_steps[STAGES];
  logic [STAGES-1:0] chk_busy;
  logic [1:0] chk_position;
  int chk_age;

  wire chk_settled = chk_age >= STAGES;
  wire chk_load = pulse_div_active && div_active && pos_ratio_start;
  wire chk_pass = pulse_div_active && (chk_load || chk_busy[chk_position]) && !pulse_frac_valid;
  wire [31:0] chk_free_visits = chk_load ? 32'd1 : chk_steps[chk_position] + 1;
  wire chk_done = chk_pass && chk_free_visits == RATIO_VISITS;
  logic [STAGES-1:0] chk_done_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_line <= '0;
      chk_done_line <= '0;
      chk_busy <= '0;
      chk_position <= '0;
      chk_age <= 0;
      for (int i = 0; i < STAGES; i++) begin
        chk_head_line[i] <= '0;
        chk_steps[i] <= 0;
      end
    end else begin
      chk_head_line[0] <= pulse_div_head;
      for (int i = 1; i < STAGES; i++) chk_head_line[i] <= chk_head_line[i-1];
      chk_active_line <= {chk_active_line[STAGES-2:0], pulse_div_active};
      chk_done_line <= {chk_done_line[STAGES-2:0], chk_done};
      chk_position <= chk_position + 2'd1;
      if (chk_age < STAGES) chk_age <= chk_age + 1;
      if (!pulse_div_active) begin
        chk_busy[chk_position]  <= 1'b0;
        chk_steps[chk_position] <= 0;
      end else if (chk_load) begin
        chk_busy[chk_position]  <= 1'b1;
        chk_steps[chk_position] <= chk_pass ? 1 : 0;
      end else if (chk_pass) begin
        chk_steps[chk_position] <= chk_steps[chk_position] + 1;
        if (chk_steps[chk_position] + 1 == RATIO_VISITS) chk_busy[chk_position] <= 1'b0;
      end
    end
  end

  // bounds
  a_frac_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_frac_valid |-> (pulse_frac_den != '0 && 13'(pulse_frac_num) <= pulse_frac_den))
  else $error("fraction %0d / %0d out of bounds", pulse_frac_num, pulse_frac_den);

  a_ratio_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_ratio_start |-> pos_ratio_num < pos_ratio_den)
  else $error("ratio %0d / %0d out of bounds", pos_ratio_num, pos_ratio_den);

  // Slot rule of requests and results. A request in the first two visits of
  // a disabled or realigned head is stale, and the divider drops it.
  a_ratio_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_load |-> pos_ratio_head == pulse_div_head)
  else $error("ratio request of head %0d in the slot of head %0d", pos_ratio_head, pulse_div_head);

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> (div_head == chk_head_line[STAGES-1] && div_active == chk_active_line[STAGES-1]))
  else $error("divider word of head %0d out of its slot", div_head);

  // The operands and partial results have no reset, so the results must be
  // known whenever they are valid, and the flags always.
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {div_head, div_active, div_frac_valid, div_frac_f, div_ratio_valid}
  ))
  else $error("divider word of head %0d carries an unknown value", div_head);

  a_ratio_known :
  assert property (@(posedge clk) disable iff (!rst_n) div_ratio_valid |-> !$isunknown(div_ratio_q))
  else $error("ratio of head %0d is unknown", div_head);

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) pos_ratio_start |-> !$isunknown(
      {pos_ratio_num, pos_ratio_den}
  ))
  else $error("ratio request of head %0d carries an unknown operand", pos_ratio_head);

  // never overrun: a head starts a ratio only when its last one is done
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) chk_load |-> !div_running_s0)
  else $error("head %0d starts a ratio while its last one runs", pulse_div_head);

  // A ratio ends exactly at its fourth visit without a fraction, so the
  // divider never holds a ratio back beyond the fractions of its head.
  a_ratio_visits :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> div_ratio_valid == chk_done_line[STAGES-1])
  else $error("ratio of head %0d did not end at its fourth free visit", div_head);

endmodule

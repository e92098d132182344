// Servo pulse rules, bound to rft_srv_pulse
module rft_chk_srv_pulse (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] cond_head,
    input logic        cond_active,
    input logic [15:0] cond_count,
    input logic        div_frac_valid,
    input logic [ 1:0] pulse_div_head,
    input logic        pulse_div_active,
    input logic        pulse_frac_valid,
    input logic [11:0] pulse_frac_num,
    input logic [12:0] pulse_frac_den,
    input logic [ 1:0] pulse_head,
    input logic        pulse_active,
    input logic [15:0] pulse_now,
    input logic        pulse_stripe_valid,
    input logic [22:0] pulse_stripe_time
);

  localparam int LATENCY = 4;

  logic [1:0] chk_head_line[LATENCY];
  logic [LATENCY-1:0] chk_active_line;
  logic [15:0] chk_count_line[LATENCY];
  logic [LATENCY-1:0] chk_frac_line;
  logic [1:0] chk_head_before;
  logic chk_active_before;
  int chk_age;

  wire chk_settled = chk_age >= LATENCY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_line <= '0;
      chk_frac_line <= '0;
      chk_head_before <= '0;
      chk_active_before <= 1'b0;
      chk_age <= 0;
      for (int i = 0; i < LATENCY; i++) begin
        chk_head_line[i]  <= '0;
        chk_count_line[i] <= '0;
      end
    end else begin
      chk_head_line[0]  <= cond_head;
      chk_count_line[0] <= cond_count;
      for (int i = 1; i < LATENCY; i++) begin
        chk_head_line[i]  <= chk_head_line[i-1];
        chk_count_line[i] <= chk_count_line[i-1];
      end
      chk_active_line <= {chk_active_line[LATENCY-2:0], cond_active};
      chk_frac_line <= {chk_frac_line[LATENCY-2:0], pulse_frac_valid};
      chk_head_before <= cond_head;
      chk_active_before <= cond_active;
      if (chk_age < LATENCY) chk_age <= chk_age + 1;
    end
  end

  // Slot rule: the pulse word follows the cond word by one visit, the
  // fraction request by one cycle. The pulse word carries the count of the
  // sample before.
  a_pulse_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> (pulse_head == chk_head_line[LATENCY-1] &&
      pulse_active == chk_active_line[LATENCY-1] &&
      pulse_now == (pulse_active ? chk_count_line[LATENCY-1] - 16'd1 : 16'd0)))
  else $error("pulse word of head %0d is not the cond word of a visit before", pulse_head);

  a_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> (pulse_div_head == chk_head_before && pulse_div_active == chk_active_before))
  else $error("fraction request of head %0d out of its slot", pulse_div_head);

  // divider bounds of a fraction
  a_frac_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_frac_valid |-> (pulse_frac_den != '0 && 13'(pulse_frac_num) <= pulse_frac_den))
  else $error("fraction %0d / %0d out of bounds", pulse_frac_num, pulse_frac_den);

  a_frac_active :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_frac_valid |-> pulse_div_active)
  else $error("fraction request on an inactive visit");

  // every fraction comes back in the next visit
  a_frac_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> div_frac_valid == chk_frac_line[LATENCY-1])
  else $error("fraction result does not match the request of a visit before");

  // The data registers have no reset, so the words must still be known, and
  // a fraction request's operands whenever it is valid.
  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pulse_div_head,
        pulse_div_active,
        pulse_frac_valid,
        pulse_head,
        pulse_active,
        pulse_now,
        pulse_stripe_valid,
        pulse_stripe_time
      }
  ))
  else $error("pulse word of head %0d carries an unknown value", pulse_head);

  a_frac_known :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_frac_valid |-> !$isunknown(
      {pulse_frac_num, pulse_frac_den}
  ))
  else $error("fraction request of head %0d carries an unknown operand", pulse_div_head);

  a_stripe_active :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_stripe_valid |-> pulse_active)
  else $error("stripe on an inactive visit");

endmodule

// Slot, state, pitch and smoothing length rules of the servo frame unit, bound to rft_srv_frame
module rft_chk_srv_frame (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] pulse_head,
    input logic        pulse_active,
    input logic [15:0] pulse_now,
    input logic        pulse_stripe_valid,
    input logic [22:0] pulse_stripe_time,
    input logic        frm_close,
    input logic [ 1:0] frm_close_head,
    input logic        frm_lock,
    input logic        frm_loss,
    input logic        frm_bad,
    input logic        frm_lpos_bit,
    input logic        frm_lpos_erased,
    input logic [ 7:0] frm_state,
    input logic [ 7:0] frm_d,
    input logic [83:0] frm_pitch,
    input logic [ 1:0] head_s3,
    input logic        d_event_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NH = SRV_HEADS;
  localparam int PW = SRV_PITCH_W;
  localparam int LATENCY = 4;
  localparam logic [PW-1:0] PITCH_LIMIT = 21'h100000;

  // history of the input and the status, per cycle and per head
  logic chk_started;
  logic [1:0] chk_head_before;
  logic [LATENCY-1:0] chk_stripe_before;
  logic [1:0] chk_head_pipe[LATENCY];
  logic [1:0] chk_state_before[NH];
  logic [1:0] chk_d_before[NH];
  logic [1:0] chk_state_now[NH];
  logic [1:0] chk_d_now[NH];
  logic [22:0] chk_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_started <= 1'b0;
      chk_head_before <= '0;
      chk_stripe_before <= '0;
      for (int i = 0; i < LATENCY; i++) chk_head_pipe[i] <= '0;
      for (int h = 0; h < NH; h++) begin
        chk_state_before[h] <= '0;
        chk_d_before[h] <= '0;
      end
    end else begin
      chk_started <= 1'b1;
      chk_head_before <= pulse_head;
      chk_stripe_before <= {chk_stripe_before[LATENCY-2:0], pulse_active && pulse_stripe_valid};
      chk_head_pipe[0] <= pulse_head;
      for (int i = 1; i < LATENCY; i++) chk_head_pipe[i] <= chk_head_pipe[i-1];
      for (int h = 0; h < NH; h++) begin
        chk_state_before[h] <= frm_state[h*2+:2];
        chk_d_before[h] <= frm_d[h*2+:2];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NH; h++) begin
      chk_state_now[h] = frm_state[h*2+:2];
      chk_d_now[h] = frm_d[h*2+:2];
    end
  end

  assign chk_age = {pulse_now, 7'd0} - pulse_stripe_time;

  // input: slot order (a realign jumps only in an inactive visit), stripes
  // in the past and never in two visits of a head in a row
  a_input_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started && pulse_active |-> pulse_head == chk_head_before + 2'd1)
  else $error("pulse word of head %0d after head %0d", pulse_head, chk_head_before);

  a_stripe_in_past :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_active && pulse_stripe_valid |-> chk_age != 23'd0 && !chk_age[22])
  else $error("stripe time %h is not before the head time %h", pulse_stripe_time, pulse_now);

  a_stripe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_active && pulse_stripe_valid |-> !chk_stripe_before[LATENCY-1])
  else $error("head %0d has stripes in two visits in a row", pulse_head);

  // output word in the slot of its visit
  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started |-> frm_close_head == chk_head_pipe[LATENCY-1])
  else
    $error(
        "close word of head %0d in the slot of head %0d", frm_close_head, chk_head_pipe[LATENCY-1]
    );

  a_close_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frm_close |-> !frm_bad && !frm_loss && !frm_lpos_bit && !frm_lpos_erased)
  else $error("close fields set without a close");

  a_loss_bad :
  assert property (@(posedge clk) disable iff (!rst_n) frm_close && frm_loss |-> frm_bad && !frm_lock)
  else $error("loss of lock on a good frame or with LOCK set");

  a_bad_erased :
  assert property (@(posedge clk) disable iff (!rst_n) frm_close && frm_bad |-> frm_lpos_erased && !frm_lpos_bit)
  else $error("bad frame with a valid LPOS bit");

  // states, their transitions, pitch range and smoothing length steps
  for (genvar h = 0; h < NH; h++) begin : g_head
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) chk_state_now[h] != 2'd3)
    else $error("head %0d in state 3", h);

    a_pitch_range :
    assert property (@(posedge clk) disable iff (!rst_n) frm_pitch[h*PW+:PW] < PITCH_LIMIT)
    else $error("head %0d pitch %h out of range", h, frm_pitch[h*PW+:PW]);

    a_status_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_state_now[h] != chk_state_before[h] || chk_d_now[h] != chk_d_before[h] |->
        chk_head_pipe[LATENCY-1] == 2'(h))
    else $error("status of head %0d changed outside its slot", h);

    a_close_from_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_close && frm_close_head == 2'(h) |-> chk_state_before[h] == SRV_ST_LOCK)
    else $error("head %0d closed a frame out of LOCK", h);

    a_lock_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_state_now[h] == SRV_ST_LOCK && chk_state_before[h] != SRV_ST_LOCK |->
        chk_state_before[h] == SRV_ST_SEARCH && !(frm_close && frm_close_head == 2'(h)))
    else $error("head %0d entered LOCK from state %0d", h, chk_state_before[h]);

    a_lock_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_state_before[h] == SRV_ST_LOCK && chk_state_now[h] == SRV_ST_SEARCH |->
        frm_close && frm_close_head == 2'(h) && frm_loss)
    else $error("head %0d left LOCK without a loss", h);

    a_d_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_state_now[h] != SRV_ST_OFF && chk_state_before[h] != SRV_ST_OFF && chk_d_now[h] != chk_d_before[h] |->
        (chk_d_now[h] == chk_d_before[h] + 2'd1 || chk_d_now[h] == chk_d_before[h] - 2'd1) &&
        $past(
        d_event_s3 && head_s3 == 2'(h)
    ))
    else $error("head %0d D went from %0d to %0d", h, chk_d_before[h], chk_d_now[h]);
  end

endmodule

// Servo conditioning rules, bound to rft_srv_cond
module rft_chk_srv_cond (
    input logic        clk,
    input logic        rst_n,
    input logic        cond_realign_s1,
    input logic [ 1:0] cond_head_s4,
    input logic [ 1:0] cond_reader_s4,
    input logic [47:0] srv_thr_min,
    input logic [ 1:0] cond_head,
    input logic        cond_active,
    input logic [15:0] cond_count,
    input logic        cond_y_valid,
    input logic [11:0] cond_y,
    input logic [11:0] cond_thr,
    input logic [ 1:0] cond_d,
    input logic        cond_restart,
    input logic [47:0] cond_amp
);

  // A realign found in stage 1 reaches the output five cycles later.
  localparam int REALIGN_DELAY = 5;
  localparam int FRAME_LEN = 4;
  localparam int SETTLE_CYCLES = 8;

  logic [REALIGN_DELAY-1:0] chk_realign_line;
  logic [1:0] chk_head_before;
  logic [FRAME_LEN-1:0] chk_active_line;
  logic [15:0] chk_count_line[FRAME_LEN];
  int chk_age;
  int chk_forced;

  wire chk_settled = chk_age >= SETTLE_CYCLES;
  wire chk_realign_out = chk_realign_line[REALIGN_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_realign_line <= '0;
      chk_head_before <= '0;
      chk_active_line <= '0;
      chk_age <= 0;
      chk_forced <= 0;
      for (int i = 0; i < FRAME_LEN; i++) chk_count_line[i] <= '0;
    end else begin
      chk_realign_line  <= {chk_realign_line[REALIGN_DELAY-2:0], cond_realign_s1};
      chk_head_before   <= cond_head;
      chk_active_line   <= {chk_active_line[FRAME_LEN-2:0], cond_active};
      chk_count_line[0] <= cond_count;
      for (int i = 1; i < FRAME_LEN; i++) chk_count_line[i] <= chk_count_line[i-1];
      if (chk_age < SETTLE_CYCLES) chk_age <= chk_age + 1;
      if (chk_realign_out) chk_forced <= FRAME_LEN - 1;
      else if (chk_forced > 0) chk_forced <= chk_forced - 1;
    end
  end

  // slot rule: the head advances by one, or a realign restarts it at 0
  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> (chk_realign_out ? cond_head == 2'd0 : cond_head == chk_head_before + 2'd1))
  else $error("cond word of head %0d after head %0d", cond_head, chk_head_before);

  // The AMP_INIT written in stage 4 is that of the head that reads the entry
  // next, which is the head of stage 4 itself except in the three cycles
  // after a realign enters stage 1.
  a_init_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_settled && !cond_realign_s1 && chk_realign_line[1:0] == '0) |->
      cond_reader_s4 == cond_head_s4)
  else $error("AMP_INIT of head %0d written for head %0d", cond_reader_s4, cond_head_s4);

  // a realign forces one inactive visit on every head
  a_realign_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_realign_out || chk_forced > 0) |-> !cond_active)
  else $error("head %0d active in the visit after a realign", cond_head);

  // word fields
  a_y_needs_active :
  assert property (@(posedge clk) disable iff (!rst_n) cond_y_valid |-> cond_active)
  else $error("filtered sample on an inactive visit");

  a_restart_needs_y :
  assert property (@(posedge clk) disable iff (!rst_n) cond_restart |-> cond_y_valid)
  else $error("restart flag without a filtered sample");

  a_inactive_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cond_active |-> (cond_count == '0 && cond_y == '0 && cond_thr == '0 && cond_d == '0))
  else $error("inactive word of head %0d carries data", cond_head);

  a_thr_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_active |-> cond_thr >= srv_thr_min[cond_head*12+:12])
  else $error("threshold %0d of head %0d below THR_MIN", cond_thr, cond_head);

  // Only the run flags of the rings are reset, so every field of the word
  // must still be known in every cycle.
  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cond_head,
        cond_active,
        cond_count,
        cond_y_valid,
        cond_y,
        cond_thr,
        cond_d,
        cond_restart,
        cond_amp
      }
  ))
  else $error("cond word of head %0d carries an unknown value", cond_head);

  // the count starts at 0 and steps by one per visit of the head
  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_settled && cond_active) |->
      cond_count == (chk_active_line[FRAME_LEN-1] ? chk_count_line[FRAME_LEN-1] + 16'd1 : 16'd0))
  else $error("head %0d count %0d does not follow its last visit", cond_head, cond_count);

endmodule

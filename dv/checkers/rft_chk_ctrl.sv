// APB completer, lane and servo register buses and global status rules, bound to rft_ctrl
module rft_chk_ctrl #(
    parameter int NUM_LANES = 8,
    parameter int TRACKS_PER_LANE = 4,
    parameter int ACK_BOUND = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            17:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    ctrl_setup,
    input logic                    ctrl_write_s1,
    input logic [   NUM_LANES-1:0] ctrl_lreg_req,
    input logic [             1:0] ctrl_lreg_track,
    input logic [   NUM_LANES-1:0] lane_lreg_ack,
    input logic [NUM_LANES*32-1:0] lane_lreg_rdata,
    input logic                    ctrl_sreg_req,
    input logic                    servo_sreg_ack,
    input logic [            31:0] servo_sreg_rdata,
    input logic                    servo_irq,
    input logic                    out_overflow,
    input logic                    ctrl_global_wr,
    input logic [            11:0] ctrl_offset_s1,
    input logic [            16:0] ctrl_wdata_s1,
    input logic                    ctrl_irq_status,
    input logic                    ctrl_irq_enable,
    input logic [            15:0] ctrl_overflow_count,
    input logic                    irq
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"

  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  logic                 ctrl_busy;
  logic [NUM_LANES-1:0] chk_requested;
  logic [          3:0] chk_block;
  logic                 chk_lane_block;
  logic                 chk_no_block;
  logic                 chk_servo_block;
  logic [         31:0] chk_ack_rdata;
  logic                 chk_status_clear;
  logic                 chk_count_clear;
  logic                 chk_take;

  // A transfer held through a reset raises ctrl_setup while the block is
  // still in reset, and the release edge samples it, so the rules below count
  // a take only out of reset.
  assign chk_take = ctrl_setup && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) ctrl_busy <= 1'b0;
    else if (|ctrl_lreg_req || ctrl_sreg_req) ctrl_busy <= 1'b1;
    else if (|lane_lreg_ack || servo_sreg_ack) ctrl_busy <= 1'b0;
  end

  // completion only in an access phase, for one cycle
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // one lane request at a time, each answered once and in bounded time
  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_lreg_req));
  a_ack_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_lreg_ack));
  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ctrl_lreg_req |-> ##[1:ACK_BOUND] |lane_lreg_ack);
  a_no_req_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) |ctrl_lreg_req |-> !ctrl_busy);

  // the servo block answers a request in the next cycle, and alone
  a_servo_req_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_sreg_req |-> ctrl_lreg_req == '0 &&
                   !ctrl_busy);
  a_servo_ack_next :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_sreg_req |=> servo_sreg_ack);
  a_servo_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) servo_sreg_ack |-> $past(
      ctrl_sreg_req
  ) && lane_lreg_ack == '0);
  a_servo_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      servo_sreg_ack && !ctrl_write_s1 |=> pready && prdata == $past(
      servo_sreg_rdata
  ));
  a_servo_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_take && chk_servo_block && paddr[1:0] == 2'b00 |=> ctrl_sreg_req ##2 pready);

  // an access phase ends in bounded time, also one held through a reset
  a_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> ##[0:ACK_BOUND + 4] pready);
  a_access_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable |-> ##[0:ACK_BOUND + 4] pready);
  a_no_take_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !chk_take);
  c_held_access_taken :
  cover property (@(posedge clk) disable iff (!rst_n) chk_take && penable);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pslverr);

  // lane numbers of the block field
  assign chk_block = paddr[ADDR_BLOCK_LSB+:ADDR_BLOCK_W];
  assign chk_lane_block = chk_block < NUM_LANES;
  assign chk_servo_block = chk_block == BLOCK_SERVO;
  assign chk_no_block = !chk_lane_block && chk_block != BLOCK_GLOBAL && !chk_servo_block;

  always_ff @(posedge clk) begin
    if (!rst_n) chk_requested <= '0;
    else if (|ctrl_lreg_req) chk_requested <= ctrl_lreg_req;
  end

  always_comb begin
    chk_ack_rdata = '0;
    for (int l = 0; l < NUM_LANES; l++)
    if (lane_lreg_ack[l]) chk_ack_rdata = lane_lreg_rdata[32*l+:32];
  end

  a_no_block_unseen :
  assert property (@(posedge clk) disable iff (!rst_n) chk_take && chk_no_block |=> ctrl_lreg_req == '0);
  a_no_block_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_take && chk_no_block |-> ##2 pready && pslverr && prdata == '0);
  a_req_lane_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) |ctrl_lreg_req |-> $past(
      chk_lane_block
  ) && ctrl_lreg_req == NUM_LANES'(1) << $past(
      chk_block
  ));
  a_req_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ctrl_lreg_req |-> ctrl_lreg_track < TRACKS_PER_LANE);
  a_ack_from_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      |lane_lreg_ack |-> lane_lreg_ack == chk_requested);
  a_lane_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      |lane_lreg_ack && !ctrl_write_s1 |=> pready && prdata == $past(
      chk_ack_rdata
  ));

  c_no_block_refused :
  cover property (@(posedge clk) disable iff (!rst_n) chk_take && chk_no_block);

  // Global status and overflow count. A row discard in the cycle in which a
  // clear is applied wins, as on a track.
  assign chk_status_clear = ctrl_global_wr && ctrl_offset_s1 == R_GLB_IRQ_STATUS &&
      ctrl_wdata_s1[0];
  assign chk_count_clear = ctrl_global_wr && ctrl_offset_s1 == R_GLB_OVERFLOW_COUNT;

  a_glb_status_set :
  assert property (@(posedge clk) disable iff (!rst_n) out_overflow |=> ctrl_irq_status);
  a_glb_status_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_status_clear && !out_overflow |=> !ctrl_irq_status);
  a_glb_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_irq_status && !chk_status_clear |=> ctrl_irq_status);
  a_glb_status_stays_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_irq_status && !out_overflow |=> !ctrl_irq_status);
  a_glb_irq_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_overflow ##1 ctrl_irq_enable |=> irq);
  a_glb_irq_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_status_clear && out_overflow && ctrl_irq_status && ctrl_irq_enable |=> irq ##1 irq);
  a_glb_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_count_clear |=> ctrl_overflow_count == CNT_W'($past(
      out_overflow
  )));
  a_glb_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_count_clear && out_overflow |=> ctrl_overflow_count == ($past(
      ctrl_overflow_count
  ) == COUNT_MAX ? COUNT_MAX : $past(
      ctrl_overflow_count
  ) + 1'b1));
  a_glb_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_count_clear && !out_overflow |=> $stable(
      ctrl_overflow_count
  ));

  a_servo_irq :
  assert property (@(posedge clk) disable iff (!rst_n) servo_irq |=> irq);

  c_glb_status_meets_discard :
  cover property (@(posedge clk) disable iff (!rst_n) chk_status_clear && out_overflow);
  c_glb_count_meets_discard :
  cover property (@(posedge clk) disable iff (!rst_n) chk_count_clear && out_overflow);

endmodule

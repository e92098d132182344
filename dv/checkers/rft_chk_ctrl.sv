// APB completer and lane register bus rules, bound to rft_ctrl
module rft_chk_ctrl #(
    parameter int NUM_LANES = 8,
    parameter int ACK_BOUND = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pready,
    input logic                 pslverr,
    input logic [NUM_LANES-1:0] ctrl_lreg_req,
    input logic [NUM_LANES-1:0] lane_lreg_ack
);

  logic ctrl_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) ctrl_busy <= 1'b0;
    else if (|ctrl_lreg_req) ctrl_busy <= 1'b1;
    else if (|lane_lreg_ack) ctrl_busy <= 1'b0;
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

  // an access phase ends in bounded time
  a_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> ##[0:ACK_BOUND + 4] pready);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pslverr);

endmodule

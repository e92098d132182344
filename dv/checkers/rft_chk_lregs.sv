// Unit register bus rules, bound to rft_lregs
module rft_chk_lregs #(
    parameter int ACK_BOUND = 64
) (
    input logic clk,
    input logic rst_n,
    input logic lreg_req,
    input logic lreg_ack,
    input logic lregs_ureg_req,
    input logic eq_reg_ack,
    input logic sova_reg_ack
);

  logic lregs_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) lregs_busy <= 1'b0;
    else if (lreg_req) lregs_busy <= 1'b1;
    else if (lreg_ack) lregs_busy <= 1'b0;
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_req |-> !lregs_busy);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_ack |-> lregs_busy);
  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_req |-> ##[1:ACK_BOUND] lreg_ack);
  a_unit_ack_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(eq_reg_ack && sova_reg_ack));
  a_ureg_within_request :
  assert property (@(posedge clk) disable iff (!rst_n) lregs_ureg_req |-> lregs_busy);

endmodule

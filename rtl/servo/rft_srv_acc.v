// The six frame sums after one stripe, each adding or subtracting the
// stripe time. D1 and D2 take only even weights and are kept halved, and L
// is kept halved with the parity of S8 as its lowest bit, so only L takes
// twice the stripe time.
module rft_srv_acc (
    acc_in,
    acc_used,
    acc_negative,
    acc_double,
    acc_time,
    acc_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = SRV_ACC_W;
  localparam integer HAW = AW - 1;
  localparam integer NUM_ACC = 6;

  // sums in the packed vector, as kept in the frame word
  localparam integer ACC_N1 = 0;
  localparam integer ACC_D1 = 1;
  localparam integer ACC_N2 = 2;
  localparam integer ACC_D2 = 3;
  localparam integer ACC_L = 4;
  localparam integer ACC_S8 = 5;
  localparam integer P_N1 = 0;
  localparam integer P_D1 = P_N1 + AW;
  localparam integer P_N2 = P_D1 + HAW;
  localparam integer P_D2 = P_N2 + AW;
  localparam integer P_L = P_D2 + HAW;
  localparam integer P_S8 = P_L + HAW;
  localparam integer SUMS_W = P_S8 + AW;

  input wire [SUMS_W-1:0] acc_in;
  input wire [NUM_ACC-1:0] acc_used;
  input wire [NUM_ACC-1:0] acc_negative;
  input wire acc_double;
  input wire [AW-1:0] acc_time;
  output wire [SUMS_W-1:0] acc_out;

  // One sum plus or minus a term, with one adder, or unchanged. In SEARCH
  // the history passes here, and an unused sum is taken as it is, not plus
  // zero, so that a history entry not yet written does not spread.
  function [AW-1:0] step;
    input [AW-1:0] sum;
    input [AW-1:0] term;
    input used;
    input negative;
    begin
      step = sum;
      if (used) step = sum + (term ^ {AW{negative}}) + {{(AW - 1) {1'b0}}, negative};
    end
  endfunction

  // A halved sum with twice the stripe time, which adds the stripe time
  function [HAW-1:0] step_half;
    input [HAW-1:0] sum;
    input [HAW-1:0] term;
    input used;
    input negative;
    begin
      step_half = sum;
      if (used) step_half = sum + (term ^ {HAW{negative}}) + {{(HAW - 1) {1'b0}}, negative};
    end
  endfunction

  // L with its lowest bit
  wire [AW-1:0] lpos_in = {acc_in[P_L+:HAW], acc_in[P_S8]};
  wire [AW-1:0] lpos_term = acc_double ? {acc_time[AW-2:0], 1'b0} : acc_time;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] lpos_out = step(lpos_in, lpos_term, acc_used[ACC_L], acc_negative[ACC_L]);
  /* verilator lint_on UNUSEDSIGNAL */

  assign acc_out[P_N1+:AW] = step(
      acc_in[P_N1+:AW], acc_time, acc_used[ACC_N1], acc_negative[ACC_N1]
  );
  assign acc_out[P_D1+:HAW] = step_half(
      acc_in[P_D1+:HAW], acc_time[HAW-1:0], acc_used[ACC_D1], acc_negative[ACC_D1]
  );
  assign acc_out[P_N2+:AW] = step(
      acc_in[P_N2+:AW], acc_time, acc_used[ACC_N2], acc_negative[ACC_N2]
  );
  assign acc_out[P_D2+:HAW] = step_half(
      acc_in[P_D2+:HAW], acc_time[HAW-1:0], acc_used[ACC_D2], acc_negative[ACC_D2]
  );
  assign acc_out[P_L+:HAW] = lpos_out[AW-1:1];
  assign acc_out[P_S8+:AW] = step(
      acc_in[P_S8+:AW], acc_time, acc_used[ACC_S8], acc_negative[ACC_S8]
  );

endmodule

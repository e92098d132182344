// The six frame sums after one stripe: each adds or subtracts the stripe
// time, or twice it, as its weight code says.
module rft_srv_acc (
    acc_in,
    acc_codes,
    acc_time,
    acc_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = SRV_ACC_W;
  localparam integer NUM_ACC = 6;
  localparam integer SUMS_W = NUM_ACC * AW;

  // weight code {used, negative, double}
  localparam integer WT_W = 3;

  input wire [SUMS_W-1:0] acc_in;
  input wire [NUM_ACC*WT_W-1:0] acc_codes;
  input wire [AW-1:0] acc_time;
  output reg [SUMS_W-1:0] acc_out;

  reg [WT_W-1:0] code;
  reg [AW-1:0] term;
  reg [AW-1:0] sum;
  integer k;

  always @* begin
    for (k = 0; k < NUM_ACC; k = k + 1) begin
      code = acc_codes[k*WT_W+:WT_W];
      term = code[0] ? {acc_time[AW-2:0], 1'b0} : acc_time;
      sum  = acc_in[k*AW+:AW];
      if (code[2]) begin
        if (code[1]) sum = sum - term;
        else sum = sum + term;
      end
      acc_out[k*AW+:AW] = sum;
    end
  end

endmodule

// Frame sums of stage 3: the stripe's kind and number, found in stage 1,
// go with the visit to stage 3, where their weights add the stripe time
// into the sums.
module rft_srv_sums (
    clk,
    rst_n,
    sums_enable,
    sums_kind,
    sums_number,
    sums_reverse,
    sums_in,
    sums_time,
    sums_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = SRV_ACC_W;
  localparam integer NUM_ACC = 6;
  localparam integer SUMS_W = 3 * AW + 3 * (AW - 1);
  localparam integer SIZE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire sums_enable;
  input wire [1:0] sums_kind;
  input wire [SIZE_W-1:0] sums_number;
  input wire sums_reverse;
  input wire [SUMS_W-1:0] sums_in;
  input wire [AW-1:0] sums_time;
  output wire [SUMS_W-1:0] sums_out;

  reg enable_s2;
  reg [1:0] kind_s2;
  reg [SIZE_W-1:0] number_s2;
  reg reverse_s2;
  reg enable_s3;
  reg [1:0] kind_s3;
  reg [SIZE_W-1:0] number_s3;
  reg reverse_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_s2 <= 1'b0;
      kind_s2 <= 2'd0;
      number_s2 <= {SIZE_W{1'b0}};
      reverse_s2 <= 1'b0;
      enable_s3 <= 1'b0;
      kind_s3 <= 2'd0;
      number_s3 <= {SIZE_W{1'b0}};
      reverse_s3 <= 1'b0;
    end else begin
      enable_s2 <= sums_enable;
      kind_s2 <= sums_kind;
      number_s2 <= sums_number;
      reverse_s2 <= sums_reverse;
      enable_s3 <= enable_s2;
      kind_s3 <= kind_s2;
      number_s3 <= number_s2;
      reverse_s3 <= reverse_s2;
    end
  end

  wire [NUM_ACC-1:0] used;
  wire [NUM_ACC-1:0] negative;
  wire double;

  rft_srv_weights u_weights (
      .wt_enable(enable_s3),
      .wt_kind(kind_s3),
      .wt_number(number_s3),
      .wt_reverse(reverse_s3),
      .wt_used(used),
      .wt_negative(negative),
      .wt_double(double)
  );

  rft_srv_acc u_acc (
      .acc_in(sums_in),
      .acc_used(used),
      .acc_negative(negative),
      .acc_double(double),
      .acc_time(sums_time),
      .acc_out(sums_out)
  );

endmodule

// Weights of one stripe in the six frame sums, from its burst kind in forward
// naming and its stripe number. A head in reverse adds the negated stripe
// time, so its weights come out with the sign turned. Only L has weights of
// both sizes, so only its size is given.
module rft_srv_weights (
    wt_enable,
    wt_kind,
    wt_number,
    wt_reverse,
    wt_used,
    wt_negative,
    wt_double
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_ACC = 6;
  localparam integer NUMBER_W = 3;

  // sum order in the packed vector
  localparam integer ACC_N1 = 0;
  localparam integer ACC_D1 = 1;
  localparam integer ACC_N2 = 2;
  localparam integer ACC_D2 = 3;
  localparam integer ACC_L = 4;
  localparam integer ACC_S8 = 5;

  // weight code {used, negative, double}
  localparam integer WT_W = 3;
  localparam [WT_W-1:0] WT_ZERO = 3'b000;
  localparam [WT_W-1:0] WT_PLUS1 = 3'b100;
  localparam [WT_W-1:0] WT_MINUS1 = 3'b110;
  localparam [WT_W-1:0] WT_PLUS2 = 3'b101;
  localparam [WT_W-1:0] WT_MINUS2 = 3'b111;

  localparam [1:0] KIND_A = 2'd0;
  localparam [1:0] KIND_B = 2'd1;
  localparam [1:0] KIND_C = 2'd2;
  localparam [1:0] KIND_D = 2'd3;

  input wire wt_enable;
  input wire [1:0] wt_kind;
  input wire [NUMBER_W-1:0] wt_number;
  input wire wt_reverse;
  output reg [NUM_ACC-1:0] wt_used;
  output reg [NUM_ACC-1:0] wt_negative;
  output wire wt_double;

  reg [NUM_ACC*WT_W-1:0] weights;
  integer k;

  // weight table
  always @* begin
    weights = {NUM_ACC{WT_ZERO}};
    case ({
      wt_kind, wt_number
    })
      {
        KIND_A, 3'd1
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_MINUS1;
        weights[ACC_D1*WT_W+:WT_W] = WT_MINUS2;
        weights[ACC_L*WT_W+:WT_W]  = WT_PLUS1;
        weights[ACC_S8*WT_W+:WT_W] = WT_MINUS1;
      end
      {
        KIND_A, 3'd2
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_MINUS1;
        weights[ACC_L*WT_W+:WT_W]  = WT_MINUS2;
      end
      {
        KIND_A, 3'd3
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_MINUS1;
        weights[ACC_D1*WT_W+:WT_W] = WT_MINUS2;
      end
      {
        KIND_A, 3'd4
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_MINUS1;
        weights[ACC_L*WT_W+:WT_W]  = WT_PLUS2;
      end
      {
        KIND_A, 3'd5
      } : begin
        weights[ACC_L*WT_W+:WT_W]  = WT_MINUS1;
        weights[ACC_S8*WT_W+:WT_W] = WT_PLUS1;
      end
      {
        KIND_B, 3'd1
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_PLUS1;
        weights[ACC_D2*WT_W+:WT_W] = WT_MINUS2;
        weights[ACC_L*WT_W+:WT_W]  = WT_PLUS1;
        weights[ACC_S8*WT_W+:WT_W] = WT_MINUS1;
      end
      {
        KIND_B, 3'd2
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_PLUS1;
        weights[ACC_L*WT_W+:WT_W]  = WT_MINUS2;
      end
      {
        KIND_B, 3'd3
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_PLUS1;
        weights[ACC_D2*WT_W+:WT_W] = WT_MINUS2;
      end
      {
        KIND_B, 3'd4
      } : begin
        weights[ACC_N1*WT_W+:WT_W] = WT_PLUS1;
        weights[ACC_L*WT_W+:WT_W]  = WT_PLUS2;
      end
      {
        KIND_B, 3'd5
      } : begin
        weights[ACC_L*WT_W+:WT_W]  = WT_MINUS1;
        weights[ACC_S8*WT_W+:WT_W] = WT_PLUS1;
      end
      {
        KIND_C, 3'd1
      }, {
        KIND_C, 3'd3
      } : begin
        weights[ACC_D1*WT_W+:WT_W] = WT_PLUS2;
        weights[ACC_N2*WT_W+:WT_W] = WT_MINUS1;
      end
      {
        KIND_C, 3'd2
      }, {
        KIND_C, 3'd4
      } : begin
        weights[ACC_N2*WT_W+:WT_W] = WT_MINUS1;
      end
      {
        KIND_D, 3'd1
      }, {
        KIND_D, 3'd3
      } : begin
        weights[ACC_N2*WT_W+:WT_W] = WT_PLUS1;
        weights[ACC_D2*WT_W+:WT_W] = WT_PLUS2;
      end
      {
        KIND_D, 3'd2
      }, {
        KIND_D, 3'd4
      } : begin
        weights[ACC_N2*WT_W+:WT_W] = WT_PLUS1;
      end
      default: weights = {NUM_ACC{WT_ZERO}};
    endcase
    if (!wt_enable) weights = {NUM_ACC{WT_ZERO}};
  end

  // sign turned in reverse
  always @* begin
    for (k = 0; k < NUM_ACC; k = k + 1) begin
      wt_used[k] = weights[k*WT_W+2];
      wt_negative[k] = weights[k*WT_W+1] ^ wt_reverse;
    end
  end

  assign wt_double = weights[ACC_L*WT_W];

endmodule

// Reciprocal table of the zero-gain start, written by
// dv/units/itr/gen_pqual_recip.py: round(95846 / (32 + f)).
module rft_pqual_recip (
    recip_index,
    recip_value
);

  localparam integer INDEX_W = 5;
  localparam integer RECIP_W = 12;

  input wire [INDEX_W-1:0] recip_index;
  output reg [RECIP_W-1:0] recip_value;

  always @* begin
    case (recip_index)
      5'd0: recip_value = 12'd2995;
      5'd1: recip_value = 12'd2904;
      5'd2: recip_value = 12'd2819;
      5'd3: recip_value = 12'd2738;
      5'd4: recip_value = 12'd2662;
      5'd5: recip_value = 12'd2590;
      5'd6: recip_value = 12'd2522;
      5'd7: recip_value = 12'd2458;
      5'd8: recip_value = 12'd2396;
      5'd9: recip_value = 12'd2338;
      5'd10: recip_value = 12'd2282;
      5'd11: recip_value = 12'd2229;
      5'd12: recip_value = 12'd2178;
      5'd13: recip_value = 12'd2130;
      5'd14: recip_value = 12'd2084;
      5'd15: recip_value = 12'd2039;
      5'd16: recip_value = 12'd1997;
      5'd17: recip_value = 12'd1956;
      5'd18: recip_value = 12'd1917;
      5'd19: recip_value = 12'd1879;
      5'd20: recip_value = 12'd1843;
      5'd21: recip_value = 12'd1808;
      5'd22: recip_value = 12'd1775;
      5'd23: recip_value = 12'd1743;
      5'd24: recip_value = 12'd1712;
      5'd25: recip_value = 12'd1682;
      5'd26: recip_value = 12'd1653;
      5'd27: recip_value = 12'd1625;
      5'd28: recip_value = 12'd1597;
      5'd29: recip_value = 12'd1571;
      5'd30: recip_value = 12'd1546;
      default: recip_value = 12'd1521;
    endcase
  end

endmodule

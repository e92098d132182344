// Constant tables of the statistics solver, written by rft_stat_tables.py
module rft_stat_tables (
    recip_index,
    ln_exp,
    ln_mant,
    tbl_recip,
    tbl_ln_exp,
    tbl_ln_mant,
    tbl_weight_mant
);

  localparam integer RECIP_IDX_W = 7;
  localparam integer RECIP_W = 8;
  localparam integer EXP_W = 5;
  localparam integer MANT_W = 5;
  localparam integer LN_EXP_W = 12;
  localparam integer LN_MANT_W = 7;
  localparam integer WMANT_W = 4;

  input wire [RECIP_IDX_W-1:0] recip_index;
  input wire [EXP_W-1:0] ln_exp;
  input wire [MANT_W-1:0] ln_mant;
  output reg [RECIP_W-1:0] tbl_recip;
  output reg [LN_EXP_W-1:0] tbl_ln_exp;
  output reg [LN_MANT_W-1:0] tbl_ln_mant;
  output reg [WMANT_W-1:0] tbl_weight_mant;

  always @* begin
    case (recip_index)
      7'd0: tbl_recip = 8'd255;
      7'd1: tbl_recip = 8'd253;
      7'd2: tbl_recip = 8'd251;
      7'd3: tbl_recip = 8'd249;
      7'd4: tbl_recip = 8'd247;
      7'd5: tbl_recip = 8'd245;
      7'd6: tbl_recip = 8'd244;
      7'd7: tbl_recip = 8'd242;
      7'd8: tbl_recip = 8'd240;
      7'd9: tbl_recip = 8'd238;
      7'd10: tbl_recip = 8'd237;
      7'd11: tbl_recip = 8'd235;
      7'd12: tbl_recip = 8'd233;
      7'd13: tbl_recip = 8'd232;
      7'd14: tbl_recip = 8'd230;
      7'd15: tbl_recip = 8'd228;
      7'd16: tbl_recip = 8'd227;
      7'd17: tbl_recip = 8'd225;
      7'd18: tbl_recip = 8'd224;
      7'd19: tbl_recip = 8'd222;
      7'd20: tbl_recip = 8'd221;
      7'd21: tbl_recip = 8'd219;
      7'd22: tbl_recip = 8'd218;
      7'd23: tbl_recip = 8'd216;
      7'd24: tbl_recip = 8'd215;
      7'd25: tbl_recip = 8'd213;
      7'd26: tbl_recip = 8'd212;
      7'd27: tbl_recip = 8'd211;
      7'd28: tbl_recip = 8'd209;
      7'd29: tbl_recip = 8'd208;
      7'd30: tbl_recip = 8'd207;
      7'd31: tbl_recip = 8'd205;
      7'd32: tbl_recip = 8'd204;
      7'd33: tbl_recip = 8'd203;
      7'd34: tbl_recip = 8'd202;
      7'd35: tbl_recip = 8'd200;
      7'd36: tbl_recip = 8'd199;
      7'd37: tbl_recip = 8'd198;
      7'd38: tbl_recip = 8'd197;
      7'd39: tbl_recip = 8'd196;
      7'd40: tbl_recip = 8'd194;
      7'd41: tbl_recip = 8'd193;
      7'd42: tbl_recip = 8'd192;
      7'd43: tbl_recip = 8'd191;
      7'd44: tbl_recip = 8'd190;
      7'd45: tbl_recip = 8'd189;
      7'd46: tbl_recip = 8'd188;
      7'd47: tbl_recip = 8'd187;
      7'd48: tbl_recip = 8'd186;
      7'd49: tbl_recip = 8'd185;
      7'd50: tbl_recip = 8'd184;
      7'd51: tbl_recip = 8'd183;
      7'd52: tbl_recip = 8'd182;
      7'd53: tbl_recip = 8'd181;
      7'd54: tbl_recip = 8'd180;
      7'd55: tbl_recip = 8'd179;
      7'd56: tbl_recip = 8'd178;
      7'd57: tbl_recip = 8'd177;
      7'd58: tbl_recip = 8'd176;
      7'd59: tbl_recip = 8'd175;
      7'd60: tbl_recip = 8'd174;
      7'd61: tbl_recip = 8'd173;
      7'd62: tbl_recip = 8'd172;
      7'd63: tbl_recip = 8'd171;
      7'd64: tbl_recip = 8'd170;
      7'd65: tbl_recip = 8'd169;
      7'd66: tbl_recip = 8'd168;
      7'd67: tbl_recip = 8'd168;
      7'd68: tbl_recip = 8'd167;
      7'd69: tbl_recip = 8'd166;
      7'd70: tbl_recip = 8'd165;
      7'd71: tbl_recip = 8'd164;
      7'd72: tbl_recip = 8'd163;
      7'd73: tbl_recip = 8'd163;
      7'd74: tbl_recip = 8'd162;
      7'd75: tbl_recip = 8'd161;
      7'd76: tbl_recip = 8'd160;
      7'd77: tbl_recip = 8'd159;
      7'd78: tbl_recip = 8'd159;
      7'd79: tbl_recip = 8'd158;
      7'd80: tbl_recip = 8'd157;
      7'd81: tbl_recip = 8'd156;
      7'd82: tbl_recip = 8'd156;
      7'd83: tbl_recip = 8'd155;
      7'd84: tbl_recip = 8'd154;
      7'd85: tbl_recip = 8'd153;
      7'd86: tbl_recip = 8'd153;
      7'd87: tbl_recip = 8'd152;
      7'd88: tbl_recip = 8'd151;
      7'd89: tbl_recip = 8'd151;
      7'd90: tbl_recip = 8'd150;
      7'd91: tbl_recip = 8'd149;
      7'd92: tbl_recip = 8'd149;
      7'd93: tbl_recip = 8'd148;
      7'd94: tbl_recip = 8'd147;
      7'd95: tbl_recip = 8'd147;
      7'd96: tbl_recip = 8'd146;
      7'd97: tbl_recip = 8'd145;
      7'd98: tbl_recip = 8'd145;
      7'd99: tbl_recip = 8'd144;
      7'd100: tbl_recip = 8'd143;
      7'd101: tbl_recip = 8'd143;
      7'd102: tbl_recip = 8'd142;
      7'd103: tbl_recip = 8'd142;
      7'd104: tbl_recip = 8'd141;
      7'd105: tbl_recip = 8'd140;
      7'd106: tbl_recip = 8'd140;
      7'd107: tbl_recip = 8'd139;
      7'd108: tbl_recip = 8'd139;
      7'd109: tbl_recip = 8'd138;
      7'd110: tbl_recip = 8'd137;
      7'd111: tbl_recip = 8'd137;
      7'd112: tbl_recip = 8'd136;
      7'd113: tbl_recip = 8'd136;
      7'd114: tbl_recip = 8'd135;
      7'd115: tbl_recip = 8'd135;
      7'd116: tbl_recip = 8'd134;
      7'd117: tbl_recip = 8'd133;
      7'd118: tbl_recip = 8'd133;
      7'd119: tbl_recip = 8'd132;
      7'd120: tbl_recip = 8'd132;
      7'd121: tbl_recip = 8'd131;
      7'd122: tbl_recip = 8'd131;
      7'd123: tbl_recip = 8'd130;
      7'd124: tbl_recip = 8'd130;
      7'd125: tbl_recip = 8'd129;
      7'd126: tbl_recip = 8'd129;
      7'd127: tbl_recip = 8'd128;
      default: tbl_recip = 8'd0;
    endcase
  end

  always @* begin
    case (ln_exp)
      5'd0: tbl_ln_exp = 12'd0;
      5'd1: tbl_ln_exp = 12'd89;
      5'd2: tbl_ln_exp = 12'd177;
      5'd3: tbl_ln_exp = 12'd266;
      5'd4: tbl_ln_exp = 12'd355;
      5'd5: tbl_ln_exp = 12'd444;
      5'd6: tbl_ln_exp = 12'd532;
      5'd7: tbl_ln_exp = 12'd621;
      5'd8: tbl_ln_exp = 12'd710;
      5'd9: tbl_ln_exp = 12'd799;
      5'd10: tbl_ln_exp = 12'd887;
      5'd11: tbl_ln_exp = 12'd976;
      5'd12: tbl_ln_exp = 12'd1065;
      5'd13: tbl_ln_exp = 12'd1153;
      5'd14: tbl_ln_exp = 12'd1242;
      5'd15: tbl_ln_exp = 12'd1331;
      5'd16: tbl_ln_exp = 12'd1420;
      5'd17: tbl_ln_exp = 12'd1508;
      5'd18: tbl_ln_exp = 12'd1597;
      5'd19: tbl_ln_exp = 12'd1686;
      5'd20: tbl_ln_exp = 12'd1774;
      5'd21: tbl_ln_exp = 12'd1863;
      5'd22: tbl_ln_exp = 12'd1952;
      5'd23: tbl_ln_exp = 12'd2041;
      5'd24: tbl_ln_exp = 12'd2129;
      default: tbl_ln_exp = 12'd0;
    endcase
  end

  always @* begin
    case (ln_mant)
      5'd0: tbl_ln_mant = 7'd2;
      5'd1: tbl_ln_mant = 7'd6;
      5'd2: tbl_ln_mant = 7'd10;
      5'd3: tbl_ln_mant = 7'd13;
      5'd4: tbl_ln_mant = 7'd17;
      5'd5: tbl_ln_mant = 7'd20;
      5'd6: tbl_ln_mant = 7'd24;
      5'd7: tbl_ln_mant = 7'd27;
      5'd8: tbl_ln_mant = 7'd30;
      5'd9: tbl_ln_mant = 7'd33;
      5'd10: tbl_ln_mant = 7'd36;
      5'd11: tbl_ln_mant = 7'd39;
      5'd12: tbl_ln_mant = 7'd42;
      5'd13: tbl_ln_mant = 7'd45;
      5'd14: tbl_ln_mant = 7'd48;
      5'd15: tbl_ln_mant = 7'd51;
      5'd16: tbl_ln_mant = 7'd53;
      5'd17: tbl_ln_mant = 7'd56;
      5'd18: tbl_ln_mant = 7'd58;
      5'd19: tbl_ln_mant = 7'd61;
      5'd20: tbl_ln_mant = 7'd63;
      5'd21: tbl_ln_mant = 7'd66;
      5'd22: tbl_ln_mant = 7'd68;
      5'd23: tbl_ln_mant = 7'd70;
      5'd24: tbl_ln_mant = 7'd73;
      5'd25: tbl_ln_mant = 7'd75;
      5'd26: tbl_ln_mant = 7'd77;
      5'd27: tbl_ln_mant = 7'd79;
      5'd28: tbl_ln_mant = 7'd82;
      5'd29: tbl_ln_mant = 7'd84;
      5'd30: tbl_ln_mant = 7'd86;
      5'd31: tbl_ln_mant = 7'd88;
      default: tbl_ln_mant = 7'd0;
    endcase
  end

  always @* begin
    case (ln_mant)
      5'd0: tbl_weight_mant = 4'd15;
      5'd1: tbl_weight_mant = 4'd15;
      5'd2: tbl_weight_mant = 4'd15;
      5'd3: tbl_weight_mant = 4'd14;
      5'd4: tbl_weight_mant = 4'd14;
      5'd5: tbl_weight_mant = 4'd14;
      5'd6: tbl_weight_mant = 4'd13;
      5'd7: tbl_weight_mant = 4'd13;
      5'd8: tbl_weight_mant = 4'd13;
      5'd9: tbl_weight_mant = 4'd12;
      5'd10: tbl_weight_mant = 4'd12;
      5'd11: tbl_weight_mant = 4'd12;
      5'd12: tbl_weight_mant = 4'd12;
      5'd13: tbl_weight_mant = 4'd11;
      5'd14: tbl_weight_mant = 4'd11;
      5'd15: tbl_weight_mant = 4'd11;
      5'd16: tbl_weight_mant = 4'd11;
      5'd17: tbl_weight_mant = 4'd10;
      5'd18: tbl_weight_mant = 4'd10;
      5'd19: tbl_weight_mant = 4'd10;
      5'd20: tbl_weight_mant = 4'd10;
      5'd21: tbl_weight_mant = 4'd10;
      5'd22: tbl_weight_mant = 4'd9;
      5'd23: tbl_weight_mant = 4'd9;
      5'd24: tbl_weight_mant = 4'd9;
      5'd25: tbl_weight_mant = 4'd9;
      5'd26: tbl_weight_mant = 4'd9;
      5'd27: tbl_weight_mant = 4'd9;
      5'd28: tbl_weight_mant = 4'd8;
      5'd29: tbl_weight_mant = 4'd8;
      5'd30: tbl_weight_mant = 4'd8;
      5'd31: tbl_weight_mant = 4'd8;
      default: tbl_weight_mant = 4'd0;
    endcase
  end

endmodule

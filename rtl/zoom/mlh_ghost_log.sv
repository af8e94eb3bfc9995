// =============================================================================
// mlh_ghost_log.sv : photon estimate tables, written by gen_ghost_log.py
// =============================================================================

module mlh_ghost_log (
    input  logic [3:0]  i_exp,
    input  logic [6:0]  i_mant,
    output logic [11:0] o_exp_term,
    output logic [11:0] o_mant_term
);

  always_comb begin
    case (i_exp)
      4'd0:   o_exp_term = 12'd0;
      4'd1:   o_exp_term = 12'd177;
      4'd2:   o_exp_term = 12'd355;
      4'd3:   o_exp_term = 12'd532;
      4'd4:   o_exp_term = 12'd710;
      4'd5:   o_exp_term = 12'd887;
      4'd6:   o_exp_term = 12'd1065;
      4'd7:   o_exp_term = 12'd1242;
      4'd8:   o_exp_term = 12'd1420;
      4'd9:   o_exp_term = 12'd1597;
      4'd10:  o_exp_term = 12'd1774;
      4'd11:  o_exp_term = 12'd1952;
      4'd12:  o_exp_term = 12'd2129;
      4'd13:  o_exp_term = 12'd2307;
      4'd14:  o_exp_term = 12'd2484;
      4'd15:  o_exp_term = 12'd2662;
    endcase
  end

  always_comb begin
    case (i_mant)
      7'd0:   o_mant_term = 12'd176;
      7'd1:   o_mant_term = 12'd174;
      7'd2:   o_mant_term = 12'd172;
      7'd3:   o_mant_term = 12'd171;
      7'd4:   o_mant_term = 12'd169;
      7'd5:   o_mant_term = 12'd167;
      7'd6:   o_mant_term = 12'd165;
      7'd7:   o_mant_term = 12'd163;
      7'd8:   o_mant_term = 12'd161;
      7'd9:   o_mant_term = 12'd159;
      7'd10:  o_mant_term = 12'd157;
      7'd11:  o_mant_term = 12'd155;
      7'd12:  o_mant_term = 12'd154;
      7'd13:  o_mant_term = 12'd152;
      7'd14:  o_mant_term = 12'd150;
      7'd15:  o_mant_term = 12'd148;
      7'd16:  o_mant_term = 12'd146;
      7'd17:  o_mant_term = 12'd145;
      7'd18:  o_mant_term = 12'd143;
      7'd19:  o_mant_term = 12'd141;
      7'd20:  o_mant_term = 12'd139;
      7'd21:  o_mant_term = 12'd138;
      7'd22:  o_mant_term = 12'd136;
      7'd23:  o_mant_term = 12'd134;
      7'd24:  o_mant_term = 12'd133;
      7'd25:  o_mant_term = 12'd131;
      7'd26:  o_mant_term = 12'd129;
      7'd27:  o_mant_term = 12'd128;
      7'd28:  o_mant_term = 12'd126;
      7'd29:  o_mant_term = 12'd124;
      7'd30:  o_mant_term = 12'd123;
      7'd31:  o_mant_term = 12'd121;
      7'd32:  o_mant_term = 12'd120;
      7'd33:  o_mant_term = 12'd118;
      7'd34:  o_mant_term = 12'd116;
      7'd35:  o_mant_term = 12'd115;
      7'd36:  o_mant_term = 12'd113;
      7'd37:  o_mant_term = 12'd112;
      7'd38:  o_mant_term = 12'd110;
      7'd39:  o_mant_term = 12'd109;
      7'd40:  o_mant_term = 12'd107;
      7'd41:  o_mant_term = 12'd106;
      7'd42:  o_mant_term = 12'd104;
      7'd43:  o_mant_term = 12'd103;
      7'd44:  o_mant_term = 12'd101;
      7'd45:  o_mant_term = 12'd100;
      7'd46:  o_mant_term = 12'd98;
      7'd47:  o_mant_term = 12'd97;
      7'd48:  o_mant_term = 12'd95;
      7'd49:  o_mant_term = 12'd94;
      7'd50:  o_mant_term = 12'd92;
      7'd51:  o_mant_term = 12'd91;
      7'd52:  o_mant_term = 12'd89;
      7'd53:  o_mant_term = 12'd88;
      7'd54:  o_mant_term = 12'd87;
      7'd55:  o_mant_term = 12'd85;
      7'd56:  o_mant_term = 12'd84;
      7'd57:  o_mant_term = 12'd82;
      7'd58:  o_mant_term = 12'd81;
      7'd59:  o_mant_term = 12'd80;
      7'd60:  o_mant_term = 12'd78;
      7'd61:  o_mant_term = 12'd77;
      7'd62:  o_mant_term = 12'd76;
      7'd63:  o_mant_term = 12'd74;
      7'd64:  o_mant_term = 12'd73;
      7'd65:  o_mant_term = 12'd72;
      7'd66:  o_mant_term = 12'd70;
      7'd67:  o_mant_term = 12'd69;
      7'd68:  o_mant_term = 12'd68;
      7'd69:  o_mant_term = 12'd66;
      7'd70:  o_mant_term = 12'd65;
      7'd71:  o_mant_term = 12'd64;
      7'd72:  o_mant_term = 12'd63;
      7'd73:  o_mant_term = 12'd61;
      7'd74:  o_mant_term = 12'd60;
      7'd75:  o_mant_term = 12'd59;
      7'd76:  o_mant_term = 12'd58;
      7'd77:  o_mant_term = 12'd56;
      7'd78:  o_mant_term = 12'd55;
      7'd79:  o_mant_term = 12'd54;
      7'd80:  o_mant_term = 12'd53;
      7'd81:  o_mant_term = 12'd51;
      7'd82:  o_mant_term = 12'd50;
      7'd83:  o_mant_term = 12'd49;
      7'd84:  o_mant_term = 12'd48;
      7'd85:  o_mant_term = 12'd46;
      7'd86:  o_mant_term = 12'd45;
      7'd87:  o_mant_term = 12'd44;
      7'd88:  o_mant_term = 12'd43;
      7'd89:  o_mant_term = 12'd42;
      7'd90:  o_mant_term = 12'd41;
      7'd91:  o_mant_term = 12'd39;
      7'd92:  o_mant_term = 12'd38;
      7'd93:  o_mant_term = 12'd37;
      7'd94:  o_mant_term = 12'd36;
      7'd95:  o_mant_term = 12'd35;
      7'd96:  o_mant_term = 12'd34;
      7'd97:  o_mant_term = 12'd32;
      7'd98:  o_mant_term = 12'd31;
      7'd99:  o_mant_term = 12'd30;
      7'd100: o_mant_term = 12'd29;
      7'd101: o_mant_term = 12'd28;
      7'd102: o_mant_term = 12'd27;
      7'd103: o_mant_term = 12'd26;
      7'd104: o_mant_term = 12'd25;
      7'd105: o_mant_term = 12'd24;
      7'd106: o_mant_term = 12'd22;
      7'd107: o_mant_term = 12'd21;
      7'd108: o_mant_term = 12'd20;
      7'd109: o_mant_term = 12'd19;
      7'd110: o_mant_term = 12'd18;
      7'd111: o_mant_term = 12'd17;
      7'd112: o_mant_term = 12'd16;
      7'd113: o_mant_term = 12'd15;
      7'd114: o_mant_term = 12'd14;
      7'd115: o_mant_term = 12'd13;
      7'd116: o_mant_term = 12'd12;
      7'd117: o_mant_term = 12'd11;
      7'd118: o_mant_term = 12'd10;
      7'd119: o_mant_term = 12'd9;
      7'd120: o_mant_term = 12'd8;
      7'd121: o_mant_term = 12'd7;
      7'd122: o_mant_term = 12'd6;
      7'd123: o_mant_term = 12'd5;
      7'd124: o_mant_term = 12'd4;
      7'd125: o_mant_term = 12'd3;
      7'd126: o_mant_term = 12'd2;
      7'd127: o_mant_term = 12'd1;
    endcase
  end

endmodule

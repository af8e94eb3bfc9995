// =============================================================================
// mlh_recip_seed.sv : reciprocal seed table, written by gen_recip_seed.py
// =============================================================================

module mlh_recip_seed (
    input  logic [5:0] i_index,
    output logic [9:0] o_seed
);

  always_comb begin
    case (i_index)
      6'd0:  o_seed = 10'd1016;
      6'd1:  o_seed = 10'd1001;
      6'd2:  o_seed = 10'd986;
      6'd3:  o_seed = 10'd971;
      6'd4:  o_seed = 10'd957;
      6'd5:  o_seed = 10'd943;
      6'd6:  o_seed = 10'd930;
      6'd7:  o_seed = 10'd917;
      6'd8:  o_seed = 10'd904;
      6'd9:  o_seed = 10'd892;
      6'd10: o_seed = 10'd880;
      6'd11: o_seed = 10'd868;
      6'd12: o_seed = 10'd857;
      6'd13: o_seed = 10'd846;
      6'd14: o_seed = 10'd835;
      6'd15: o_seed = 10'd824;
      6'd16: o_seed = 10'd814;
      6'd17: o_seed = 10'd804;
      6'd18: o_seed = 10'd794;
      6'd19: o_seed = 10'd785;
      6'd20: o_seed = 10'd776;
      6'd21: o_seed = 10'd767;
      6'd22: o_seed = 10'd758;
      6'd23: o_seed = 10'd749;
      6'd24: o_seed = 10'd741;
      6'd25: o_seed = 10'd732;
      6'd26: o_seed = 10'd724;
      6'd27: o_seed = 10'd716;
      6'd28: o_seed = 10'd708;
      6'd29: o_seed = 10'd701;
      6'd30: o_seed = 10'd694;
      6'd31: o_seed = 10'd686;
      6'd32: o_seed = 10'd679;
      6'd33: o_seed = 10'd672;
      6'd34: o_seed = 10'd665;
      6'd35: o_seed = 10'd659;
      6'd36: o_seed = 10'd652;
      6'd37: o_seed = 10'd646;
      6'd38: o_seed = 10'd639;
      6'd39: o_seed = 10'd633;
      6'd40: o_seed = 10'd627;
      6'd41: o_seed = 10'd621;
      6'd42: o_seed = 10'd615;
      6'd43: o_seed = 10'd610;
      6'd44: o_seed = 10'd604;
      6'd45: o_seed = 10'd599;
      6'd46: o_seed = 10'd593;
      6'd47: o_seed = 10'd588;
      6'd48: o_seed = 10'd583;
      6'd49: o_seed = 10'd577;
      6'd50: o_seed = 10'd572;
      6'd51: o_seed = 10'd567;
      6'd52: o_seed = 10'd563;
      6'd53: o_seed = 10'd558;
      6'd54: o_seed = 10'd553;
      6'd55: o_seed = 10'd548;
      6'd56: o_seed = 10'd544;
      6'd57: o_seed = 10'd539;
      6'd58: o_seed = 10'd535;
      6'd59: o_seed = 10'd531;
      6'd60: o_seed = 10'd526;
      6'd61: o_seed = 10'd522;
      6'd62: o_seed = 10'd518;
      6'd63: o_seed = 10'd514;
    endcase
  end

endmodule

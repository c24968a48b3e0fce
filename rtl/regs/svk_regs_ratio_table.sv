// ============================================================================
// svk_regs_ratio_table.sv : rounded-up reciprocal of the CIC ratio
// ============================================================================

module svk_regs_ratio_table
  import svk_pkg::*;
  import svk_regs_pkg::*;
(
    input  logic [CIC_RATIO_WIDTH-1:0] ratio,
    output logic [RECIPROCAL_BITS-1:0] reciprocal
);

  // Table of ceil(2^20 / R). Rounding up keeps every computed load at or above
  // the exact load. Ratios outside 2 to 64 cannot reach the table.
  always_comb begin
    unique case (ratio)
      7'd2:    reciprocal = 20'd524288;
      7'd3:    reciprocal = 20'd349526;
      7'd4:    reciprocal = 20'd262144;
      7'd5:    reciprocal = 20'd209716;
      7'd6:    reciprocal = 20'd174763;
      7'd7:    reciprocal = 20'd149797;
      7'd8:    reciprocal = 20'd131072;
      7'd9:    reciprocal = 20'd116509;
      7'd10:   reciprocal = 20'd104858;
      7'd11:   reciprocal = 20'd95326;
      7'd12:   reciprocal = 20'd87382;
      7'd13:   reciprocal = 20'd80660;
      7'd14:   reciprocal = 20'd74899;
      7'd15:   reciprocal = 20'd69906;
      7'd16:   reciprocal = 20'd65536;
      7'd17:   reciprocal = 20'd61681;
      7'd18:   reciprocal = 20'd58255;
      7'd19:   reciprocal = 20'd55189;
      7'd20:   reciprocal = 20'd52429;
      7'd21:   reciprocal = 20'd49933;
      7'd22:   reciprocal = 20'd47663;
      7'd23:   reciprocal = 20'd45591;
      7'd24:   reciprocal = 20'd43691;
      7'd25:   reciprocal = 20'd41944;
      7'd26:   reciprocal = 20'd40330;
      7'd27:   reciprocal = 20'd38837;
      7'd28:   reciprocal = 20'd37450;
      7'd29:   reciprocal = 20'd36158;
      7'd30:   reciprocal = 20'd34953;
      7'd31:   reciprocal = 20'd33826;
      7'd32:   reciprocal = 20'd32768;
      7'd33:   reciprocal = 20'd31776;
      7'd34:   reciprocal = 20'd30841;
      7'd35:   reciprocal = 20'd29960;
      7'd36:   reciprocal = 20'd29128;
      7'd37:   reciprocal = 20'd28340;
      7'd38:   reciprocal = 20'd27595;
      7'd39:   reciprocal = 20'd26887;
      7'd40:   reciprocal = 20'd26215;
      7'd41:   reciprocal = 20'd25576;
      7'd42:   reciprocal = 20'd24967;
      7'd43:   reciprocal = 20'd24386;
      7'd44:   reciprocal = 20'd23832;
      7'd45:   reciprocal = 20'd23302;
      7'd46:   reciprocal = 20'd22796;
      7'd47:   reciprocal = 20'd22311;
      7'd48:   reciprocal = 20'd21846;
      7'd49:   reciprocal = 20'd21400;
      7'd50:   reciprocal = 20'd20972;
      7'd51:   reciprocal = 20'd20561;
      7'd52:   reciprocal = 20'd20165;
      7'd53:   reciprocal = 20'd19785;
      7'd54:   reciprocal = 20'd19419;
      7'd55:   reciprocal = 20'd19066;
      7'd56:   reciprocal = 20'd18725;
      7'd57:   reciprocal = 20'd18397;
      7'd58:   reciprocal = 20'd18079;
      7'd59:   reciprocal = 20'd17773;
      7'd60:   reciprocal = 20'd17477;
      7'd61:   reciprocal = 20'd17190;
      7'd62:   reciprocal = 20'd16913;
      7'd63:   reciprocal = 20'd16645;
      7'd64:   reciprocal = 20'd16384;
      default: reciprocal = '0;
    endcase
  end

endmodule

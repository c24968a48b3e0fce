// ============================================================================
// svk_carrier_reciprocal.sv : soft-decision scale by seed and Newton-Raphson
// ============================================================================

module svk_carrier_reciprocal (
    input  logic        clk,
    input  logic [15:0] step_r0,
    output logic [16:0] mantissa_r4,
    output logic [ 3:0] shift_r4
);

  localparam int unsigned SEED_BITS = 6;

  // Seed k is round(2^16 / (1 + (k + 0.5) / 64))
  function automatic logic [16:0] seed(input logic [SEED_BITS-1:0] index);
    unique case (index)
      6'd0: return 17'd65028;
      6'd1: return 17'd64035;
      6'd2: return 17'd63072;
      6'd3: return 17'd62138;
      6'd4: return 17'd61231;
      6'd5: return 17'd60350;
      6'd6: return 17'd59494;
      6'd7: return 17'd58662;
      6'd8: return 17'd57852;
      6'd9: return 17'd57065;
      6'd10: return 17'd56299;
      6'd11: return 17'd55554;
      6'd12: return 17'd54828;
      6'd13: return 17'd54120;
      6'd14: return 17'd53431;
      6'd15: return 17'd52759;
      6'd16: return 17'd52103;
      6'd17: return 17'd51464;
      6'd18: return 17'd50840;
      6'd19: return 17'd50231;
      6'd20: return 17'd49637;
      6'd21: return 17'd49056;
      6'd22: return 17'd48489;
      6'd23: return 17'd47935;
      6'd24: return 17'd47393;
      6'd25: return 17'd46864;
      6'd26: return 17'd46346;
      6'd27: return 17'd45839;
      6'd28: return 17'd45344;
      6'd29: return 17'd44859;
      6'd30: return 17'd44384;
      6'd31: return 17'd43919;
      6'd32: return 17'd43464;
      6'd33: return 17'd43019;
      6'd34: return 17'd42582;
      6'd35: return 17'd42154;
      6'd36: return 17'd41734;
      6'd37: return 17'd41323;
      6'd38: return 17'd40920;
      6'd39: return 17'd40525;
      6'd40: return 17'd40137;
      6'd41: return 17'd39756;
      6'd42: return 17'd39383;
      6'd43: return 17'd39017;
      6'd44: return 17'd38657;
      6'd45: return 17'd38304;
      6'd46: return 17'd37958;
      6'd47: return 17'd37617;
      6'd48: return 17'd37283;
      6'd49: return 17'd36954;
      6'd50: return 17'd36631;
      6'd51: return 17'd36314;
      6'd52: return 17'd36003;
      6'd53: return 17'd35696;
      6'd54: return 17'd35395;
      6'd55: return 17'd35099;
      6'd56: return 17'd34808;
      6'd57: return 17'd34521;
      6'd58: return 17'd34239;
      6'd59: return 17'd33962;
      6'd60: return 17'd33689;
      6'd61: return 17'd33421;
      6'd62: return 17'd33157;
      default: return 17'd32897;
    endcase
  endfunction

  function automatic logic [3:0] leading_zeros(input logic [15:0] value);
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) begin
        return 4'(15 - bit_index);
      end
    end
    return 4'd15;
  endfunction

  // ==========================================================================
  // R1: normalize and seed
  // ==========================================================================
  logic [ 3:0] shift_r1;
  logic [15:0] mantissa_r1;
  logic [16:0] seed_r1;
  logic [15:0] normalized_r0;

  assign normalized_r0 = step_r0 << leading_zeros(step_r0);

  always_ff @(posedge clk) begin
    shift_r1    <= leading_zeros(step_r0);
    mantissa_r1 <= normalized_r0;
    seed_r1     <= seed(normalized_r0[14-:SEED_BITS]);
  end

  // ==========================================================================
  // R2 to R4: one Newton-Raphson step, x1 = x0 (2 - m x0)
  // ==========================================================================
  logic [ 3:0] shift_r2;
  logic [ 3:0] shift_r3;
  logic [16:0] seed_r2;
  logic [16:0] seed_r3;
  logic [32:0] product_r2;
  logic [16:0] correction_r3;

  always_ff @(posedge clk) begin
    shift_r2      <= shift_r1;
    seed_r2       <= seed_r1;
    product_r2    <= 33'(mantissa_r1) * 33'(seed_r1);
    shift_r3      <= shift_r2;
    seed_r3       <= seed_r2;
    correction_r3 <= 17'((33'h1_0000_0000 - product_r2) >> 15);
    shift_r4      <= shift_r3;
    mantissa_r4   <= 17'((34'(seed_r3) * 34'(correction_r3)) >> 16);
  end

endmodule

// ============================================================================
// svk_formal_engine_multiplier.sv : tap product bound
// ============================================================================

module svk_formal_engine_multiplier
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned RANGE_SHIFT           = SAMPLE_WIDTH,
    parameter bit          MULTIPLICAND_NEGATIVE = 1'b0,
    parameter bit          MULTIPLIER_NEGATIVE   = 1'b0
) (
    input logic                           clk,
    input logic signed [PRESUM_WIDTH-1:0] multiplicand,
    input logic signed [  COEF_WIDTH-1:0] multiplier
);

  localparam int unsigned WIDE = ACC_WIDTH + 8;

  typedef logic signed [WIDE-1:0] wide_t;

  logic signed [PRESUM_WIDTH+COEF_WIDTH-1:0] product;
  wide_t                                     limit;

  svk_engine_multiplier #(
      .MULTIPLICAND_WIDTH(PRESUM_WIDTH),
      .MULTIPLIER_WIDTH  (COEF_WIDTH)
  ) u_dut (
      .multiplicand(multiplicand),
      .multiplier  (multiplier),
      .product     (product)
  );

  assign limit = ((multiplier < 0) ? -wide_t'(multiplier) : wide_t'(multiplier)) <<< RANGE_SHIFT;

  // One task per sign combination, so that each solver run stays short
  always_comb begin
    assume (multiplicand[PRESUM_WIDTH-1] == MULTIPLICAND_NEGATIVE);
    assume (multiplier[COEF_WIDTH-1] == MULTIPLIER_NEGATIVE);
    assume (wide_t'(multiplicand) <= (wide_t'(1) <<< RANGE_SHIFT));
    assume (wide_t'(multiplicand) >= -(wide_t'(1) <<< RANGE_SHIFT));
    assert (wide_t'(product) <= limit);
    assert (wide_t'(product) >= -limit);
  end

endmodule

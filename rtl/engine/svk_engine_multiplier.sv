// ============================================================================
// svk_engine_multiplier.sv : signed multiplier of one filter tap
// ============================================================================

// Every product is its own module, so hierarchical synthesis maps one
// multiplier at a time instead of a whole datapath in one netlist.
module svk_engine_multiplier
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter  int unsigned MULTIPLICAND_WIDTH = PRESUM_WIDTH,
    parameter  int unsigned MULTIPLIER_WIDTH   = COEF_WIDTH,
    localparam int unsigned PRODUCT_WIDTH      = MULTIPLICAND_WIDTH + MULTIPLIER_WIDTH
) (
    input  logic signed [MULTIPLICAND_WIDTH-1:0] multiplicand,
    input  logic signed [  MULTIPLIER_WIDTH-1:0] multiplier,
    output logic signed [     PRODUCT_WIDTH-1:0] product
);

  assign product = multiplicand * multiplier;

endmodule

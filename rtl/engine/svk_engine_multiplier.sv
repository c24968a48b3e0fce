// ============================================================================
// svk_engine_multiplier.sv : signed multiplier of one filter tap
// ============================================================================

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

  localparam int unsigned DIGITS = (MULTIPLIER_WIDTH + 1) / 2;
  localparam int unsigned ROWS = DIGITS + 1;

  typedef logic [PRODUCT_WIDTH-1:0] row_t;

  function automatic int unsigned level_rows(input int unsigned level);
    int unsigned count;
    count = ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      count = 2 * (count / 3) + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned level;
    level = 0;
    while (level_rows(
        level
    ) > 2) begin
      level++;
    end
    return level;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // ==========================================================================
  // Radix-4 Booth digits and partial products
  // ==========================================================================
  // Rows are sign-extended to the product width and summed modulo
  // 2^PRODUCT_WIDTH, which still holds every product exactly.
  logic [2*DIGITS:0] digit_bits;
  row_t              single;
  row_t              double;
  row_t [  ROWS-1:0] rows;

  assign digit_bits = {(2 * DIGITS)'(multiplier), 1'b0};
  assign single     = PRODUCT_WIDTH'(multiplicand);
  assign double     = single << 1;

  // The last row holds the +1 of every negated partial product
  always_comb begin
    rows[ROWS-1] = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      logic low;
      logic middle;
      logic high;
      row_t partial;
      low    = digit_bits[2*digit];
      middle = digit_bits[2*digit+1];
      high   = digit_bits[2*digit+2];
      if (middle != low) begin
        partial = single;
      end else if (high != middle) begin
        partial = double;
      end else begin
        partial = '0;
      end
      rows[digit] = (high ? ~partial : partial) << (2 * digit);
      rows[ROWS-1][2*digit] = high;
    end
  end

  // ==========================================================================
  // 3:2 compressor rows and final add
  // ==========================================================================
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = level_rows(level);
    row_t [INPUTS-1:0] operand;

    if (level == 0) begin : g_first
      assign operand = rows;
    end else begin : g_next
      localparam int unsigned GROUPS = level_rows(level - 1) / 3;
      localparam int unsigned PASSED = level_rows(level - 1) % 3;
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        row_t first;
        row_t second;
        row_t third;
        assign first = g_level[level-1].operand[3*group];
        assign second = g_level[level-1].operand[3*group+1];
        assign third = g_level[level-1].operand[3*group+2];
        assign operand[2*group] = first ^ second ^ third;
        assign operand[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      for (genvar index = 0; index < PASSED; index++) begin : g_pass
        assign operand[2*GROUPS+index] = g_level[level-1].operand[3*GROUPS+index];
      end
    end
  end

  assign product = g_level[LEVELS].operand[0] + g_level[LEVELS].operand[1];

endmodule

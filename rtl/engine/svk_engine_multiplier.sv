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
  logic [DIGITS-1:0] negate;
  row_t              single;
  row_t              double;
  row_t              correction;
  row_t [  ROWS-1:0] rows;

  assign digit_bits = {(2 * DIGITS)'(multiplier), 1'b0};
  assign single     = PRODUCT_WIDTH'(multiplicand);
  assign double     = single << 1;

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic low;
    logic middle;
    logic high;
    row_t partial;

    assign low = digit_bits[2*digit];
    assign middle = digit_bits[2*digit+1];
    assign high = digit_bits[2*digit+2];
    assign partial = (middle != low) ? single : ((high != middle) ? double : '0);
    assign rows[digit] = (high ? ~partial : partial) << (2 * digit);
    assign negate[digit] = high;
  end

  // The last row holds the +1 of every negated partial product
  always_comb begin
    correction = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      correction[2*digit] = negate[digit];
    end
  end

  assign rows[ROWS-1] = correction;

  // ==========================================================================
  // 3:2 compressor rows and final add
  // ==========================================================================
  row_t [LEVELS:0][ROWS-1:0] tree;

  assign tree[0] = rows;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned GROUPS = level_rows(level - 1) / 3;
    localparam int unsigned PASSED = level_rows(level - 1) % 3;
    localparam int unsigned OUTPUTS = level_rows(level);

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      row_t first;
      row_t second;
      row_t third;

      assign first = tree[level-1][3*group];
      assign second = tree[level-1][3*group+1];
      assign third = tree[level-1][3*group+2];
      assign tree[level][2*group] = first ^ second ^ third;
      assign tree[level][2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar index = 0; index < PASSED; index++) begin : g_pass
      assign tree[level][2*GROUPS+index] = tree[level-1][3*GROUPS+index];
    end

    for (genvar index = OUTPUTS; index < ROWS; index++) begin : g_unused
      assign tree[level][index] = '0;
    end
  end

  assign product = tree[LEVELS][0] + tree[LEVELS][1];

endmodule

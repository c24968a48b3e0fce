// ============================================================================
// svk_engine_adder_tree_checker.sv : lane accumulator overflow
// ============================================================================

module svk_engine_adder_tree_checker #(
    parameter  int unsigned TERMS  = 8,
    parameter  int unsigned WIDTH  = 37,
    localparam int unsigned LEVELS = $clog2(TERMS)
) (
    input logic                        clk,
    input logic [LEVELS-1:0]           level_enable,
    input logic [ TERMS-1:0][WIDTH-1:0] terms,
    input logic [ WIDTH-1:0]           sum
);

  default clocking @(posedge clk);
  endclocking

  // Every level keeps the exact sum of the job it holds, so the tree output
  // must equal it sign-extended, which fails on any wrap.
  localparam int unsigned WIDE = WIDTH + LEVELS + 1;

  typedef logic signed [WIDE-1:0] wide_t;

  wide_t               exact;
  wide_t [LEVELS-1:0]  exact_level;
  logic  [LEVELS-1:0]  known;
  logic                output_valid;

  always_comb begin
    exact = '0;
    for (int term = 0; term < TERMS; term++) begin
      exact = exact + wide_t'($signed(terms[term]));
    end
  end

  // The tree has no reset, so the checker clears its own flags once at the
  // start and checks only jobs that have passed through every level.
  initial begin
    known        = '0;
    output_valid = 1'b0;
  end

  always @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      if (level_enable[level]) begin
        exact_level[level] <= (level == 0) ? exact : exact_level[level-1];
        known[level]       <= (level == 0) ? 1'b1 : known[level-1];
      end
    end
  end

  always @(posedge clk) begin
    output_valid <= level_enable[LEVELS-1];
  end

  a_accumulator_exact :
  assert property (output_valid && known[LEVELS-1] |->
                   wide_t'($signed(sum)) == exact_level[LEVELS-1]);

endmodule

bind svk_engine_adder_tree svk_engine_adder_tree_checker #(
    .TERMS(TERMS),
    .WIDTH(WIDTH)
) u_tree_checker (
    .clk         (clk),
    .level_enable(level_enable),
    .terms       (terms),
    .sum         (sum)
);

// ============================================================================
// svk_formal_engine_tree.sv : lane accumulator overflow proof
// ============================================================================

module svk_formal_engine_tree
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter  int unsigned TERMS      = PREFILTER_SLOTS + 1,
    parameter  int unsigned NORM_LIMIT = 1 << 19,
    localparam int unsigned LEVELS     = $clog2(TERMS),
    localparam int unsigned NORM_BITS  = $clog2(NORM_LIMIT) + 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            valid,
    input logic [TERMS-1:0][ACC_WIDTH-1:0] terms,
    input logic [TERMS-1:0][NORM_BITS-1:0] weights
);

  localparam int unsigned WIDE = ACC_WIDTH + NORM_BITS;
  localparam int unsigned SAMPLE_SHIFT = SAMPLE_WIDTH - 1;

  typedef logic signed [WIDE-1:0] wide_t;
  typedef logic [NORM_BITS-1:0] norm_t;
  typedef norm_t [LEVELS:0][TERMS-1:0] norm_tree_t;

  function automatic int unsigned level_terms(input int unsigned level);
    int unsigned count;
    count = TERMS;
    for (int unsigned step = 0; step < level; step++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  function automatic wide_t magnitude_limit(input norm_t weight);
    return wide_t'(weight) <<< SAMPLE_SHIFT;
  endfunction

  function automatic logic in_bound(input logic [ACC_WIDTH-1:0] value, input norm_t weight);
    return wide_t'($signed(value)) <= magnitude_limit(weight) &&
           wide_t'($signed(value)) >= -magnitude_limit(weight);
  endfunction

  // ==========================================================================
  // Norm shares of every adder input, in the shape of the tree
  // ==========================================================================
  // A term is a coefficient times a pre-added pair or a single sample, so
  // its magnitude is at most its share of the L1 norm times 2^17. The share
  // of an adder output is the sum of its operands' shares.
  norm_tree_t shares;

  always_comb begin
    shares = '0;
    shares[0] = weights;
    for (int level = 0; level < LEVELS; level++) begin
      for (int index = 0; index < TERMS; index++) begin
        if (2 * index + 1 < level_terms(level)) begin
          shares[level+1][index] = shares[level][2*index] + shares[level][2*index+1];
        end else if (2 * index < level_terms(level)) begin
          shares[level+1][index] = shares[level][2*index];
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Every share is at most the norm at the root, so bounding each one adds
  // no constraint to the norm limit.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (valid) begin
      for (int level = 0; level <= LEVELS; level++) begin
        for (int index = 0; index < level_terms(level); index++) begin
          assume (shares[level][index] < norm_t'(NORM_LIMIT));
        end
      end
      for (int term = 0; term < TERMS; term++) begin
        assume (in_bound(terms[term], weights[term]));
      end
    end
  end

  // Same valid shift as the lanes, one level per clock
  logic       [LEVELS:0] stage_valid;
  norm_tree_t [LEVELS:0] stage_shares;

  assign stage_valid[0]  = valid;
  assign stage_shares[0] = shares;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[LEVELS:1] <= '0;
    end else begin
      stage_valid[LEVELS:1] <= stage_valid[LEVELS-1:0];
    end
    for (int level = 1; level <= LEVELS; level++) begin
      stage_shares[level] <= stage_shares[level-1];
    end
  end

  svk_engine_adder_tree #(
      .TERMS(TERMS),
      .WIDTH(ACC_WIDTH)
  ) u_dut (
      .clk         (clk),
      .level_enable(stage_valid[LEVELS-1:0]),
      .terms       (terms),
      .sum         ()
  );

  // ==========================================================================
  // No adder output leaves its bound, so none wraps
  // ==========================================================================
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar index = 0; index < level_terms(level + 1); index++) begin : g_node
      always_comb begin
        if (rst_n && stage_valid[level+1]) begin
          assert (in_bound(u_dut.g_level[level].data[index], stage_shares[level+1][level+1][index]));
        end
      end
    end
  end

  // Carried shares stay the ones checked at entry
  for (genvar stage = 1; stage <= LEVELS; stage++) begin : g_stage
    always_comb begin
      if (rst_n && stage_valid[stage]) begin
        for (int level = stage; level <= LEVELS; level++) begin
          for (int index = 0; index < level_terms(level); index++) begin
            assert (stage_shares[stage][level][index] < norm_t'(NORM_LIMIT));
          end
        end
        for (int level = stage; level < LEVELS; level++) begin
          for (int index = 0; index < TERMS; index++) begin
            if (2 * index + 1 < level_terms(level)) begin
              assert (stage_shares[stage][level+1][index] ==
                      stage_shares[stage][level][2*index] + stage_shares[stage][level][2*index+1]);
            end else if (2 * index < level_terms(level)) begin
              assert (stage_shares[stage][level+1][index] == stage_shares[stage][level][2*index]);
            end
          end
        end
      end
    end
  end

endmodule

// ============================================================================
// svk_engine_adder_tree.sv : pipelined adder tree, one level per stage
// ============================================================================

module svk_engine_adder_tree #(
    parameter  int unsigned TERMS  = 8,
    parameter  int unsigned WIDTH  = 37,
    localparam int unsigned LEVELS = $clog2(TERMS)
) (
    input  logic                         clk,
    input  logic [LEVELS-1:0]            level_enable,
    input  logic [ TERMS-1:0][WIDTH-1:0] terms,
    output logic [ WIDTH-1:0]            sum
);

  function automatic int unsigned level_terms(input int unsigned level);
    int unsigned count;
    count = TERMS;
    for (int unsigned step = 0; step < level; step++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = level_terms(level);
    localparam int unsigned OUTPUTS = level_terms(level + 1);

    logic [ INPUTS-1:0][WIDTH-1:0] operand;
    logic [OUTPUTS-1:0][WIDTH-1:0] partial;
    logic [OUTPUTS-1:0][WIDTH-1:0] data;

    if (level == 0) begin : g_first
      assign operand = terms;
    end else begin : g_next
      assign operand = g_level[level-1].data;
    end

    for (genvar index = 0; index < OUTPUTS; index++) begin : g_add
      if (2 * index + 1 < INPUTS) begin : g_pair
        assign partial[index] = operand[2*index] + operand[2*index+1];
      end else begin : g_pass
        assign partial[index] = operand[2*index];
      end
    end

    always_ff @(posedge clk) begin
      if (level_enable[level]) begin
        data <= partial;
      end
    end
  end

  assign sum = g_level[LEVELS-1].data[0];

endmodule

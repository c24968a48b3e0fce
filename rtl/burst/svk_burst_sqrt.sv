// ============================================================================
// svk_burst_sqrt.sv : integer square root, two result bits a clock
// ============================================================================

module svk_burst_sqrt
  import svk_burst_estimator_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  value_valid_s0,
    input  logic [          31:0] value_s0,
    output logic [ROOT_WIDTH-1:0] root_s8
);

  localparam int unsigned STAGES = SQRT_LATENCY;
  localparam int unsigned REMAINDER_BITS = ROOT_WIDTH + 2;

  typedef struct packed {
    logic [31:0]               value;
    logic [ROOT_WIDTH-1:0]     root;
    logic [REMAINDER_BITS-1:0] remainder;
  } state_t;

  // Two digit-by-digit steps, each taking the next two bits of the value
  function automatic state_t two_steps(input state_t state);
    state_t                      next;
    logic   [REMAINDER_BITS-1:0] trial;
    next = state;
    for (int step = 0; step < 2; step++) begin
      next.remainder = {next.remainder[REMAINDER_BITS-3:0], next.value[31:30]};
      next.value     = next.value << 2;
      trial          = {next.root, 2'b01};
      if (next.remainder >= trial) begin
        next.remainder = next.remainder - trial;
        next.root      = {next.root[ROOT_WIDTH-2:0], 1'b1};
      end else begin
        next.root = {next.root[ROOT_WIDTH-2:0], 1'b0};
      end
    end
    return next;
  endfunction

  state_t              stage       [STAGES];
  logic   [STAGES-1:0] stage_valid;
  state_t              start_s0;

  assign start_s0 = '{value: value_s0, root: '0, remainder: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], value_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (value_valid_s0) begin
      stage[0] <= two_steps(start_s0);
    end
    for (int s = 1; s < STAGES; s++) begin
      if (stage_valid[s-1]) begin
        stage[s] <= two_steps(stage[s-1]);
      end
    end
  end

  assign root_s8 = stage[STAGES-1].root;

endmodule

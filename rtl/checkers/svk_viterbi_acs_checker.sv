// ============================================================================
// svk_viterbi_acs_checker.sv : modular metric comparison and spread
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_viterbi_acs_checker
  import svk_viterbi_pkg::*;
#(
    parameter  int unsigned SOFT_WIDTH   = 4,
    localparam int unsigned METRIC_WIDTH = metric_width(SOFT_WIDTH),
    localparam int unsigned BRANCH_WIDTH = SOFT_WIDTH + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   step_load,
    input logic                                   step_valid,
    input logic [STATES-1:0][METRIC_WIDTH-1:0]    metric,
    input logic [       3:0][BRANCH_WIDTH-1:0]    branch_metric,
    input logic [STATES-1:0]                      decision
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Stated bound: any state is reached from any other in 6 steps
  localparam int SPREAD = 6 * 2 * ((1 << SOFT_WIDTH) - 1);

  typedef logic signed [METRIC_WIDTH+3:0] wide_t;

  function automatic wide_t signed_difference(input logic [METRIC_WIDTH-1:0] a,
                                              input logic [METRIC_WIDTH-1:0] b);
    logic [METRIC_WIDTH-1:0] difference;
    difference = a - b;
    return wide_t'($signed(difference));
  endfunction

  // ==========================================================================
  // Decision against the true comparison
  // ==========================================================================
  for (genvar s = 0; s < STATES; s++) begin : g_state
    localparam logic [1:0] LABEL0 = branch_label(STATE_BITS'(s), 1'b0);
    localparam logic [1:0] LABEL1 = branch_label(STATE_BITS'(s), 1'b1);
    wide_t predecessor_gap;
    wide_t candidate_gap;

    assign predecessor_gap = signed_difference(metric[(2*s+1)%STATES], metric[(2*s)%STATES]);
    assign candidate_gap = predecessor_gap + wide_t'(branch_metric[LABEL1]) -
                           wide_t'(branch_metric[LABEL0]);

    a_modular_compare :
    assert property (step_valid && predecessor_gap <= wide_t'(SPREAD) &&
                     predecessor_gap >= -wide_t'(SPREAD) |->
                     decision[s] == (candidate_gap < 0));
  end

  // ==========================================================================
  // Metric spread
  // ==========================================================================
  // The metric register has no reset, so the spread is checked from the
  // first load on. Relative metrics are exact while the spread is in bound,
  // and one step widens it by at most one branch metric, so the first
  // violation is seen before any wrap.
  logic  loaded;
  wide_t highest;
  wide_t lowest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (step_load) begin
      loaded <= 1'b1;
    end
  end

  always_comb begin
    highest = '0;
    lowest  = '0;
    for (int s = 1; s < STATES; s++) begin
      if (signed_difference(metric[s], metric[0]) > highest) begin
        highest = signed_difference(metric[s], metric[0]);
      end
      if (signed_difference(metric[s], metric[0]) < lowest) begin
        lowest = signed_difference(metric[s], metric[0]);
      end
    end
  end

  a_metric_spread :
  assert property (loaded |-> highest - lowest <= wide_t'(SPREAD));

endmodule

bind svk_viterbi_acs svk_viterbi_acs_checker #(
    .SOFT_WIDTH(SOFT_WIDTH)
) u_acs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .step_load    (step_valid_s1 && step_first_s1),
    .step_valid   (step_valid_s2),
    .metric       (metric),
    .branch_metric(branch_s2),
    .decision     (decision)
);

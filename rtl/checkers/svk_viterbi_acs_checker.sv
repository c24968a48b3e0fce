// ============================================================================
// svk_viterbi_acs_checker.sv : context reload, metric comparison and spread
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_viterbi_acs_checker
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    parameter  int unsigned SOFT_WIDTH         = 4,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned METRIC_WIDTH       = metric_width(SOFT_WIDTH),
    localparam int unsigned BRANCH_WIDTH       = SOFT_WIDTH + 1,
    localparam int unsigned DELTA0             = known_offset(SOFT_WIDTH)
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0]                   regs_state,
    input logic                                                          issue,
    input logic               [CARRIER_INDEX_BITS-1:0]                   issue_carrier,
    input logic                                                          context_write,
    input logic               [CARRIER_INDEX_BITS-1:0]                   context_address,
    input logic               [            STATES-1:0][METRIC_WIDTH-1:0] context_data,
    input logic               [CARRIER_INDEX_BITS-1:0]                   block_carrier,
    input logic                                                          block_metrics_valid,
    input logic                                                          block_known,
    input logic                                                          step_load,
    input logic                                                          step_valid,
    input logic               [            STATES-1:0][METRIC_WIDTH-1:0] metric,
    input logic               [                   3:0][BRANCH_WIDTH-1:0] branch_metric,
    input logic               [            STATES-1:0]                   decision
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Stated bound: any state is reached from any other in 6 steps. A burst
  // starts with Delta0 between state 0 and the rest, so for its first six
  // steps the spread may exceed the bound by up to Delta0.
  localparam int SPREAD = 6 * 2 * ((1 << SOFT_WIDTH) - 1);
  localparam int KNOWN_SPREAD = SPREAD + DELTA0;
  localparam int KNOWN_STEPS = 6;

  typedef logic signed [METRIC_WIDTH+3:0] wide_t;

  function automatic wide_t signed_difference(input logic [METRIC_WIDTH-1:0] a,
                                              input logic [METRIC_WIDTH-1:0] b);
    logic [METRIC_WIDTH-1:0] difference;
    difference = a - b;
    return wide_t'($signed(difference));
  endfunction

  // ==========================================================================
  // Path-metric context ownership
  // ==========================================================================
  // A block writes back only the context of the carrier it was issued for,
  // and only while that carrier still runs in the epoch of the issue.
  logic       [CARRIER_INDEX_BITS-1:0] owner;
  svk_epoch_t                          owner_epoch;

  always_ff @(posedge clk) begin
    if (issue) begin
      owner       <= issue_carrier;
      owner_epoch <= regs_state[issue_carrier].epoch;
    end
  end

  a_context_owner :
  assert property (context_write |-> context_address == owner &&
                   regs_state[owner].enable && regs_state[owner].epoch == owner_epoch);

  // ==========================================================================
  // Path-metric separation
  // ==========================================================================
  // A block starts from exactly the metrics that its own carrier saved last,
  // or from zero, whatever the other carriers ran in between
  logic [      STATES-1:0][METRIC_WIDTH-1:0] saved   [NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0]                   written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (context_write) begin
      written[context_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (context_write) begin
      saved[context_address] <= context_data;
    end
  end

  logic [STATES-1:0][METRIC_WIDTH-1:0] known_metrics;

  always_comb begin
    known_metrics    = {STATES{METRIC_WIDTH'(DELTA0)}};
    known_metrics[0] = '0;
  end

  a_context_saved :
  assert property (step_load && block_metrics_valid && !block_known |-> written[block_carrier]);
  a_context_reload :
  assert property (step_load |=> metric == ($past(
      block_known
  ) ? known_metrics : $past(
      block_metrics_valid
  ) ? saved[$past(
      block_carrier
  )] : '0));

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
    assert property (step_valid && predecessor_gap <= wide_t'(KNOWN_SPREAD) &&
                     predecessor_gap >= -wide_t'(KNOWN_SPREAD) |->
                     decision[s] == (candidate_gap < 0));
  end

  // ==========================================================================
  // Metric spread
  // ==========================================================================
  // The metric register has no reset, so the spread is checked from the
  // first load on. Relative metrics are exact while the spread is in bound,
  // and one step widens it by at most one branch metric, so the first
  // violation is seen before any wrap.
  logic loaded;
  logic [2:0] known_age;
  wide_t highest;
  wide_t lowest;
  wide_t spread_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (step_load) begin
      loaded <= 1'b1;
    end
  end

  // Steps since a known-state load, saturating at six
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_age <= 3'(KNOWN_STEPS);
    end else if (step_load) begin
      known_age <= block_known ? '0 : 3'(KNOWN_STEPS);
    end else if (step_valid && (known_age < 3'(KNOWN_STEPS))) begin
      known_age <= known_age + 1'b1;
    end
  end

  assign spread_bound = (known_age < 3'(KNOWN_STEPS)) ? wide_t'(KNOWN_SPREAD) : wide_t'(SPREAD);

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
  assert property (loaded |-> highest - lowest <= spread_bound);

endmodule

bind svk_viterbi_acs svk_viterbi_acs_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .SOFT_WIDTH  (SOFT_WIDTH)
) u_acs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_state         (regs_state),
    .issue              (schedule_acs_issue),
    .issue_carrier      (schedule_acs_carrier),
    .context_write      (u_metrics.write_enable),
    .context_address    (u_metrics.write_address),
    .context_data       (u_metrics.write_data),
    .block_carrier      (block_carrier),
    .block_metrics_valid(block_metrics_valid),
    .block_known        (block_known),
    .step_load          (step_valid_s1 && step_first_s1),
    .step_valid         (step_valid_s2),
    .metric             (metric),
    .branch_metric      (branch_s2),
    .decision           (decision)
);

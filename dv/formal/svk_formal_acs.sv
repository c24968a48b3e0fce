// ============================================================================
// svk_formal_acs.sv : modular path-metric comparison and spread proofs
// ============================================================================

module svk_formal_acs
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned SOFT_WIDTH = 4,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned STEP_WIDTH = 2 * SOFT_WIDTH + 3
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0]             regs_state,
    input logic                                                   issue,
    input logic               [CARRIER_INDEX_BITS-1:0]             issue_carrier,
    input logic               [        INPUT_BITS-1:0]             input_base,
    input logic               [         RING_BITS-1:0]             ring_base,
    input logic               [        STEP_WIDTH-1:0]             step,
    input logic                                                   load_saved,
    input logic                                                   load_known,
    input logic               [        BLOCK_BITS-1:0]             last_step,
    input logic                                                   flush
);

  localparam int unsigned METRIC_WIDTH = metric_width(SOFT_WIDTH);
  localparam int unsigned BRANCH_WIDTH = SOFT_WIDTH + 1;
  localparam int unsigned WIDE = METRIC_WIDTH + 4;

  // Stated bound: any state is reached from any other in 6 steps. A burst
  // adds Delta0 for its first six steps.
  localparam int SPREAD = 6 * 2 * ((1 << SOFT_WIDTH) - 1);
  localparam int KNOWN_SPREAD = SPREAD + known_offset(SOFT_WIDTH);
  localparam int KNOWN_STEPS = 6;

  typedef logic signed [WIDE-1:0] wide_t;

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                                                            busy;
  logic                                                            done;
  logic [NUM_CARRIERS-1:0]                                         context_valid;
  logic                                                            first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The scheduler issues only to an idle array. A block that starts from
  // zero metrics or from the known state is a whole block of 128 steps.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (!(issue && busy));
    assume (int'(issue_carrier) < NUM_CARRIERS);
`ifdef SVK_FORMAL_SPREAD
    assume (last_step == BLOCK_BITS'(BLOCK_STEPS - 1) && !flush);
`endif
  end

  // The spread proofs start every block from zero metrics, or with
  // SVK_FORMAL_KNOWN from the known state of a burst, and leave the context
  // RAM out. The comparison proof loads any saved word or the known state,
  // so its first step sees every set of metrics the RAM can hold.
  logic known;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
`ifdef SVK_FORMAL_SPREAD
      context_valid[carrier] = 1'b0;
`else
      context_valid[carrier] = load_saved;
`endif
    end
`ifdef SVK_FORMAL_KNOWN
    known = 1'b1;
`elsif SVK_FORMAL_SPREAD
    known = 1'b0;
`else
    known = load_known;
`endif
  end

  // The block registers have no reset. Holding them at the values that
  // every issue loads keeps the solver off their power-up values.
`ifdef SVK_FORMAL_SPREAD
  always_comb begin
    assume (u_dut.block_last_step == BLOCK_BITS'(BLOCK_STEPS - 1) && !u_dut.block_flush &&
            u_dut.block_known == known);
  end
`endif

  svk_viterbi_acs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_state                (regs_state),
      .regs_restart              ('0),
      .schedule_acs_issue        (issue),
      .schedule_acs_carrier      (issue_carrier),
      .schedule_acs_input_base   (input_base),
      .schedule_acs_ring_base    (ring_base),
      .schedule_acs_metrics_valid(context_valid[issue_carrier]),
      .schedule_acs_known        (known),
      .schedule_acs_last_step    (last_step),
      .schedule_acs_flush        (flush),
      .acs_schedule_busy         (busy),
      .acs_schedule_carrier      (),
      .acs_schedule_epoch        (),
      .acs_schedule_cancelled    (),
      .acs_schedule_last_step    (),
      .acs_schedule_flush        (),
      .acs_input_read            (),
      .acs_input_carrier         (),
      .acs_input_address         (),
      .input_acs_step            (step),
      .acs_ring_write            (),
      .acs_ring_carrier          (),
      .acs_ring_slot             (),
      .acs_ring_decisions        (),
      .acs_ring_last             (),
      .acs_schedule_done         (done),
      .acs_schedule_best_state   ()
  );

  // ==========================================================================
  // Decision against the true comparison
  // ==========================================================================
  // Within the stated spread the modular difference of two metrics is their
  // true difference, so every decision must equal the unbounded comparison.
  function automatic wide_t signed_difference(input logic [METRIC_WIDTH-1:0] a,
                                              input logic [METRIC_WIDTH-1:0] b);
    logic [METRIC_WIDTH-1:0] difference;
    difference = a - b;
    return wide_t'($signed(difference));
  endfunction

  wide_t [STATES-1:0] predecessor_gap;
  wide_t [STATES-1:0] candidate_gap;
  logic  [STATES-1:0] gap_in_spread;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      predecessor_gap[s] = signed_difference(u_dut.metric[(2*s+1)%STATES], u_dut.metric[(2*s)%STATES]);
      candidate_gap[s] = predecessor_gap[s] +
          wide_t'(u_dut.branch_s2[branch_label(STATE_BITS'(s), 1'b1)]) -
          wide_t'(u_dut.branch_s2[branch_label(STATE_BITS'(s), 1'b0)]);
      gap_in_spread[s] = predecessor_gap[s] <= wide_t'(KNOWN_SPREAD) &&
                         predecessor_gap[s] >= -wide_t'(KNOWN_SPREAD);
    end
  end

  // The spread proofs leave the decisions to the comparison proof, which
  // covers every gap that they bound
`ifndef SVK_FORMAL_SPREAD
  always_comb begin
    if (rst_n && u_dut.step_valid_s2) begin
      for (int s = 0; s < STATES; s++) begin
        if (gap_in_spread[s]) begin
          assert (u_dut.decision[s] == (candidate_gap[s] < 0));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Path-metric context ownership
  // ==========================================================================
  // A block writes back only the context of the carrier it was issued for,
  // and only while that carrier still runs in the epoch of the issue.
  logic [CARRIER_INDEX_BITS-1:0] owner;
  svk_epoch_t                    owner_epoch;

  always @(posedge clk) begin
    if (issue) begin
      owner       <= issue_carrier;
      owner_epoch <= regs_state[issue_carrier].epoch;
    end
  end

`ifndef SVK_FORMAL_SPREAD
  always_comb begin
    if (rst_n && u_dut.busy) begin
      assert (u_dut.block_carrier == owner && u_dut.block_epoch == owner_epoch);
    end

    // Block pipeline: steps, then the final write-back, then the best-state tree
    if (rst_n) begin
      assert (3'(u_dut.tree_valid_a) + 3'(u_dut.tree_valid_b) + 3'(u_dut.tree_valid_c) +
              3'(u_dut.final_s3) <= 3'd1);
      if (u_dut.read_active || u_dut.step_valid_s1 || u_dut.step_valid_s2 || u_dut.final_s3 ||
          u_dut.tree_valid_a || u_dut.tree_valid_b) begin
        assert (u_dut.busy);
      end
      if (u_dut.final_s3 || u_dut.tree_valid_a || u_dut.tree_valid_b || u_dut.tree_valid_c) begin
        assert (!u_dut.read_active && !u_dut.step_valid_s1 && !u_dut.step_valid_s2);
      end
      if (u_dut.step_last_s2) begin
        assert (u_dut.step_valid_s2 && !u_dut.read_active && !u_dut.step_valid_s1);
      end
    end
    if (rst_n && u_dut.u_metrics.write_enable) begin
      assert (u_dut.u_metrics.write_address == owner && regs_state[owner].enable &&
              regs_state[owner].epoch == owner_epoch);
    end
  end
`endif

  // ==========================================================================
  // Metric spread from reset
  // ==========================================================================
`ifdef SVK_FORMAL_SPREAD
  logic [STATE_BITS-1:0] first_state;
  logic [STATE_BITS-1:0] second_state;
  logic                  metrics_live;
  logic [           2:0] known_age;

  always @(posedge clk) begin
    first_state  <= first_state;
    second_state <= second_state;
  end

  // The metric register has no reset and holds metrics from the first load
  // on. Steps since a known load count up to six.
  always @(posedge clk) begin
    if (!rst_n) begin
      metrics_live <= 1'b0;
      known_age    <= 3'(KNOWN_STEPS);
    end else if (u_dut.step_valid_s1 && u_dut.step_first_s1) begin
      metrics_live <= 1'b1;
      known_age    <= u_dut.block_known ? '0 : 3'(KNOWN_STEPS);
    end else if (u_dut.step_valid_s2 && known_age < 3'(KNOWN_STEPS)) begin
      known_age <= known_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && metrics_live) begin
      assert (signed_difference(u_dut.metric[first_state], u_dut.metric[second_state]) <=
              wide_t'(known_age < 3'(KNOWN_STEPS) ? KNOWN_SPREAD : SPREAD));
    end
  end
`endif

endmodule

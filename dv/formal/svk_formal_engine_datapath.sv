// ============================================================================
// svk_formal_engine_datapath.sv : matched-filter accumulator overflow proof
// ============================================================================

module svk_formal_engine_datapath
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 2,
    parameter  int unsigned SLOTS        = 3,
    localparam int unsigned LEVELS       = $clog2(SLOTS),
    localparam int unsigned WINDOW       = 2 * SLOTS - 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input svk_carrier_state_t [   NUM_CARRIERS-1:0] regs_state,
    input logic               [   NUM_CARRIERS-1:0] regs_restart,
    input svk_output_gain_t   [   NUM_CARRIERS-1:0] regs_output_gain,
    input logic                                     issue_valid,
    input logic                                     issue_norm,
    input svk_tag_t                                 issue_tag,
    input svk_sample_t                              issue_sample,
    input logic                                     coef_write_valid,
    input svk_carrier_t                             coef_write_carrier,
    input logic               [COEF_INDEX_BITS-1:0] coef_write_slot,
    input logic               [     COEF_WIDTH-1:0] coef_write_data
);

  localparam int unsigned WIDE = ACC_WIDTH + 8;
  localparam int unsigned PAIR_SHIFT = SAMPLE_WIDTH;
  localparam int unsigned CENTRE_SHIFT = SAMPLE_WIDTH - 1;

  typedef logic signed [WIDE-1:0] wide_t;

  // ==========================================================================
  // Datapath
  // ==========================================================================
  svk_engine_matched_datapath #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SLOTS       (SLOTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_state        (regs_state),
      .regs_restart      (regs_restart),
      .regs_output_gain  (regs_output_gain),
      .issue_valid       (issue_valid),
      .issue_norm        (issue_norm),
      .issue_tag         (issue_tag),
      .issue_sample      (issue_sample),
      .coef_write_valid  (coef_write_valid),
      .coef_write_carrier(coef_write_carrier),
      .coef_write_slot   (coef_write_slot),
      .coef_write_data   (coef_write_data),
      .norm_valid        (),
      .norm_over         (),
      .retire_valid      (),
      .retire_tag        (),
      .retire_i          (),
      .retire_q          ()
  );

  function automatic wide_t magnitude(input logic [COEF_WIDTH-1:0] coef);
    wide_t value;
    value = wide_t'($signed(coef));
    return (value < 0) ? -value : value;
  endfunction

  function automatic logic bounded(input wide_t value, input wide_t limit);
    return (value <= limit) && (value >= -limit);
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Coefficient norm of the job in the multiply stage
  wide_t norm;
  logic  carrier_job;

  always_comb begin
    norm = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      norm = norm + ((slot == SLOTS - 1) ? 1 : 2) * magnitude(u_dut.p2_coef[slot]);
    end
  end

  assign carrier_job = u_dut.p2_valid && !u_dut.p2_tag.norm;

  // A carrier runs only after its norm check passed, and its banks cannot be
  // written while it runs
  always_comb begin
    if (carrier_job) begin
      assume (norm < wide_t'(MATCHED_NORM_LIMIT));
    end
  end

  // Multiplier contract, proved on svk_engine_multiplier by its own task
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_contract
    wide_t pair_limit;
    wide_t centre_limit;

    assign pair_limit   = magnitude(u_dut.p2_coef[slot]) <<< PAIR_SHIFT;
    assign centre_limit = magnitude(u_dut.p2_coef[slot]) <<< CENTRE_SHIFT;

    always_comb begin
      assume (bounded(wide_t'(u_dut.product_i[slot]), pair_limit));
      assume (bounded(wide_t'(u_dut.product_q[slot]), pair_limit));
      if (bounded(wide_t'(u_dut.p2_presum_i[slot]), wide_t'(1) <<< CENTRE_SHIFT)) begin
        assume (bounded(wide_t'(u_dut.product_i[slot]), centre_limit));
      end
      if (bounded(wide_t'(u_dut.p2_presum_q[slot]), wide_t'(1) <<< CENTRE_SHIFT)) begin
        assume (bounded(wide_t'(u_dut.product_q[slot]), centre_limit));
      end
    end
  end

  // ==========================================================================
  // Pre-adders are exact
  // ==========================================================================
  always_comb begin
    if (rst_n && u_dut.p1_valid && !u_dut.p1_tag.norm) begin
      for (int slot = 0; slot < SLOTS - 1; slot++) begin
        assert (wide_t'(u_dut.presum_i[slot]) ==
                wide_t'(u_dut.window[slot].i) + wide_t'(u_dut.window[WINDOW-1-slot].i));
        assert (wide_t'(u_dut.presum_q[slot]) ==
                wide_t'(u_dut.window[slot].q) + wide_t'(u_dut.window[WINDOW-1-slot].q));
      end
      assert (wide_t'(u_dut.presum_i[SLOTS-1]) == wide_t'(u_dut.window[SLOTS-1].i));
      assert (wide_t'(u_dut.presum_q[SLOTS-1]) == wide_t'(u_dut.window[SLOTS-1].q));
    end
  end

  // ==========================================================================
  // Exact sum of the products, carried beside the adder tree
  // ==========================================================================
  wide_t exact_i;
  wide_t exact_q;

  always_comb begin
    exact_i = '0;
    exact_q = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      exact_i = exact_i + wide_t'(u_dut.product_i[slot]);
      exact_q = exact_q + wide_t'(u_dut.product_q[slot]);
    end
  end

  logic  [LEVELS:0] stage_checked;
  wide_t [LEVELS:0] stage_i;
  wide_t [LEVELS:0] stage_q;

  always @(posedge clk) begin
    stage_checked <= {stage_checked[LEVELS-1:0], carrier_job};
    stage_i       <= {stage_i[LEVELS-1:0], exact_i};
    stage_q       <= {stage_q[LEVELS-1:0], exact_q};
  end

  // ==========================================================================
  // The accumulator holds the exact sum, so it never wraps
  // ==========================================================================
  always_comb begin
    if (rst_n && u_dut.sum_valid && stage_checked[LEVELS]) begin
      assert (wide_t'($signed(u_dut.sum_i)) == stage_i[LEVELS]);
      assert (wide_t'($signed(u_dut.sum_q)) == stage_q[LEVELS]);
    end
  end

endmodule

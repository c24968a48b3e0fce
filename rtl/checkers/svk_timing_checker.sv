// ============================================================================
// svk_timing_checker.sv : bound assertions for svk_timing
// ============================================================================

module svk_timing_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      engine_timing_valid,
    input logic                                      engine_timing_ready,
    input svk_mf_item_t                              engine_timing_item,
    input logic                                      timing_carrier_valid,
    input logic                                      timing_carrier_ready,
    input svk_interp_item_t                          timing_carrier_item,
    input logic                                      issue_t0,
    input logic                                      queue_wait_t0,
    input logic                                      push_t7,
    input logic             [             3:0]       output_level,
    input logic             [NUM_CARRIERS-1:0][ 3:0] queue_count_q,
    input logic             [             1:0]       pi_valid_p3,
    input logic             [             1:0]       fill_valid,
    input logic             [             1:0]       fill_stale_p3,
    input logic             [NUM_CARRIERS-1:0][23:0] step_q,
    input logic             [NUM_CARRIERS-1:0]       step_valid_q
);

  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned LOOP_DELAY = 7;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_carrier_valid && !timing_carrier_ready |=> timing_carrier_valid && $stable(
      timing_carrier_item
  ));

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_timing_valid && !engine_timing_ready |=> engine_timing_valid && $stable(
      engine_timing_item
  ));

  a_issue_needs_step :
  assert property (@(posedge clk) disable iff (!rst_n) issue_t0 |-> !queue_wait_t0);

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  a_output_level :
  assert property (@(posedge clk) disable iff (!rst_n) output_level <= 4'(OUTPUT_DEPTH));

  a_output_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_t7 && (output_level == 4'(OUTPUT_DEPTH)) |-> timing_carrier_ready);

  // ==========================================================================
  // Step queue
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count_q[c] <= 4'(LOOP_DELAY));

    a_step_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) step_valid_q[c] |-> (step_q[c] != '0));
  end

  // Every current loop-filter result finds its reservation
  for (genvar path = 0; path < 2; path++) begin : g_path
    a_fill_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      pi_valid_p3[path] && !fill_stale_p3[path] |-> fill_valid[path]);
  end

endmodule

bind svk_timing svk_timing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .engine_timing_valid (engine_timing_valid),
    .engine_timing_ready (engine_timing_ready),
    .engine_timing_item  (engine_timing_item),
    .timing_carrier_valid(timing_carrier_valid),
    .timing_carrier_ready(timing_carrier_ready),
    .timing_carrier_item (timing_carrier_item),
    .issue_t0            (issue_t0),
    .queue_wait_t0       (queue_wait_t0),
    .push_t7             (push_t7),
    .output_level        (output_level),
    .queue_count_q       (queue_count_q),
    .pi_valid_p3         (pi_valid_p3),
    .fill_valid          (fill_valid),
    .fill_stale_p3       (fill_stale_p3),
    .step_q              (step_q),
    .step_valid_q        (step_valid_q)
);

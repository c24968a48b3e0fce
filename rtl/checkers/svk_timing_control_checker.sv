// ============================================================================
// svk_timing_control_checker.sv : step queue assertions for svk_timing_control
// ============================================================================

module svk_timing_control_checker #(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned LOOP_DELAY   = 7,
    parameter int unsigned QUEUE_BITS   = 3,
    parameter int unsigned STEP_BITS    = 24
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   issue_t0,
    input logic                                   queue_wait_t0,
    input logic [NUM_CARRIERS-1:0][ QUEUE_BITS:0] queue_count_q,
    input logic [NUM_CARRIERS-1:0][STEP_BITS-1:0] step_q,
    input logic [NUM_CARRIERS-1:0]                step_valid_q
);

  a_issue_needs_step :
  assert property (@(posedge clk) disable iff (!rst_n) issue_t0 |-> !queue_wait_t0);

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q[carrier]) <= LOOP_DELAY);

    a_step_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_q[carrier] |-> (step_q[carrier] != '0));
  end

endmodule

bind svk_timing_control svk_timing_control_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LOOP_DELAY  (LOOP_DELAY),
    .QUEUE_BITS  (QUEUE_BITS),
    .STEP_BITS   (STEP_BITS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_t0     (issue_t0),
    .queue_wait_t0(queue_wait_t0),
    .queue_count_q(queue_count_q),
    .step_q       (step_q),
    .step_valid_q (step_valid_q)
);

// ============================================================================
// svk_timing_checker.sv : bound assertions for svk_timing
// ============================================================================

module svk_timing_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                  clk,
    input logic               [             1:0] input_slot_valid,
    input logic                                  rst_n,
    input logic                                  engine_timing_valid,
    input logic                                  engine_timing_ready,
    input svk_mf_item_t                          engine_timing_item,
    input logic                                  timing_carrier_valid,
    input logic                                  timing_carrier_ready,
    input svk_interp_item_t                      timing_carrier_item,
    input logic                                  push_t7,
    input logic                                  push_ready,
    input logic               [             3:0] output_level,
    input logic               [             1:0] fill_request,
    input logic               [             1:0] fill_valid,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,
    input logic               [NUM_CARRIERS-1:0] timing_regs_idle
);

  localparam int unsigned OUTPUT_DEPTH = 8;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_carrier_valid && !timing_carrier_ready |=> timing_carrier_valid && $stable(
      timing_carrier_item
  ));

  // Input buffer slots fill from the head
  a_input_slots_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) input_slot_valid[1] |-> input_slot_valid[0]);

  a_input_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) engine_timing_ready == !input_slot_valid[1]);

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_timing_valid && !engine_timing_ready |=> engine_timing_valid && $stable(
      engine_timing_item
  ));

  // ==========================================================================
  // Output queue
  // ==========================================================================
  a_output_level :
  assert property (@(posedge clk) disable iff (!rst_n) output_level <= 4'(OUTPUT_DEPTH));

  // The issue credit keeps a slot free for every item in flight
  a_output_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_t7 |-> push_ready);

  // An item of an earlier epoch at the head of the queue keeps its carrier busy.
  // Idle is registered, so the check starts in the clock after the restart.
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    a_stale_output_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_restart[carrier] &&
      timing_carrier_valid && (32'(timing_carrier_item.tag.carrier) == carrier) &&
      (timing_carrier_item.tag.epoch != regs_state[carrier].epoch) |->
        !timing_regs_idle[carrier]);
  end

  // ==========================================================================
  // Loop filter results
  // ==========================================================================
  // Every current loop-filter result finds its reservation
  for (genvar path = 0; path < 2; path++) begin : g_path
    a_fill_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) fill_request[path] |-> fill_valid[path]);
  end

endmodule

bind svk_timing svk_timing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                 (clk),
    .input_slot_valid    (input_slot_valid),
    .rst_n               (rst_n),
    .engine_timing_valid (engine_timing_valid),
    .engine_timing_ready (engine_timing_ready),
    .engine_timing_item  (engine_timing_item),
    .timing_carrier_valid(timing_carrier_valid),
    .timing_carrier_ready(timing_carrier_ready),
    .timing_carrier_item (timing_carrier_item),
    .push_t7             (push_t7),
    .push_ready          (push_ready),
    .output_level        (output_level),
    .fill_request        (fill_request),
    .fill_valid          (fill_valid),
    .regs_state          (regs_state),
    .regs_restart        (regs_restart),
    .timing_regs_idle    (timing_regs_idle)
);

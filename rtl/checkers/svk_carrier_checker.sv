// ============================================================================
// svk_carrier_checker.sv : bound assertions for svk_carrier
// ============================================================================

module svk_carrier_checker
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                      clk,
    input logic              [             1:0]      input_slot_valid,
    input logic                                      rst_n,
    input logic                                      timing_carrier_valid,
    input logic                                      timing_carrier_ready,
    input svk_interp_item_t                          timing_carrier_item,
    input logic                                      carrier_resolver_valid,
    input logic                                      carrier_resolver_ready,
    input svk_soft_item_t                            carrier_resolver_item,
    input logic              [NUM_CARRIERS-1:0]      carrier_acq_request,
    input logic              [NUM_CARRIERS-1:0]      carrier_acq_request_parity,
    input logic              [NUM_CARRIERS-1:0]      preload_parity,
    input logic              [NUM_CARRIERS-1:0]      carrier_acq_preloaded,
    input logic              [NUM_CARRIERS-1:0]      decoding,
    input logic              [NUM_CARRIERS-1:0]      carrier_timing_lock,
    input svk_carrier_lock_e [NUM_CARRIERS-1:0]      lock_state,
    input logic              [NUM_CARRIERS-1:0]      carrier_regs_lock,
    input logic              [NUM_CARRIERS-1:0]      carrier_regs_lock_lost,
    input logic              [NUM_CARRIERS-1:0]      regs_restart,
    input logic                                      issue_c0,
    input svk_carrier_t                              issue_carrier_c0,
    input logic              [             5:1]      stage_valid,
    input svk_carrier_t      [             5:1]      stage_carrier,
    input logic                                      push_c6,
    input svk_carrier_t                              push_carrier_c6,
    input logic                                      push_parity_c6,
    input logic                                      push_ready,
    input logic              [             3:0]      output_level,
    input logic              [NUM_CARRIERS-1:0][3:0] queued_items,
    input logic              [NUM_CARRIERS-1:0][3:0] stale_items
);

  localparam int unsigned OUTPUT_DEPTH = 8;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    carrier_resolver_valid && !carrier_resolver_ready |=> carrier_resolver_valid &&
                                                          $stable(
      carrier_resolver_item
  ));

  a_preload_parity_known :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_resolver_valid |-> !$isunknown(
      carrier_resolver_item.preload_parity
  ));

  a_quarter_turn_known :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_resolver_valid |-> !$isunknown(
      carrier_resolver_item.quarter_turn
  ));

  // Input buffer slots fill from the head
  a_input_slots_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) input_slot_valid[1] |-> input_slot_valid[0]);

  a_input_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) timing_carrier_ready == !input_slot_valid[1]);

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_carrier_valid && !timing_carrier_ready |=> timing_carrier_valid && $stable(
      timing_carrier_item
  ));

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  a_output_level :
  assert property (@(posedge clk) disable iff (!rst_n) output_level <= 4'(OUTPUT_DEPTH));

  a_output_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_c6 |-> push_ready);

  // Per-carrier counts add up to the queue level
  logic [7:0] queued_total;

  always_comb begin
    queued_total = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      queued_total = queued_total + 8'(queued_items[c]);
    end
  end

  a_queued_total :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total == 8'(output_level));

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_stale
    a_stale_within_queued :
    assert property (@(posedge clk) disable iff (!rst_n) stale_items[c] <= queued_items[c]);
  end

  // ==========================================================================
  // One symbol per carrier before retire
  // ==========================================================================
  for (genvar stage = 1; stage <= 5; stage++) begin : g_stage
    a_single_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_c0 && stage_valid[stage] |-> (stage_carrier[stage] != issue_carrier_c0));
  end

  // ==========================================================================
  // Lock events
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) lock_state[c] != svk_carrier_lock_e'(2'd3));

    a_lock_is_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_lock[c] == (lock_state[c] == LOCK_LOCKED));

    a_loss_requests_unless_decoding :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_lock_lost[c] |-> carrier_acq_request[c] == !$past(
        decoding[c]
    ));

    a_timing_closed_when_tracking :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_timing_lock[c] |-> lock_state[c] != LOCK_ACQUIRE);

    a_request_enters_acquire :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_acq_request[c] |-> lock_state[c] == LOCK_ACQUIRE);

    a_request_from_tracking :
    assert property (@(posedge clk) disable iff (!rst_n) carrier_acq_request[c] |-> $past(
        lock_state[c] != LOCK_ACQUIRE
    ));

    a_preload_leaves_acquire :
    assert property (@(posedge clk) disable iff (!rst_n) carrier_acq_preloaded[c] && !$past(
        regs_restart[c]
    ) |-> lock_state[c] != LOCK_ACQUIRE);

    // No later symbol of the carrier can pass its preload before this one leaves
    a_push_parity_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_c6 && push_carrier_c6 == CARRIER_BITS'(c) |-> push_parity_c6 == preload_parity[c]);

    // One symbol of a carrier is in flight, so its own requests are never stale
    a_request_parity_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_acq_request[c] |-> carrier_acq_request_parity[c] == preload_parity[c]);

    a_request_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_acq_request[c] |=> !carrier_acq_request[c]);

    a_loss_after_lock :
    assert property (@(posedge clk) disable iff (!rst_n) carrier_regs_lock_lost[c] |-> $past(
        carrier_regs_lock[c]
    ) && !carrier_regs_lock[c]);

    a_loss_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_lock_lost[c] |=> !carrier_regs_lock_lost[c]);

    a_restart_clears_lock :
    assert property (@(posedge clk) disable iff (!rst_n) regs_restart[c] |=> !carrier_regs_lock[c]);

    c_loss_while_decoding :
    cover property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_lock_lost[c] && !carrier_acq_request[c]);
  end

endmodule

bind svk_carrier svk_carrier_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk(clk),
    .input_slot_valid(input_slot_valid),
    .rst_n(rst_n),
    .timing_carrier_valid(timing_carrier_valid),
    .timing_carrier_ready(timing_carrier_ready),
    .timing_carrier_item(timing_carrier_item),
    .carrier_resolver_valid(carrier_resolver_valid),
    .carrier_resolver_ready(carrier_resolver_ready),
    .carrier_resolver_item(carrier_resolver_item),
    .carrier_acq_request(carrier_acq_request),
    .carrier_acq_request_parity(carrier_acq_request_parity),
    .preload_parity(preload_parity_q),
    .carrier_acq_preloaded(carrier_acq_preloaded),
    .decoding(u_estimator.decoding_q),
    .carrier_timing_lock(carrier_timing_lock),
    .lock_state(u_estimator.lock_state_q),
    .carrier_regs_lock(carrier_regs_lock),
    .carrier_regs_lock_lost(carrier_regs_lock_lost),
    .regs_restart(regs_restart),
    .issue_c0(issue_c0),
    .issue_carrier_c0(symbol_item.tag.carrier),
    .stage_valid({
      control[5].valid, control[4].valid, control[3].valid, control[2].valid, control[1].valid
    }),
    .stage_carrier({
      control[5].tag.carrier,
      control[4].tag.carrier,
      control[3].tag.carrier,
      control[2].tag.carrier,
      control[1].tag.carrier
    }),
    .push_c6(push_c6),
    .push_carrier_c6(control[6].tag.carrier),
    .push_parity_c6(soft_item_c6.preload_parity),
    .push_ready(output_push_ready),
    .output_level(output_level),
    .queued_items(queued_items),
    .stale_items(stale_items)
);

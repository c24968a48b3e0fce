// ============================================================================
// svk_carrier_checker.sv : bound assertions for svk_carrier
// ============================================================================

module svk_carrier_checker
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        timing_carrier_valid,
    input logic                                        timing_carrier_ready,
    input svk_interp_item_t                            timing_carrier_item,
    input logic                                        carrier_resolver_valid,
    input logic                                        carrier_resolver_ready,
    input svk_soft_item_t                              carrier_resolver_item,
    input logic                [NUM_CARRIERS-1:0]      carrier_acq_request,
    input logic                [NUM_CARRIERS-1:0]      carrier_acq_request_parity,
    input logic                [NUM_CARRIERS-1:0]      preload_parity,
    input logic                [NUM_CARRIERS-1:0]      carrier_acq_preloaded,
    input logic                [NUM_CARRIERS-1:0]      decoding,
    input logic                [NUM_CARRIERS-1:0]      carrier_timing_lock,
    input svk_carrier_lock_e   [NUM_CARRIERS-1:0]      lock_state,
    input logic                [NUM_CARRIERS-1:0]      carrier_regs_lock,
    input logic                [NUM_CARRIERS-1:0]      carrier_regs_lock_lost,
    input logic                [NUM_CARRIERS-1:0]      regs_restart,
    input logic                                        symbol_valid_c0,
    input logic                                        credit_ok_c0,
    input logic                                        drop_c0,
    input logic                                        stale_c0,
    input logic                                        issue_c0,
    input svk_carrier_t                                issue_carrier_c0,
    input logic                [             6:1]      stage_valid,
    input svk_carrier_t        [             6:1]      stage_carrier,
    input logic                                        eight_phase_c5,
    input logic                                        decide_c5,
    input wide_rail_t                                  costas_c5,
    input wide_rail_t                                  amplitude_c5,
    input logic signed         [SYMBOL_WIDTH+1:0]      metric_c5,
    input svk_carrier_config_t [NUM_CARRIERS-1:0]      regs_config,
    input svk_carrier_t                                carrier_c9,
    input svk_soft_t           [ SOFT_VALUES-1:0]      soft_values_c9,
    input logic                                        push_c9,
    input logic                                        push_parity_c9,
    input logic                                        push_ready,
    input logic                [             3:0]      output_level,
    input logic                [NUM_CARRIERS-1:0][3:0] queued_items,
    input logic                [NUM_CARRIERS-1:0][3:0] stale_items,
    input logic                                        turn_item_c6,
    input logic                                        turn_decision_c6,
    input logic                [TURN_SCORE_BITS-1:0]   turn_score_next_c6,
    // Positions of the stages that the burst properties look at
    /* verilator lint_off UNUSEDSIGNAL */
    input svk_carrier_burst_t  [             9:1]      burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                [NUM_CARRIERS-1:0]      burst_lock,
    input logic                                        burst_late_c0,
    input svk_carrier_t                                burst_carrier_c0,
    input logic                                        burst_current_c6,
    input svk_carrier_t                                burst_carrier_c6,
    input logic                [NUM_CARRIERS-1:0]      carrier_timing_abandon,
    input logic                [NUM_CARRIERS-1:0]      carrier_regs_burst_abandoned,
    input logic                [NUM_CARRIERS-1:0]      carrier_regs_burst_confirmed
);

  localparam int unsigned OUTPUT_DEPTH = 11;
  localparam int signed PHASE_ERROR_LIMIT = 17736;
  localparam int signed SOFT_MAX = (1 <<< (SOFT_WIDTH - 1)) - 1;
  localparam int signed SOFT_MIN = -(1 <<< (SOFT_WIDTH - 1));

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
  assert property (@(posedge clk) disable iff (!rst_n) push_c9 |-> push_ready);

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
  // Issue
  // ==========================================================================
  // The queue offers a symbol only when its carrier is free, and every
  // modulation issues at one symbol a clock, so the output credit is the
  // only other condition
  a_issue_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    symbol_valid_c0 && !stale_c0 && (credit_ok_c0 || drop_c0) |-> issue_c0 || drop_c0);

  a_issue_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_c0 |-> symbol_valid_c0 && !stale_c0 && credit_ok_c0);

  // One symbol per carrier before retire
  for (genvar stage = 1; stage <= 6; stage++) begin : g_stage
    a_single_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_c0 && stage_valid[stage] |-> (stage_carrier[stage] != issue_carrier_c0));
  end

  // ==========================================================================
  // Decision and soft stages
  // ==========================================================================
  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;

  svk_modulation_e modulation_c9;

  assign modulation_c9 = regs_config[CARRIER_INDEX_BITS'(carrier_c9)].modulation;

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[5] |-> !$isunknown(
      {decide_c5, costas_c5, amplitude_c5, metric_c5}
  ));

  // The 8PSK error needs no saturation and the amplitude is a projection
  a_phase_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[5] && eight_phase_c5 && !burst[5].tail |->
    (int'(costas_c5) <= PHASE_ERROR_LIMIT) && (int'(costas_c5) >= -PHASE_ERROR_LIMIT) &&
    (amplitude_c5 >= 0));

  // The other modulations take a magnitude or the mean of two
  a_amplitude_sign :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[5] && !eight_phase_c5 |->
    (amplitude_c5 >= 0));

  a_soft_known :
  assert property (@(posedge clk) disable iff (!rst_n) push_c9 |-> !$isunknown(soft_values_c9));

  for (genvar slot = 0; slot < SOFT_VALUES; slot++) begin : g_slot
    a_soft_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) push_c9 |->
      (int'(soft_values_c9[slot]) <= SOFT_MAX) && (int'(soft_values_c9[slot]) >= SOFT_MIN));
  end

  a_soft_unused_slots_zero :
  assert property (@(posedge clk) disable iff (!rst_n) push_c9 && (modulation_c9 != MOD_8PSK) |->
    (soft_values_c9[SOFT_VALUES-1:SOFT_SLOT_Q+1] == '0) &&
    ((modulation_c9 != MOD_BPSK) || (soft_values_c9[SOFT_SLOT_Q] == '0)));

  c_eight_decision :
  cover property (@(posedge clk) disable iff (!rst_n) push_c9 && (modulation_c9 == MOD_8PSK));

  // ==========================================================================
  // Lock events
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) lock_state[c] != svk_carrier_lock_e'(2'd3));

    a_lock_is_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_lock[c] == ((lock_state[c] == LOCK_LOCKED) || burst_lock[c]));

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
      push_c9 && carrier_c9 == CARRIER_BITS'(c) |-> push_parity_c9 == preload_parity[c]);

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

  // ==========================================================================
  // Burst carriers
  // ==========================================================================
  a_burst_tail_silent :
  assert property (@(posedge clk) disable iff (!rst_n) push_c9 |-> !burst[9].tail);

  a_burst_payload_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_current_c6 && !burst[6].tail |-> burst_lock[CARRIER_INDEX_BITS'(burst_carrier_c6)]);

  // A burst opens with the issue of its first symbol and is decided once, at
  // tail 31, or at once when its first symbol comes late
  logic [NUM_CARRIERS-1:0] burst_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open <= '0;
    end else begin
      burst_open <= (burst_open & ~carrier_regs_burst_confirmed & ~carrier_regs_burst_abandoned &
                     ~regs_restart);
      if (burst_current_c6 && burst[6].first) begin
        burst_open[CARRIER_INDEX_BITS'(burst_carrier_c6)] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_burst
    a_burst_no_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_acq_request[c] |-> !regs_config[c].burst_mode);

    a_burst_lock_only_burst :
    assert property (@(posedge clk) disable iff (!rst_n) burst_lock[c] |-> regs_config[c].burst_mode);

    a_burst_abandon_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_timing_abandon[c] == carrier_regs_burst_abandoned[c]);

    a_burst_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(carrier_regs_burst_confirmed[c] && carrier_regs_burst_abandoned[c]));

    a_burst_confirm_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_regs_burst_confirmed[c] |-> burst_open[c]);

    a_burst_abandon_once :
    assert property (@(posedge clk) disable iff (!rst_n) carrier_regs_burst_abandoned[c] |->
      burst_open[c] || $past(burst_late_c0 && (burst_carrier_c0 == CARRIER_BITS'(c))));

    a_burst_open_decided :
    assert property (@(posedge clk) disable iff (!rst_n)
      burst_current_c6 && burst[6].first && (burst_carrier_c6 == CARRIER_BITS'(c)) |->
      !burst_open[c] || carrier_regs_burst_confirmed[c] || carrier_regs_burst_abandoned[c]);

    c_burst_confirmed :
    cover property (@(posedge clk) disable iff (!rst_n) carrier_regs_burst_confirmed[c]);

    c_burst_abandoned :
    cover property (@(posedge clk) disable iff (!rst_n) carrier_regs_burst_abandoned[c]);
  end

  // ==========================================================================
  // Quarter-turn score
  // ==========================================================================
  a_turn_score_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_item_c6 && !turn_decision_c6 |-> turn_score_next_c6 == '0);

endmodule

bind svk_carrier svk_carrier_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .SOFT_WIDTH  (SOFT_WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .timing_carrier_valid(timing_carrier_valid),
    .timing_carrier_ready(timing_carrier_ready),
    .timing_carrier_item(timing_carrier_item),
    .carrier_resolver_valid(carrier_resolver_valid),
    .carrier_resolver_ready(carrier_resolver_ready),
    .carrier_resolver_item(carrier_resolver_item),
    .carrier_acq_request(carrier_acq_request),
    .carrier_acq_request_parity(carrier_acq_request_parity),
    .preload_parity(u_parity.preload_parity_q),
    .carrier_acq_preloaded(carrier_acq_preloaded),
    .decoding(u_estimator.decoding_q),
    .carrier_timing_lock(carrier_timing_lock),
    .lock_state(u_estimator.lock_state_q),
    .carrier_regs_lock(carrier_regs_lock),
    .carrier_regs_lock_lost(carrier_regs_lock_lost),
    .regs_restart(regs_restart),
    .symbol_valid_c0(symbol_valid),
    .credit_ok_c0(credit_ok_c0),
    .drop_c0(drop_c0),
    .stale_c0(stale_c0),
    .issue_c0(issue_c0),
    .issue_carrier_c0(symbol_item.tag.carrier),
    .stage_valid({
      control[6].valid,
      control[5].valid,
      control[4].valid,
      control[3].valid,
      control[2].valid,
      control[1].valid
    }),
    .stage_carrier({
      control[6].tag.carrier,
      control[5].tag.carrier,
      control[4].tag.carrier,
      control[3].tag.carrier,
      control[2].tag.carrier,
      control[1].tag.carrier
    }),
    .eight_phase_c5(u_decision.eight_phase_c5),
    .decide_c5(decide_c5),
    .costas_c5(costas_c5),
    .amplitude_c5(amplitude_c5),
    .metric_c5(metric_c5),
    .regs_config(config_q),
    .carrier_c9(control[9].tag.carrier),
    .soft_values_c9(soft_item_c9.soft_values),
    .push_c9(push_c9),
    .push_parity_c9(soft_item_c9.preload_parity),
    .push_ready(u_output.output_push_ready),
    .output_level(u_output.output_level),
    .queued_items(u_output.queued_items),
    .stale_items(u_output.stale_items),
    .turn_item_c6(control[6].valid && !stale_c6),
    .turn_decision_c6(decide_c6 && oqpsk_c6),
    .turn_score_next_c6(back_next_c6.turn_score),
    .burst(burst),
    .burst_lock(burst_lock),
    .burst_late_c0(u_burst.late_c0),
    .burst_carrier_c0(svk_carrier_t'(carrier_c0)),
    .burst_current_c6(u_burst.current_c6),
    .burst_carrier_c6(svk_carrier_t'(u_burst.carrier_c6)),
    .carrier_timing_abandon(carrier_timing_abandon),
    .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
    .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed)
);

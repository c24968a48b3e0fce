// ============================================================================
// svk_filter_engine_checker.sv : filter engine assertions
// ============================================================================

module svk_filter_engine_checker
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,
    input logic               [NUM_CARRIERS-1:0] tuner_engine_valid,
    input logic                                  regs_engine_norm_valid,
    input logic                                  engine_regs_norm_valid,
    input svk_carrier_t                          engine_regs_norm_carrier,
    input logic               [NUM_CARRIERS-1:0] engine_regs_overrun,
    input logic                                  engine_timing_valid,
    input logic                                  engine_timing_ready,
    input svk_mf_item_t                          engine_timing_item,
    input logic               [NUM_CARRIERS-1:0] engine_regs_idle,

    // matched lane internals
    input logic output_push,
    input logic output_push_ready,
    input logic matched_job_issue,
    input logic matched_norm_issue,
    input logic matched_retire,
    input logic matched_norm_retire,
    input logic matched_norm_offer,
    input logic norm_urgent,
    input logic [1:0] lane_norm_ready,
    input logic matched_window_forward,
    input svk_carrier_t matched_issue_carrier,
    input logic [NUM_CARRIERS-1:0] matched_window_valid,

    // idle counters
    input logic [NUM_CARRIERS-1:0][6:0] idle_held,
    input logic [NUM_CARRIERS-1:0][6:0] idle_stale
);

  localparam int unsigned MATCHED_LATENCY = 12;

  // A window word read in the clock its first write-back completes
  logic matched_window_forward_cold;

  always_comb begin
    matched_window_forward_cold = 1'b0;
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (32'(matched_issue_carrier) == carrier) begin
        matched_window_forward_cold = !matched_window_valid[carrier];
      end
    end
  end
  localparam int unsigned MATCHED_NORM_LATENCY = 10;

  // --------------------------------------------------------------------------
  // Output stream
  // --------------------------------------------------------------------------
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_timing_valid && !engine_timing_ready |=>
      engine_timing_valid && $stable(
      engine_timing_item
  ))
  else $error("output item changed or withdrawn before it was accepted");

  a_output_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_timing_valid |-> 32'(engine_timing_item.tag.carrier) < NUM_CARRIERS)
  else $error("output carrier out of range");

  // A newly offered item was current in the previous clock, and is still
  // current unless the run state of its carrier changes in this clock
  svk_carrier_state_t [NUM_CARRIERS-1:0] state_previous;

  always_ff @(posedge clk) begin
    state_previous <= regs_state;
  end

  a_output_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) engine_timing_valid && !$past(
      engine_timing_valid && !engine_timing_ready
  ) |-> state_previous[engine_timing_item.tag.carrier].enable &&
      (state_previous[engine_timing_item.tag.carrier].epoch == engine_timing_item.tag.epoch) &&
      ((regs_state[engine_timing_item.tag.carrier] !=
        state_previous[engine_timing_item.tag.carrier]) ||
       (regs_state[engine_timing_item.tag.carrier].enable &&
        (regs_state[engine_timing_item.tag.carrier].epoch == engine_timing_item.tag.epoch))))
  else $error("stale or disabled item newly offered");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {engine_timing_valid, engine_regs_norm_valid, engine_regs_overrun, engine_regs_idle}
  ))
  else $error("control output unknown");

  // --------------------------------------------------------------------------
  // Queues never fill behind their credits
  // --------------------------------------------------------------------------
  a_output_queue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) output_push |-> output_push_ready)
  else $error("output queue overflow");

  // --------------------------------------------------------------------------
  // Fixed pipeline latencies
  // --------------------------------------------------------------------------
  a_matched_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    matched_job_issue |-> ##MATCHED_LATENCY matched_retire)
  else $error("matched-filter job did not retire after its latency");

  a_matched_norm_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    matched_norm_issue |-> ##MATCHED_NORM_LATENCY matched_norm_retire)
  else $error("matched-filter norm job did not answer after its latency");

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    a_overrun_cause :
    assert property (@(posedge clk) disable iff (!rst_n) engine_regs_overrun[carrier] |-> $past(
        tuner_engine_valid[carrier] && regs_state[carrier].enable && !regs_restart[carrier]
    ))
    else $error("overrun without an accepted sample");

    a_stale_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) idle_stale[carrier] <= idle_held[carrier])
    else $error("stale count above held count");

    a_idle_definition :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_regs_idle[carrier] == (idle_stale[carrier] == '0))
    else $error("idle output disagrees with the stale count");

    a_restart_drains :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        !engine_regs_idle[carrier]
    ) |-> $past(
        regs_restart[carrier]
    ))
    else $error("idle fell without a restart");
  end

  a_norm_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_regs_norm_valid |-> 32'(engine_regs_norm_carrier) < NUM_CARRIERS)
  else $error("norm answer carrier out of range");

  a_matched_norm_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
    matched_norm_offer && norm_urgent |-> matched_norm_issue)
  else $error("urgent matched-filter norm job not issued");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_timing_valid && !engine_timing_ready ##1 engine_timing_valid && engine_timing_ready);
  c_norm_request :
  cover property (@(posedge clk) disable iff (!rst_n) regs_engine_norm_valid);
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) |engine_regs_overrun);
  c_matched_window_forward :
  cover property (@(posedge clk) disable iff (!rst_n) matched_window_forward);
  c_matched_window_forward_cold :
  cover property (@(posedge clk) disable iff (!rst_n)
    matched_window_forward && matched_window_forward_cold);

  // --------------------------------------------------------------------------
  // Counts for the unit testbench
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && matched_window_forward) begin
      svk_engine_checker_pkg::note_matched_forward(matched_window_forward_cold);
    end
    if (rst_n && norm_urgent && (|lane_norm_ready)) begin
      svk_engine_checker_pkg::note_urgent_norm_job();
    end
  end

endmodule

bind svk_filter_engine svk_filter_engine_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_state(regs_state),
    .regs_restart(regs_restart),
    .tuner_engine_valid(tuner_engine_valid),
    .regs_engine_norm_valid(regs_engine_norm_valid),
    .engine_regs_norm_valid(engine_regs_norm_valid),
    .engine_regs_norm_carrier(engine_regs_norm_carrier),
    .engine_regs_overrun(engine_regs_overrun),
    .engine_timing_valid(engine_timing_valid),
    .engine_timing_ready(engine_timing_ready),
    .engine_timing_item(engine_timing_item),
    .engine_regs_idle(engine_regs_idle),
    .output_push(u_matched.output_push),
    .output_push_ready(u_matched.output_push_ready),
    .matched_job_issue(u_matched.issue_job),
    .matched_norm_issue(u_matched.matched_norm_ready),
    .matched_retire(u_matched.retire_valid),
    .matched_norm_retire(u_matched.matched_norm_valid),
    .matched_norm_offer(u_matched.norm_matched_valid),
    .norm_urgent(u_norm.norm_urgent),
    .lane_norm_ready(lane_norm_ready),
    .matched_window_forward(
        u_matched.u_datapath.p0_valid && u_matched.u_datapath.writeback_enable &&
        (u_matched.u_datapath.p1_tag.tag.carrier == u_matched.u_datapath.p0_tag.tag.carrier)
    ),
    .matched_issue_carrier(u_matched.u_datapath.p0_tag.tag.carrier),
    .matched_window_valid(u_matched.u_datapath.window_valid),
    .idle_held(u_idle.held),
    .idle_stale(u_idle.stale)
);

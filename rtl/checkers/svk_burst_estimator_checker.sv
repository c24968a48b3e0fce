// ============================================================================
// svk_burst_estimator_checker.sv : bound assertions for svk_burst_estimator
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_burst_estimator_checker
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input svk_carrier_state_t      [NUM_CARRIERS-1:0]      regs_state,
    input logic                                            detection_valid,
    input svk_burst_detection_t                            detection,
    input logic                                            window_read_enable,
    input logic                                            burst_timing_valid,
    input svk_burst_handoff_item_t                         burst_timing_item,
    input logic                                            burst_regs_status_valid,
    input svk_burst_status_t                               burst_regs_status,
    input logic                    [NUM_CARRIERS-1:0]      estimator_busy,
    input logic                    [       LATENCY:1]      stage_valid,
    input svk_carrier_t                                    carrier_e57,
    input logic                    [NUM_CARRIERS-1:0][3:0] busy_count
);

  // Detections seen by the checker, oldest at the top
  logic [LATENCY:1] detection_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detection_seen <= '0;
    end else begin
      detection_seen <= {detection_seen[LATENCY-1:1], detection_valid};
    end
  end

  // ==========================================================================
  // Initiation interval
  // ==========================================================================
  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) detection_valid |-> !$past(
      detection_valid, 1
  ) && !$past(
      detection_valid, 2
  ) && !$past(
      detection_valid, 3
  ));

  a_detection_known :
  assert property (@(posedge clk) disable iff (!rst_n) detection_valid |-> !$isunknown(detection));

  a_read_follows_detection :
  assert property (@(posedge clk) disable iff (!rst_n) window_read_enable == $past(
      detection_valid
  ));

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  a_item_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> detection_seen[LATENCY]);

  a_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[LATENCY:1] == detection_seen);

  // An item leaves only with the epoch its carrier had in the clock before
  svk_carrier_state_t [NUM_CARRIERS-1:0] state_before;

  always_ff @(posedge clk) begin
    state_before <= regs_state;
  end

  a_item_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> state_before[burst_timing_item.tag.carrier].epoch
                           == burst_timing_item.tag.epoch);

  a_status_with_item :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_regs_status_valid == burst_timing_valid);

  a_status_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> burst_regs_status.carrier == burst_timing_item.tag.carrier);

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) burst_timing_valid |-> !$isunknown(
      burst_timing_item
  ) && !$isunknown(
      burst_regs_status
  ));

  // ==========================================================================
  // Busy flags
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_busy_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      detection_valid && detection.tag.carrier == svk_carrier_t'(c) |=> estimator_busy[c]);

    a_busy_item :
    assert property (@(posedge clk) disable iff (!rst_n)
      burst_timing_valid && burst_timing_item.tag.carrier == svk_carrier_t'(c)
      |-> estimator_busy[c]);

    a_busy_fall :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        estimator_busy[c]
    ) |-> $past(
        detection_seen[LATENCY]
    ) && $past(
        carrier_e57
    ) == svk_carrier_t'(c));

    a_busy_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        estimator_busy[c]
    ) |-> $past(
        detection_valid
    ) && $past(
        detection.tag.carrier
    ) == svk_carrier_t'(c));

    // Fifteen detections of one carrier fit in the pipeline only when the
    // oldest leaves in the clock in which the next one enters
    a_busy_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      detection_valid && detection.tag.carrier == svk_carrier_t'(c)
      && !(detection_seen[LATENCY] && carrier_e57 == svk_carrier_t'(c))
      |-> busy_count[c] != 4'hf);
  end

endmodule

bind svk_burst_estimator svk_burst_estimator_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_state             (regs_state),
    .detection_valid        (detection_valid),
    .detection              (detection),
    .window_read_enable     (window_read_enable),
    .burst_timing_valid     (burst_timing_valid),
    .burst_timing_item      (burst_timing_item),
    .burst_regs_status_valid(burst_regs_status_valid),
    .burst_regs_status      (burst_regs_status),
    .estimator_busy         (estimator_busy),
    .stage_valid            (stage_valid[LATENCY:1]),
    .carrier_e57            (context_hop[CONTEXT_HOPS-1].tag.carrier),
    .busy_count             (u_handoff.busy_count)
);

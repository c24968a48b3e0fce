// ============================================================================
// svk_burst_estimator_checker.sv : bound assertions for svk_burst_estimator
// ============================================================================

module svk_burst_estimator_checker
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            detection_valid,
    input svk_burst_detection_t            detection,
    input logic                            window_read_enable,
    input logic                            burst_timing_valid,
    input svk_burst_handoff_item_t         burst_timing_item,
    input logic                            burst_regs_status_valid,
    input svk_burst_status_t               burst_regs_status,
    input logic [NUM_CARRIERS-1:0]         estimator_busy,
    input logic [LATENCY:0]                stage_valid,
    input svk_burst_context_t              context_e57,
    input logic [NUM_CARRIERS-1:0][3:0]    busy_count
);

  // ==========================================================================
  // Initiation interval
  // ==========================================================================
  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection_valid |-> !$past(detection_valid, 1) && !$past(detection_valid, 2)
                        && !$past(detection_valid, 3));

  a_detection_known :
  assert property (@(posedge clk) disable iff (!rst_n) detection_valid |-> !$isunknown(detection));

  a_read_follows_detection :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_read_enable == $past(detection_valid));

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  a_item_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> $past(detection_valid, LATENCY));

  a_status_with_item :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_regs_status_valid == burst_timing_valid);

  a_status_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> burst_regs_status.carrier == burst_timing_item.tag.carrier);

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_timing_valid |-> !$isunknown(burst_timing_item) && !$isunknown(burst_regs_status));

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
    assert property (@(posedge clk) disable iff (!rst_n)
      $fell(estimator_busy[c]) |-> $past(stage_valid[LATENCY])
                                   && $past(context_e57.tag.carrier) == svk_carrier_t'(c));

    a_busy_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(estimator_busy[c]) |-> $past(detection_valid)
                                   && $past(detection.tag.carrier) == svk_carrier_t'(c));

    a_busy_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      detection_valid && detection.tag.carrier == svk_carrier_t'(c) |-> busy_count[c] != 4'hf);
  end

endmodule

bind svk_burst_estimator svk_burst_estimator_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .detection_valid        (detection_valid),
    .detection              (detection),
    .window_read_enable     (window_read_enable),
    .burst_timing_valid     (burst_timing_valid),
    .burst_timing_item      (burst_timing_item),
    .burst_regs_status_valid(burst_regs_status_valid),
    .burst_regs_status      (burst_regs_status),
    .estimator_busy         (estimator_busy),
    .stage_valid            (stage_valid),
    .context_e57            (context_hop[CONTEXT_HOPS-1]),
    .busy_count             (u_handoff.busy_count)
);

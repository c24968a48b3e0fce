// ============================================================================
// svk_engine_prefilter_lane_checker.sv : prefilter lane assertions
// ============================================================================

module svk_engine_prefilter_lane_checker
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned LANE          = 0,
    parameter int unsigned LANE_CARRIERS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [LANE_CARRIERS-1:0] input_lane_valid,
    input logic [LANE_CARRIERS-1:0] lane_input_ready,
    input logic issue_valid,
    input logic carrier_issue,
    input logic retire_valid,
    input logic buffer_push,
    input logic [BUFFER_COUNT_BITS-1:0] push_count,
    input logic queue_push,
    input logic queue_push_ready,
    input logic norm_lane_valid,
    input logic norm_lane_urgent,
    input logic lane_norm_ready,
    input logic [LANE_CARRIERS-1:0][PREFILTER_STAGES-2:0][BUFFER_COUNT_BITS-1:0] buffer_count,
    input logic [LANE_CARRIERS-1:0][PREFILTER_STAGES-2:0][BUFFER_COUNT_BITS-1:0] inflight,
    input logic window_forward,
    input logic window_forward_cold
);

  localparam int unsigned PREFILTER_LATENCY = 7;

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_issue |-> !lane_norm_ready)
  else $error("carrier job and norm job in one slot");

  a_input_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      lane_input_ready
  ) && ((lane_input_ready & ~input_lane_valid) == '0))
  else $error("input FIFO popped while empty, or two popped");

  a_input_pop_issue :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_input_ready |-> carrier_issue)
  else $error("input FIFO popped without a job");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> ##PREFILTER_LATENCY retire_valid)
  else $error("prefilter job did not retire after its latency");

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_buffer_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_push |-> 32'(push_count) < BUFFER_DEPTH)
  else $error("stage buffer overflow");

  a_queue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("matched-filter queue overflow");

  for (genvar carrier = 0; carrier < LANE_CARRIERS; carrier++) begin : g_carrier
    for (genvar index = 0; index < PREFILTER_STAGES - 1; index++) begin : g_buffer
      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        buffer_count[carrier][index] != '0 || inflight[carrier][index] != '0 |->
          32'(buffer_count[carrier][index]) <= BUFFER_DEPTH &&
          32'(inflight[carrier][index]) <= BUFFER_DEPTH)
      else $error("stage buffer or in-flight count out of range");
    end
  end

  // --------------------------------------------------------------------------
  // Norm jobs
  // --------------------------------------------------------------------------
  a_norm_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_lane_valid && norm_lane_urgent |-> lane_norm_ready)
  else $error("urgent norm job not issued");

  a_norm_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_lane_valid && !lane_norm_ready |-> ##[1:NORM_PATIENCE + 1] lane_norm_ready)
  else $error("norm job waited past its patience");

  c_norm_waits :
  cover property (@(posedge clk) disable iff (!rst_n) norm_lane_valid && !lane_norm_ready);

  // --------------------------------------------------------------------------
  // Window word read while written
  // --------------------------------------------------------------------------
  c_window_forward :
  cover property (@(posedge clk) disable iff (!rst_n) window_forward);
  c_window_forward_cold :
  cover property (@(posedge clk) disable iff (!rst_n) window_forward && window_forward_cold);

  always @(posedge clk) begin
    if (rst_n && window_forward) begin
      svk_engine_checker_pkg::note_prefilter_forward(1'(LANE), window_forward_cold);
    end
  end

endmodule

bind svk_engine_prefilter_lane svk_engine_prefilter_lane_checker #(
    .LANE         (LANE),
    .LANE_CARRIERS(LANE_CARRIERS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .input_lane_valid(input_lane_valid),
    .lane_input_ready(lane_input_ready),
    .issue_valid(issue_valid),
    .carrier_issue(carrier_issue),
    .retire_valid(retire_valid),
    .buffer_push(buffer_push),
    .push_count(push_count),
    .queue_push(queue_push),
    .queue_push_ready(queue_push_ready),
    .norm_lane_valid(norm_lane_valid),
    .norm_lane_urgent(norm_lane_urgent),
    .lane_norm_ready(lane_norm_ready),
    .buffer_count(buffer_count),
    .inflight(inflight),
    .window_forward(
        u_datapath.p0_valid && u_datapath.writeback_enable &&
        (u_datapath.p1_address == u_datapath.p0_address)
    ),
    .window_forward_cold(!u_datapath.window_valid[u_datapath.p0_address])
);

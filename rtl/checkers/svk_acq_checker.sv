// ============================================================================
// svk_acq_checker.sv : acquisition engine assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_acq_checker
  import svk_pkg::*;
  import svk_acq_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] acq_request,
    input logic               [NUM_CARRIERS-1:0] regs_acq_request,
    input logic               [NUM_CARRIERS-1:0] carrier_acq_request,
    input logic               [NUM_CARRIERS-1:0] carrier_acq_request_parity,
    input logic               [NUM_CARRIERS-1:0] resolver_acq_request,
    input logic               [NUM_CARRIERS-1:0] resolver_acq_request_parity,
    input logic               [NUM_CARRIERS-1:0] preload_parity,
    input logic                                  acq_carrier_valid,
    input svk_preload_item_t                     acq_carrier_item,
    input logic                                  acq_regs_result_valid,
    input svk_acq_result_t                       acq_regs_result,
    input logic                                  acq_regs_busy,
    input svk_carrier_t                          acq_regs_carrier,
    input logic                                  job_eighth_power,
    input logic               [NUM_CARRIERS-1:0] acq_regs_idle,
    input logic               [NUM_CARRIERS-1:0] pending,
    input logic               [NUM_CARRIERS-1:0] preloading,
    input logic               [NUM_CARRIERS-1:0] serving,
    input logic               [NUM_CARRIERS-1:0] grant,
    input logic                                  job_abort,
    input logic                                  frame_done,
    input logic                                  pass_active,
    input logic                                  peak_valid,
    input logic                                  spectrum_write,
    input logic               [    FFT_BITS-1:0] spectrum_position,
    input logic               [   ACC_WIDTH-1:0] spectrum_sum,
    input logic signed        [  CORR_WIDTH-1:0] fold_correlation,
    input logic                                  frame_write,
    input logic                                  moment_valid
);

  localparam logic signed [BIN_WIDTH-1:0] LARGEST_BIN = 514;
  localparam logic signed [BIN_WIDTH-1:0] LOWEST_BIN = -514;
  localparam logic signed [BIN_WIDTH-1:0] FOLD_HIGH = 511;
  localparam logic signed [BIN_WIDTH-1:0] FOLD_LOW = -512;

  logic [NUM_CARRIERS-1:0] enabled;
  logic [NUM_CARRIERS-1:0] request_in_service;
  logic [NUM_CARRIERS-1:0] carrier_request_stale;
  logic [NUM_CARRIERS-1:0] resolver_request_stale;

  assign carrier_request_stale  = carrier_acq_request & (carrier_acq_request_parity ^ preload_parity);
  assign resolver_request_stale = resolver_acq_request & (resolver_acq_request_parity ^ preload_parity);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_enabled
    assign enabled[c]            = regs_state[c].enable;
    assign request_in_service[c] = acq_request[c] & (acq_regs_carrier == CARRIER_BITS'(c));
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  a_result_pair :
  assert property (@(posedge clk) disable iff (!rst_n) acq_carrier_valid == acq_regs_result_valid);

  a_result_fields :
  assert property (@(posedge clk) disable iff (!rst_n) acq_carrier_valid |->
                   acq_carrier_item.tag.carrier == acq_regs_result.carrier &&
                   acq_carrier_item.frequency == acq_regs_result.frequency);

  a_result_from_job :
  assert property (@(posedge clk) disable iff (!rst_n) acq_carrier_valid |-> $past(
      acq_regs_busy
  ) && $past(
      acq_regs_carrier
  ) == acq_regs_result.carrier && !acq_regs_busy);

  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n) acq_regs_result_valid |-> $signed(
      acq_regs_result.bin
  ) <= LARGEST_BIN && $signed(
      acq_regs_result.bin
  ) >= LOWEST_BIN);

  // 8PSK steps bins of 2^19, and the job mode holds through the result clock
  a_eighth_word :
  assert property (@(posedge clk) disable iff (!rst_n) acq_regs_result_valid && job_eighth_power |->
                   acq_regs_result.frequency == (PHASE_WIDTH'($signed(
      acq_regs_result.bin
  )) << 19));

  a_peak_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> acq_regs_busy);

  // ==========================================================================
  // Requests and jobs
  // ==========================================================================
  a_grant_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) |-> !acq_regs_busy);

  a_pending_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (pending & ~$past(enabled)) == '0);

  a_preloading_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (preloading & (pending | serving)) == '0);

  a_abort_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |=> !acq_regs_busy);

  // A frame completes at most every 1,024 items, which a pass must outlast
  a_frame_rate :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> !pass_active);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_idle_without_job :
    assert property (@(posedge clk) disable iff (!rst_n) !acq_regs_idle[c] |-> $past(
        acq_regs_busy && acq_regs_carrier == CARRIER_BITS'(c)
    ));

    a_stale_one_clock :
    assert property (@(posedge clk) disable iff (!rst_n) !acq_regs_idle[c] |=> acq_regs_idle[c]);

    a_disabled_never_served :
    assert property (@(posedge clk) disable iff (!rst_n) grant[c] |-> enabled[c]);

    a_preloading_from_result :
    assert property (@(posedge clk) disable iff (!rst_n) preloading[c] && !$past(
        preloading[c]
    ) |-> acq_carrier_valid && acq_carrier_item.tag.carrier == CARRIER_BITS'(c));

    a_no_grant_while_preloading :
    assert property (@(posedge clk) disable iff (!rst_n) preloading[c] |-> !grant[c]);

    // A request from before the carrier's last preload counts for nothing
    a_stale_request_ignored :
    assert property (@(posedge clk) disable iff (!rst_n)
      (carrier_request_stale[c] || resolver_request_stale[c]) && !regs_acq_request[c] &&
      !(carrier_acq_request[c] && !carrier_request_stale[c]) &&
      !(resolver_acq_request[c] && !resolver_request_stale[c]) |-> !acq_request[c]);

    c_stale_request_after_preload :
    cover property (@(posedge clk) disable iff (!rst_n)
      (carrier_request_stale[c] || resolver_request_stale[c]) && !preloading[c] && !pending[c] &&
      !serving[c]);
  end

  // ==========================================================================
  // Observations for the unit testbench
  // ==========================================================================
  // The spectrum copy is written like the accumulator RAM and the other values
  // follow their signals, so the testbench samples them as it would the RTL
  always @(posedge clk) begin
    if (pass_active && spectrum_write) begin
      svk_acq_checker_pkg::spectrum[spectrum_position] <= 64'(spectrum_sum);
    end
  end

  always_comb begin
    svk_acq_checker_pkg::fold_correlation = longint'(fold_correlation);
    svk_acq_checker_pkg::frame_write      = frame_write;
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_fold_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) acq_regs_result_valid && ($signed(
      acq_regs_result.bin
  ) > FOLD_HIGH || $signed(
      acq_regs_result.bin
  ) < FOLD_LOW));

  c_eighth_fold_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) acq_regs_result_valid && job_eighth_power &&
                  ($signed(
      acq_regs_result.bin
  ) > FOLD_HIGH || $signed(
      acq_regs_result.bin
  ) < FOLD_LOW));

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort);

  c_request_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) acq_regs_busy && (request_in_service != '0) && !job_abort);

  c_request_merged_preloading :
  cover property (@(posedge clk) disable iff (!rst_n) (acq_request & preloading) != '0);

  // 8PSK frame moment pipeline
  a_moment_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) moment_valid |-> $past(frame_write));

  c_grant_of_several :
  cover property (@(posedge clk) disable iff (!rst_n) (grant != '0) && !$onehot(pending));

endmodule

bind svk_acq svk_acq_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_state                 (regs_state),
    .acq_request                (acq_request),
    .regs_acq_request           (regs_acq_request),
    .carrier_acq_request        (carrier_acq_request),
    .carrier_acq_request_parity (carrier_acq_request_parity),
    .resolver_acq_request       (resolver_acq_request),
    .resolver_acq_request_parity(resolver_acq_request_parity),
    .preload_parity             (preload_parity_q),
    .acq_carrier_valid          (acq_carrier_valid),
    .acq_carrier_item           (acq_carrier_item),
    .acq_regs_result_valid      (acq_regs_result_valid),
    .acq_regs_result            (acq_regs_result),
    .acq_regs_busy              (acq_regs_busy),
    .acq_regs_carrier           (acq_regs_carrier),
    .job_eighth_power           (job_eighth_power_q),
    .acq_regs_idle              (acq_regs_idle),
    .pending                    (pending_q),
    .preloading                 (preloading_q),
    .serving                    (serving),
    .grant                      (grant),
    .job_abort                  (job_abort),
    .frame_done                 (frame_done),
    .pass_active                (u_pass.pass_active_q),
    .peak_valid                 (peak_valid),
    .spectrum_write             (u_pass.write_window),
    .spectrum_position          (u_pass.write_position),
    .spectrum_sum               (u_pass.sum_q),
    .fold_correlation           (u_pass.correlation_q),
    .frame_write                (u_collect.write_enable),
    .moment_valid               (u_collect.moment_valid_1_q)
);

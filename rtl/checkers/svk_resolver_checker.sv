// ============================================================================
// svk_resolver_checker.sv : resolver handshake and state invariants
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_resolver_checker
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input svk_carrier_config_t [      NUM_CARRIERS-1:0]      regs_config,
    input svk_carrier_state_t  [      NUM_CARRIERS-1:0]      regs_state,
    input logic                [      NUM_CARRIERS-1:0]      regs_restart,
    input logic                                              carrier_resolver_valid,
    input logic                                              carrier_resolver_ready,
    input svk_soft_item_t                                    carrier_resolver_item,
    input logic                                              resolver_viterbi_valid,
    input logic                                              resolver_viterbi_ready,
    input svk_code_bit_item_t                                resolver_viterbi_item,
    input logic                [      NUM_CARRIERS-1:0]      resolver_acq_request,
    input logic                [      NUM_CARRIERS-1:0]      resolver_carrier_lock,
    input logic                [      NUM_CARRIERS-1:0]      resolver_regs_lock,
    input logic                [      NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis,
    input logic                [      NUM_CARRIERS-1:0]      resolver_regs_slip,
    input logic                [      NUM_CARRIERS-1:0]      resolver_regs_timeout,
    input logic                [      NUM_CARRIERS-1:0]      resolver_regs_idle,
    input logic                [      NUM_CARRIERS-1:0]      front_idle,
    input logic                [      NUM_CARRIERS-1:0]      select_idle,
    input logic                                              count_read,
    input logic                [CARRIER_INDEX_BITS-1:0]      count_read_carrier,
    input logic                [        PHASE_BITS-1:0]      count_read_phase,
    input logic                                              count_write,
    input logic                [CARRIER_INDEX_BITS-1:0]      count_write_carrier,
    input logic                [        PHASE_BITS-1:0]      count_write_phase
);

  // Streams hold while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && !resolver_viterbi_ready |=> resolver_viterbi_valid && $stable(
      resolver_viterbi_item
  ))
  else $error("resolver_viterbi item changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    carrier_resolver_valid && !carrier_resolver_ready |=> carrier_resolver_valid && $stable(
      carrier_resolver_item
  ))
  else $error("carrier_resolver item changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) carrier_resolver_valid |-> !$isunknown(
      carrier_resolver_item.carrier_lock
  ))
  else $error("carrier lock of a symbol unknown");

  // Events and requests travel together
  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_acq_request == resolver_regs_timeout)
  else $error("acquisition request without a timeout");

  // Code bit positions of the current epoch stay inside the period of the rate
  logic [CARRIER_INDEX_BITS-1:0] output_carrier;
  logic                          output_current;

  assign output_carrier = CARRIER_INDEX_BITS'(resolver_viterbi_item.tag.carrier);
  assign output_current = resolver_viterbi_item.tag.epoch == regs_state[output_carrier].epoch;

  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && output_current |->
      (4'(resolver_viterbi_item.position) < period_length(
      regs_config[output_carrier].code_rate
  )))
  else $error("code bit position outside the puncturing period");

  // A count word is never read in the clock that writes it
  assert property (@(posedge clk) disable iff (!rst_n)
    count_read && count_write |->
      {count_read_carrier, count_read_phase} != {count_write_carrier, count_write_phase})
  else $error("count word read while it is written");

  // Burst flags only on burst carriers, and a burst opens at position 0
  // without a mark
  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && output_current &&
      (resolver_viterbi_item.burst_start || resolver_viterbi_item.burst_last) |->
      regs_config[output_carrier].burst_mode)
  else $error("burst flag on a code bit of a continuous carrier");

  logic [NUM_CARRIERS-1:0] burst_carriers;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_burst_carriers
    assign burst_carriers[c] = regs_config[c].burst_mode;
  end

  c_burst_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && resolver_viterbi_ready && resolver_viterbi_item.burst_last);
  c_burst_slip :
  cover property (@(posedge clk) disable iff (!rst_n) (resolver_regs_slip & burst_carriers) != '0);

  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && output_current && resolver_viterbi_item.burst_start |->
      (resolver_viterbi_item.position == '0) && !resolver_viterbi_item.resolution_change)
  else $error("burst opened off position 0 or with a mark");

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    // Timeouts only while unlocked, events one clock long
    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_timeout[c] |-> !resolver_regs_lock[c])
    else $error("timeout on a locked carrier %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_timeout[c] |-> !resolver_carrier_lock[c])
    else $error("timeout on a carrier %0d with a hypothesis lock", c);

    // Resolver lock is a part of hypothesis lock
    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_lock[c] |-> resolver_carrier_lock[c])
    else $error("resolver lock of carrier %0d without hypothesis lock", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_slip[c] |=> !resolver_regs_slip[c])
    else $error("slip event of carrier %0d longer than a clock", c);

    // Slips only on a carrier that was in resolver lock and stays there. An
    // 8PSK flip counts in hypothesis lock. A burst may slip on its last code
    // bit, which also ends both locks.
    assert property (@(posedge clk) disable iff (!rst_n) resolver_regs_slip[c] && !$past(
        regs_restart[c]
    ) && (regs_config[c].modulation != MOD_8PSK) |-> $past(
        resolver_regs_lock[c]
    ) && (resolver_regs_lock[c] || regs_config[c].burst_mode))
    else $error("slip of carrier %0d outside lock", c);

    assert property (@(posedge clk) disable iff (!rst_n) resolver_regs_slip[c] && !$past(
        regs_restart[c]
    ) |-> $past(
        resolver_carrier_lock[c]
    ) && (resolver_carrier_lock[c] || regs_config[c].burst_mode))
    else $error("slip of carrier %0d outside hypothesis lock", c);

    // Burst carriers raise no timeout, hold both locks together and stay on
    // phase 0
    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_timeout[c] |-> !$past(regs_config[c].burst_mode))
    else $error("timeout of burst carrier %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      regs_config[c].burst_mode && !regs_restart[c] |->
        (resolver_regs_lock[c] == resolver_carrier_lock[c]) &&
        (resolver_regs_hypothesis[c][2:0] == '0))
    else $error("burst carrier %0d with one lock or off phase 0", c);

    // BPSK holds the identity map once its restart clock has passed
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_config[c].modulation == MOD_BPSK) && !regs_restart[c] |->
        (resolver_regs_hypothesis[c][6:3] == MAP_IDENTITY))
    else $error("BPSK carrier %0d off the identity map", c);

    // QPSK and OQPSK maps stay below 4
    assert property (@(posedge clk) disable iff (!rst_n)
      ((regs_config[c].modulation == MOD_QPSK) || (regs_config[c].modulation == MOD_OQPSK)) &&
        !regs_restart[c] |-> (resolver_regs_hypothesis[c][6:5] == 2'b00))
    else $error("QPSK carrier %0d on an 8PSK symmetry", c);

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          resolver_carrier_lock[c],
          resolver_regs_lock[c],
          resolver_regs_hypothesis[c],
          resolver_regs_idle[c]
        }
    ))
    else $error("status of carrier %0d unknown", c);

    // The epoch moves in the clock of the restart, which the idle flop sees a
    // clock late, so the report is checked from the next clock on
    a_idle_no_old_item :
    assert property (@(posedge clk) disable iff (!rst_n)
      resolver_regs_idle[c] && !regs_restart[c] |-> front_idle[c] && select_idle[c])
    else $error("idle reported with an old item of carrier %0d inside", c);
  end

endmodule

bind svk_resolver svk_resolver_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_config             (regs_config),
    .regs_state              (regs_state),
    .regs_restart            (regs_restart),
    .carrier_resolver_valid  (carrier_resolver_valid),
    .carrier_resolver_ready  (carrier_resolver_ready),
    .carrier_resolver_item   (carrier_resolver_item),
    .resolver_viterbi_valid  (resolver_viterbi_valid),
    .resolver_viterbi_ready  (resolver_viterbi_ready),
    .resolver_viterbi_item   (resolver_viterbi_item),
    .resolver_acq_request    (resolver_acq_request),
    .resolver_carrier_lock   (resolver_carrier_lock),
    .resolver_regs_lock      (resolver_regs_lock),
    .resolver_regs_hypothesis(resolver_regs_hypothesis),
    .resolver_regs_slip      (resolver_regs_slip),
    .resolver_regs_timeout   (resolver_regs_timeout),
    .resolver_regs_idle      (resolver_regs_idle),
    .front_idle              (front_regs_idle),
    .select_idle             (select_regs_idle),
    .count_read              (front_count_read),
    .count_read_carrier      (front_count_carrier),
    .count_read_phase        (front_count_phase),
    .count_write             (select_count_write),
    .count_write_carrier     (select_count_carrier),
    .count_write_phase       (select_count_phase)
);

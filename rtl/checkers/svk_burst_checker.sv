// ============================================================================
// svk_burst_checker.sv : bound assertions for svk_burst
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_burst_checker
  import svk_pkg::*;
  import svk_burst_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned WINDOWS      = 2 * NUM_CARRIERS,
    localparam int unsigned ADDRESS_BITS = $clog2(WINDOWS)
) (
    // A checker looks at a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input svk_carrier_config_t    [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t     [NUM_CARRIERS-1:0] regs_state,
    input logic                   [NUM_CARRIERS-1:0] regs_restart,
    input logic                                      timing_burst_valid,
    input svk_burst_interp_item_t                    timing_burst_item,
    input logic                   [NUM_CARRIERS-1:0] timing_burst_rearm,
    input logic                   [NUM_CARRIERS-1:0] carrier_armed,
    input logic                                      correlator_queue_valid,
    input svk_burst_detection_t                      correlator_queue_detection,
    input logic                   [NUM_CARRIERS-1:0] queue_pending,
    input svk_epoch_t             [NUM_CARRIERS-1:0] queue_epoch,
    input logic                                      detection_valid,
    input svk_burst_detection_t                      detection,
    input logic                   [NUM_CARRIERS-1:0] estimator_busy,
    input logic                   [NUM_CARRIERS-1:0] estimator_stale,
    input logic                                      z_read_enable,
    input logic                   [ADDRESS_BITS-1:0] z_read_address,
    input logic                                      x_write_enable,
    input logic                   [ADDRESS_BITS-1:0] x_write_address,
    input logic                   [NUM_CARRIERS-1:0] burst_regs_idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned ISSUE_SPACING = 4;

  typedef logic [INDEX_BITS-1:0] index_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Input rules
  // ==========================================================================
  // The on-time and mid items of a carrier alternate from its first item after
  // a clear. The correlator needs no other spacing.
  logic   [NUM_CARRIERS-1:0] item_seen;
  logic   [NUM_CARRIERS-1:0] item_on_time;
  logic                      item_current;
  index_t                    item_index;

  assign item_index = carrier_index(timing_burst_item.tag.carrier);
  assign item_current = timing_burst_valid && regs_state[item_index].enable &&
      (regs_state[item_index].epoch == timing_burst_item.tag.epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_seen    <= '0;
      item_on_time <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier] || timing_burst_rearm[carrier]) begin
          item_seen[carrier] <= 1'b0;
        end
      end
      if (item_current) begin
        item_seen[item_index]    <= 1'b1;
        item_on_time[item_index] <= timing_burst_item.on_time;
      end
    end
  end

  a_item_alternation :
  assert property (@(posedge clk) disable iff (!rst_n)
    item_current && item_seen[item_index] && !regs_restart[item_index] &&
      !timing_burst_rearm[item_index] |-> timing_burst_item.on_time != item_on_time[item_index]);

  // ==========================================================================
  // Window arrays
  // ==========================================================================
  // A word read two clocks after its last read takes the RAM bypass, but one
  // read in the next clock would miss the write-back. The item of a clear
  // starts a new window and reads a cleared word.
  index_t z_read_index;
  logic   z_read_clear;

  assign z_read_index = index_t'(32'(z_read_address) >> 1);
  assign z_read_clear = regs_restart[z_read_index] || timing_burst_rearm[z_read_index];

  a_z_read_alternation :
  assert property (@(posedge clk) disable iff (!rst_n) z_read_enable && !z_read_clear && $past(
      z_read_enable
  ) |-> $past(
      z_read_address
  ) != z_read_address);

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    localparam index_t INDEX = index_t'(carrier);

    logic x_write;
    logic detection_new;
    logic detection_held;

    assign x_write = x_write_enable && (32'(x_write_address >> 1) == carrier);
    assign detection_new = correlator_queue_valid && (carrier_index(
        correlator_queue_detection.tag.carrier
    ) == INDEX);
    assign detection_held =
        (queue_pending[carrier] && (queue_epoch[carrier] == regs_state[carrier].epoch)) ||
        (detection_valid && (carrier_index(
        detection.tag.carrier
    ) == INDEX)) || (estimator_busy[carrier] && !estimator_stale[carrier]);

    // The X window of a detection stays as it was until the estimator has read it
    a_x_window_kept :
    assert property (@(posedge clk) disable iff (!rst_n) x_write |-> !detection_held);

    // ========================================================================
    // Arming
    // ========================================================================
    a_detection_armed :
    assert property (@(posedge clk) disable iff (!rst_n) detection_new |-> carrier_armed[carrier]);

    a_disarmed_after_detection :
    assert property (@(posedge clk) disable iff (!rst_n)
      detection_new && !regs_restart[carrier] && !timing_burst_rearm[carrier] |=> !carrier_armed[carrier]);

    a_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) detection_new |-> !detection_held);

    // Timing recovery rearms a carrier only after its burst, long after the hand-off
    a_rearm_after_handoff :
    assert property (@(posedge clk) disable iff (!rst_n) timing_burst_rearm[carrier] |-> !detection_held);

    // ========================================================================
    // Idle
    // ========================================================================
    a_stale_entry_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_restart[carrier] && queue_pending[carrier] &&
      (queue_epoch[carrier] != regs_state[carrier].epoch) |=> !burst_regs_idle[carrier]);

    a_stale_estimate_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_restart[carrier] && estimator_stale[carrier] |=> !burst_regs_idle[carrier]);
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection_valid |=> !detection_valid [* (ISSUE_SPACING - 1)]);

  // The issued carrier had the highest rate of the pending ones, and among
  // equal rates the earliest arrival
  logic [            63:0]       cycle;
  logic [NUM_CARRIERS-1:0][63:0] arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
      if (correlator_queue_valid) begin
        arrival[carrier_index(correlator_queue_detection.tag.carrier)] <= cycle;
      end
    end
  end

  logic [NUM_CARRIERS-1:0][BURST_RATE_WIDTH-1:0] rate;
  logic [NUM_CARRIERS-1:0]                       eligible;
  logic [NUM_CARRIERS-1:0][                63:0] arrival_last;

  always_ff @(posedge clk) begin
    arrival_last <= arrival;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      rate[carrier] <= regs_config[carrier].burst_rate;
    end
    eligible <= queue_pending & ~regs_restart;
  end

  for (genvar other = 0; other < NUM_CARRIERS; other++) begin : g_order
    index_t winner;
    assign winner = carrier_index(detection.tag.carrier);

    a_issue_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      detection_valid && (winner != index_t'(other)) && eligible[other] |->
        (rate[winner] > rate[other]) ||
        ((rate[winner] == rate[other]) && (arrival_last[winner] < arrival_last[other])));
  end

endmodule

bind svk_burst svk_burst_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_config               (regs_config),
    .regs_state                (regs_state),
    .regs_restart              (regs_restart),
    .timing_burst_valid        (timing_burst_valid),
    .timing_burst_item         (timing_burst_item),
    .timing_burst_rearm        (timing_burst_rearm),
    .carrier_armed             (carrier_armed),
    .correlator_queue_valid    (correlator_queue_valid),
    .correlator_queue_detection(correlator_queue_detection),
    .queue_pending             (queue_pending),
    .queue_epoch               (queue_epoch),
    .detection_valid           (detection_valid),
    .detection                 (detection),
    .estimator_busy            (estimator_busy),
    .estimator_stale           (estimator_stale),
    .z_read_enable             (z_read_enable),
    .z_read_address            (z_read_address),
    .x_write_enable            (x_write_enable),
    .x_write_address           (x_write_address),
    .burst_regs_idle           (burst_regs_idle)
);

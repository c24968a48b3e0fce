// ============================================================================
// svk_timing_checker.sv : bound assertions for svk_timing
// ============================================================================

module svk_timing_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                      clk,
    input logic                   [             1:0] input_slot_valid,
    input logic                                      rst_n,
    input logic                                      engine_timing_valid,
    input logic                                      engine_timing_ready,
    input svk_mf_item_t                              engine_timing_item,
    input logic                                      timing_carrier_valid,
    input logic                                      timing_carrier_ready,
    input svk_interp_item_t                          timing_carrier_item,
    input logic                                      push_t7,
    input logic                                      push_ready,
    input logic                   [             3:0] output_level,
    input logic                   [             1:0] fill_request,
    input logic                   [             1:0] fill_valid,
    input svk_carrier_config_t    [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t     [NUM_CARRIERS-1:0] regs_state,
    input logic                   [NUM_CARRIERS-1:0] regs_restart,
    input logic                   [NUM_CARRIERS-1:0] timing_regs_idle,
    input logic                                      timing_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The interpolant value is compared by the testbench
    input svk_burst_interp_item_t                    timing_burst_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   [NUM_CARRIERS-1:0] timing_burst_rearm,
    input logic                                      burst_timing_valid,
    input svk_tag_t                                  burst_timing_tag,
    input logic                   [NUM_CARRIERS-1:0] carrier_timing_abandon,
    input svk_burst_state_e       [NUM_CARRIERS-1:0] timing_regs_burst_state,
    input logic                   [NUM_CARRIERS-1:0] handoff_taken,
    input logic                   [NUM_CARRIERS-1:0] handoff_pending,
    input logic                   [NUM_CARRIERS-1:0] abandon_pending,
    input logic                                      issue_t0,
    input logic                                      burst_step_t0,
    input logic                                      eta_overflow_t0,
    input logic                                      send_t7,
    input logic                                      current_t7,
    input logic                   [             1:0] strobes_t7
);

  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned PORT_DELAY = 7;
  localparam int unsigned REARM_GUARD = 8;
  localparam logic [BURST_SYMBOLS_BITS-1:0] FIRST_TAIL = BURST_SYMBOLS_BITS'(BURST_FIRST_TAIL);
  localparam logic [BURST_SYMBOLS_BITS-1:0] TAIL_SYMBOLS = BURST_SYMBOLS_BITS'(BURST_TAIL_SYMBOLS);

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

  // ==========================================================================
  // Burst mode
  // ==========================================================================
  // An open loop runs at W_n, so a waiting carrier never strobes twice
  a_waiting_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) current_t7 && send_t7 |-> strobes_t7 != 2'd2);

  // The widened eta of a timing step stays within U5.23
  a_step_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_t0 && burst_step_t0 |-> !eta_overflow_t0);

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_burst
    logic                                         port_item;
    logic                                         output_item;
    logic                [        PORT_DELAY-1:0] waiting_delay;
    logic                                         previous_waiting;
    logic                                         previous_restart;
    logic                                         count_valid;
    logic                [  BURST_COUNT_BITS-1:0] count_last;
    logic                                         on_time_last;
    logic                                         position_valid;
    svk_burst_position_e                          kind_last;
    logic                [BURST_SYMBOLS_BITS-1:0] index_last;
    logic                [       REARM_GUARD-1:0] rearm_recent;
    svk_burst_position_t                          position;

    assign port_item = timing_burst_valid && (32'(timing_burst_item.tag.carrier) == carrier) &&
                       (timing_burst_item.tag.epoch == regs_state[carrier].epoch);
    assign output_item = timing_carrier_valid && timing_carrier_ready &&
                         (32'(timing_carrier_item.tag.carrier) == carrier) &&
                         (timing_carrier_item.tag.epoch == regs_state[carrier].epoch);
    assign position = timing_carrier_item.burst;

    // The state register shows a sample's state from the clock after its
    // issue, and its interpolant reaches the port seven clocks later
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_delay    <= '1;
        previous_waiting <= 1'b1;
        previous_restart <= 1'b0;
        count_valid      <= 1'b0;
        count_last       <= '0;
        on_time_last     <= 1'b0;
        position_valid   <= 1'b0;
        kind_last        <= POSITION_NONE;
        index_last       <= '0;
        rearm_recent     <= '0;
      end else begin
        waiting_delay <= {
          waiting_delay[PORT_DELAY-2:0], timing_regs_burst_state[carrier] == BURST_WAITING
        };
        previous_waiting <= timing_regs_burst_state[carrier] == BURST_WAITING;
        previous_restart <= regs_restart[carrier];
        rearm_recent <= {rearm_recent[REARM_GUARD-2:0], timing_burst_rearm[carrier]};
        if (port_item) begin
          count_valid  <= 1'b1;
          count_last   <= timing_burst_item.count;
          on_time_last <= timing_burst_item.on_time;
        end
        if (!waiting_delay[PORT_DELAY-1] || regs_restart[carrier]) begin
          count_valid <= 1'b0;
        end
        if (output_item) begin
          position_valid <= (position.kind != POSITION_NONE) && !position.last;
          kind_last      <= position.kind;
          index_last     <= position.index;
        end
        if (regs_restart[carrier]) begin
          position_valid <= 1'b0;
        end
      end
    end

    // Interpolants to svk_burst
    a_port_only_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) port_item |-> waiting_delay[PORT_DELAY-1]);

    a_port_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_item && count_valid && waiting_delay[PORT_DELAY-1] |->
        (timing_burst_item.count == count_last + 1'b1) &&
        (timing_burst_item.on_time != on_time_last));

    // One rearm pulse for every return to waiting, and none at a restart
    a_rearm_at_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      timing_burst_rearm[carrier] == ((timing_regs_burst_state[carrier] == BURST_WAITING) &&
                                      !previous_waiting && !previous_restart));

    // Position tags on the items to carrier recovery
    a_continuous_untagged :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && !regs_config[carrier].burst_mode |-> position == '0);

    a_none_untagged :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && (position.kind == POSITION_NONE) |-> position == '0);

    a_preload_on_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && !position.first |-> position.preload == '0);

    a_first_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && position.first |->
        ((position.kind == POSITION_TAIL) && (position.index >= FIRST_TAIL) &&
         (position.index < TAIL_SYMBOLS)) ||
        ((position.kind == POSITION_PAYLOAD) && (position.index <= TAIL_SYMBOLS)));

    a_last_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && (position.kind == POSITION_PAYLOAD) |->
        position.last == (position.index == regs_config[carrier].burst_symbols - 1'b1));

    a_tags_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && position_valid && (position.kind != POSITION_NONE) && !position.first |->
        ((kind_last == POSITION_TAIL) &&
         (index_last == TAIL_SYMBOLS - 1'b1) ?
           (position.kind == POSITION_PAYLOAD) && (position.index == '0) :
           (position.kind == kind_last) &&
           (position.index == index_last + 1'b1)));

    a_tags_start_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      output_item && !position_valid && (position.kind != POSITION_NONE) |-> position.first);

    // Hand-off and abandon input rules. A detection comes from a waiting
    // carrier long after its rearm, and carrier recovery abandons a burst once.
    a_handoff_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      burst_timing_valid && (32'(burst_timing_tag.carrier) == carrier) &&
      (burst_timing_tag.epoch == regs_state[carrier].epoch) && regs_state[carrier].enable &&
      regs_config[carrier].burst_mode |-> handoff_taken[carrier]);

    a_handoff_after_rearm :
    assert property (@(posedge clk) disable iff (!rst_n)
      handoff_taken[carrier] |-> (rearm_recent == '0) && !timing_burst_rearm[carrier]);

    a_abandon_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      carrier_timing_abandon[carrier] |-> !abandon_pending[carrier]);

    a_handoff_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      handoff_taken[carrier] |-> !handoff_pending[carrier]);
  end

endmodule

bind svk_timing svk_timing_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                    (clk),
    .input_slot_valid       (input_slot_valid),
    .rst_n                  (rst_n),
    .engine_timing_valid    (engine_timing_valid),
    .engine_timing_ready    (engine_timing_ready),
    .engine_timing_item     (engine_timing_item),
    .timing_carrier_valid   (timing_carrier_valid),
    .timing_carrier_ready   (timing_carrier_ready),
    .timing_carrier_item    (timing_carrier_item),
    .push_t7                (push_t7),
    .push_ready             (push_ready),
    .output_level           (output_level),
    .fill_request           (fill_request),
    .fill_valid             (fill_valid),
    .regs_config            (config_q),
    .regs_state             (regs_state),
    .regs_restart           (regs_restart),
    .timing_regs_idle       (timing_regs_idle),
    .timing_burst_valid     (timing_burst_valid),
    .timing_burst_item      (timing_burst_item),
    .timing_burst_rearm     (timing_burst_rearm),
    .burst_timing_valid     (burst_timing_valid),
    .burst_timing_tag       (burst_timing_item.tag),
    .carrier_timing_abandon (carrier_timing_abandon),
    .timing_regs_burst_state(timing_regs_burst_state),
    .handoff_taken          (handoff_taken),
    .handoff_pending        (handoff_pending),
    .abandon_pending        (abandon_pending),
    .issue_t0               (issue_t0),
    .burst_step_t0          (burst_step_t0),
    .eta_overflow_t0        (eta_overflow_t0),
    .send_t7                (control_t7.send),
    .current_t7             (current_t7),
    .strobes_t7             (control_t7.strobes)
);

bind svk_timing svk_common_checker_input_buffer #(
    .WIDTH       ($bits(accept_entry)),
    .SENDER_WIDTH($bits(engine_timing_item))
) u_input_checker (
    .clk        (u_input.clk),
    .rst_n      (u_input.rst_n),
    .push_valid (u_input.push_valid),
    .push_ready (u_input.push_ready),
    .push_item  (u_input.push_item),
    .sender_item(engine_timing_item),
    .pop_valid  (u_input.pop_valid),
    .pop_ready  (u_input.pop_ready),
    .pop_item   (u_input.pop_item),
    .slot_valid (u_input.slot_valid)
);

// ============================================================================
// svk_timing.sv : Gardner timing recovery with Farrow interpolation
// ============================================================================

module svk_timing
  import svk_pkg::*;
  import svk_timing_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  svk_carrier_config_t     [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t      [NUM_CARRIERS-1:0] regs_state,
    input  logic                    [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                       engine_timing_valid,
    output logic                                       engine_timing_ready,
    input  svk_mf_item_t                               engine_timing_item,
    input  logic                    [NUM_CARRIERS-1:0] carrier_timing_lock,
    input  logic                                       carrier_timing_error_valid,
    input  svk_timing_error_item_t                     carrier_timing_error_item,
    output logic                                       timing_carrier_valid,
    input  logic                                       timing_carrier_ready,
    output svk_interp_item_t                           timing_carrier_item,
    output logic                    [NUM_CARRIERS-1:0] timing_regs_idle,
    output logic                                       timing_burst_valid,
    output svk_burst_interp_item_t                     timing_burst_item,
    output logic                    [NUM_CARRIERS-1:0] timing_burst_rearm,
    input  logic                                       burst_timing_valid,
    input  svk_burst_handoff_item_t                    burst_timing_item,
    input  logic                    [NUM_CARRIERS-1:0] carrier_timing_abandon,
    output svk_burst_state_e        [NUM_CARRIERS-1:0] timing_regs_burst_state
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned LOOP_DELAY = 7;
  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned LEVEL_BITS = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned STEP_BITS = TIMING_STEP_WIDTH;
  localparam int unsigned HISTORY_BITS = 3 * $bits(svk_symbol_t);
  localparam int unsigned GARDNER_BITS = 2 * $bits(svk_symbol_t);
  localparam int unsigned DETECT_STAGES = 3;
  localparam int unsigned LOOP_STAGES = 3 * PI_PATHS;
  localparam logic [STEP_BITS:0] STEP_ONE = (STEP_BITS + 1)'(1 << (STEP_BITS - 1));
  localparam int unsigned INPUT_SLOTS = 2;

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;
  typedef logic [STEP_BITS-1:0] step_t;

  typedef struct packed {
    svk_symbol_t pending_mid;
    svk_symbol_t previous_on_time;
  } gardner_history_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_stale(input svk_tag_t tag,
                                    input svk_carrier_state_t [NUM_CARRIERS-1:0] state);
    return epoch_stale(tag.epoch, state[carrier_index(tag.carrier)]);
  endfunction

  // ==========================================================================
  // Input buffer and configuration copy
  // ==========================================================================
  // The configuration only changes in a restart clock, and an item that is not
  // stale reaches it no earlier than the second restart of a start, so a copy
  // one clock late keeps regs_config off the controller and multiplier paths.
  svk_carrier_config_t [NUM_CARRIERS-1:0] config_q;
  logic                                   sample_valid;
  logic                                   sample_ready;
  timing_input_t                          sample_entry;
  svk_mf_item_t                           sample_item;
  timing_marks_t                          accept_marks;
  timing_input_t                          accept_entry;
  logic                [ INPUT_SLOTS-1:0] input_slot_valid;
  timing_input_t       [ INPUT_SLOTS-1:0] input_slot_item;
  svk_tag_t            [ INPUT_SLOTS-1:0] input_slot_tag;

  always_ff @(posedge clk) begin
    config_q <= regs_config;
  end

  svk_input_buffer #(
      .item_t(timing_input_t)
  ) u_input (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(engine_timing_valid),
      .push_ready(engine_timing_ready),
      .push_item (accept_entry),
      .pop_valid (sample_valid),
      .pop_ready (sample_ready),
      .pop_item  (sample_entry),
      .slot_valid(input_slot_valid),
      .slot_item (input_slot_item)
  );

  assign accept_entry = '{item: engine_timing_item, marks: accept_marks};
  assign sample_item  = sample_entry.item;

  always_comb begin
    for (int slot = 0; slot < INPUT_SLOTS; slot++) begin
      input_slot_tag[slot] = input_slot_item[slot].item.tag;
    end
  end

  // ==========================================================================
  // T0: controller
  // ==========================================================================
  index_t                                carrier_t0;
  logic                                  issue_t0;
  logic               [             1:0] strobes_t0;
  logic                                  emits_t0;
  logic                                  first_on_time_t0;
  step_t                                 eta_t0;
  logic                                  credit_ok_t0;
  logic               [  LEVEL_BITS-1:0] output_level;
  logic               [  LEVEL_BITS-1:0] inflight_items;
  step_t              [NUM_CARRIERS-1:0] step_nominal;
  logic               [    PI_PATHS-1:0] fill_request;
  index_t             [    PI_PATHS-1:0] fill_carrier;
  step_t              [    PI_PATHS-1:0] fill_step;
  logic                                  burst_step_t0;
  logic                                  burst_leave_t0;
  logic               [    ETA_BITS-1:0] eta_offset_t0;
  timing_burst_t                         burst_t0;
  logic                                  send_t0;
  logic                                  closed_t0;
  logic                                  gains_t0;
  logic                                  squash_valid;
  svk_carrier_t                          squash_carrier;
  index_t                                preload_carrier;
  svk_burst_preload_t                    preload_t7;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [    PI_PATHS-1:0] fill_valid;
  logic                                  push_ready;
  logic                                  eta_overflow_t0;
  logic               [NUM_CARRIERS-1:0] handoff_taken;
  logic               [NUM_CARRIERS-1:0] handoff_pending;
  logic               [NUM_CARRIERS-1:0] abandon_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carrier_t0 = carrier_index(sample_item.tag.carrier);

  svk_timing_burst #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_burst (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (config_q),
      .regs_state             (regs_state),
      .regs_restart           (regs_restart),
      .burst_timing_valid     (burst_timing_valid),
      .burst_timing_item      (burst_timing_item),
      .carrier_timing_abandon (carrier_timing_abandon),
      .accept_carrier         (carrier_index(engine_timing_item.tag.carrier)),
      .accept_marks           (accept_marks),
      .sample_carrier         (carrier_t0),
      .sample_marks           (sample_entry.marks),
      .issue_t0               (issue_t0),
      .strobes_t0             (strobes_t0),
      .emits_t0               (emits_t0),
      .step_t0                (burst_step_t0),
      .leave_t0               (burst_leave_t0),
      .eta_offset_t0          (eta_offset_t0),
      .burst_t0               (burst_t0),
      .send_t0                (send_t0),
      .closed_t0              (closed_t0),
      .gains_t0               (gains_t0),
      .preload_carrier        (preload_carrier),
      .preload                (preload_t7),
      .timing_burst_rearm     (timing_burst_rearm),
      .timing_regs_burst_state(timing_regs_burst_state),
      .handoff_taken          (handoff_taken),
      .handoff_pending        (handoff_pending),
      .abandon_pending        (abandon_pending)
  );

  // The errors of a burst still in flight are dropped as soon as its return
  // to waiting reaches the head, because no sample before it needs them
  assign squash_valid   = sample_valid && burst_leave_t0;
  assign squash_carrier = sample_item.tag.carrier;

  function automatic logic squashed(input svk_carrier_t carrier);
    return squash_valid && (carrier == squash_carrier);
  endfunction

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      step_nominal[carrier] = config_q[carrier].timing_step;
    end
  end

  // Output credit covers every item that can still reach the output queue. It
  // counts a possible item of this sample whether or not it strobes, to keep the
  // subtract out of the ready path.
  assign credit_ok_t0 = (output_level + inflight_items) < LEVEL_BITS'(OUTPUT_DEPTH);

  svk_timing_control #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .LOOP_DELAY  (LOOP_DELAY),
      .PI_PATHS    (PI_PATHS)
  ) u_control (
      .clk             (clk),
      .rst_n           (rst_n),
      .step_nominal    (step_nominal),
      .regs_restart    (regs_restart),
      .sample_valid    (sample_valid),
      .sample_stale    (is_stale(sample_item.tag, regs_state)),
      .sample_carrier  (carrier_t0),
      .credit_ok       (credit_ok_t0),
      .loop_reset_t0   (burst_step_t0 || burst_leave_t0),
      .mid_next_t0     (burst_step_t0),
      .closed_t0       (closed_t0),
      .eta_offset_t0   (eta_offset_t0),
      .sample_ready    (sample_ready),
      .issue_t0        (issue_t0),
      .strobes_t0      (strobes_t0),
      .emits_t0        (emits_t0),
      .first_on_time_t0(first_on_time_t0),
      .eta_t0          (eta_t0),
      .eta_overflow_t0 (eta_overflow_t0),
      .fill_request    (fill_request),
      .fill_carrier    (fill_carrier),
      .fill_step       (fill_step),
      .fill_valid      (fill_valid)
  );

  // ==========================================================================
  // T1: sample window, fractional interval
  // ==========================================================================
  timing_control_t                                  control_t1;
  timing_burst_t                                    burst_t1;
  svk_symbol_t                                      sample_t1;
  step_t                                            eta_t1;
  logic            [        TIMING_RECIP_WIDTH-1:0] recip_t1;
  logic                                             window_write_t1;
  svk_symbol_t     [                           2:0] history_t1;
  svk_symbol_t     [                           3:0] window_t1;
  logic            [                          15:0] mu_t1           [FARROW_LANES];
  logic            [STEP_BITS+TIMING_RECIP_WIDTH:0] mu_product_t1   [FARROW_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_t1 <= '0;
    end else begin
      control_t1.valid         <= issue_t0;
      control_t1.tag           <= sample_item.tag;
      control_t1.strobes       <= strobes_t0;
      control_t1.first_on_time <= first_on_time_t0;
      control_t1.emits         <= emits_t0;
      control_t1.send          <= send_t0;
      control_t1.closed        <= closed_t0;
      control_t1.gains         <= gains_t0;
      control_t1.step          <= burst_step_t0;
    end
  end

  always_ff @(posedge clk) begin
    burst_t1  <= burst_t0;
    sample_t1 <= '{i: sample_item.i, q: sample_item.q};
    eta_t1    <= eta_t0;
    recip_t1  <= config_q[carrier_t0].timing_step_recip;
  end

  // Window oldest first: x(m-3), x(m-2), x(m-1), x(m)
  svk_context_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .WIDTH       (HISTORY_BITS)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_restart (regs_restart),
      .read_enable  (issue_t0),
      .read_carrier (carrier_t0),
      .read_data    (history_t1),
      .write_enable (window_write_t1),
      .write_carrier(carrier_index(control_t1.tag.carrier)),
      .write_data   ({sample_t1, history_t1[2], history_t1[1]})
  );

  assign window_t1       = {sample_t1, history_t1};
  assign window_write_t1 = control_t1.valid && !is_stale(control_t1.tag, regs_state);

  for (genvar lane = 0; lane < FARROW_LANES; lane++) begin : g_mu
    logic [STEP_BITS:0] interval;

    assign interval = {1'b0, eta_t1} + ((lane == 1) ? STEP_ONE : '0);
    assign mu_product_t1[lane] = (STEP_BITS + TIMING_RECIP_WIDTH + 1)'(interval) *
                                 (STEP_BITS + TIMING_RECIP_WIDTH + 1)'(recip_t1);
    assign mu_t1[lane] = (mu_product_t1[lane][STEP_BITS+TIMING_RECIP_WIDTH:STEP_BITS-1] > 'hffff) ?
                         16'hffff : mu_product_t1[lane][STEP_BITS+15-1:STEP_BITS-1];
  end

  // ==========================================================================
  // T2 to T6: interpolation
  // ==========================================================================
  timing_control_t [ 7:2] control_pipe;
  timing_burst_t   [ 7:2] burst_pipe;
  svk_symbol_t     [ 3:0] window_t2;
  logic            [15:0] mu_t2        [FARROW_LANES];
  svk_symbol_t            value_t7     [FARROW_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_pipe <= '0;
    end else begin
      control_pipe[2] <= control_t1;
      control_pipe[2].closed <= control_t1.closed && !squashed(control_t1.tag.carrier);
      for (int stage = 3; stage <= 7; stage++) begin
        control_pipe[stage] <= control_pipe[stage-1];
        control_pipe[stage].closed <= control_pipe[stage-1].closed && !squashed(
            control_pipe[stage-1].tag.carrier
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    burst_pipe[2] <= burst_t1;
    for (int stage = 3; stage <= 7; stage++) begin
      burst_pipe[stage] <= burst_pipe[stage-1];
    end
    window_t2 <= window_t1;
    mu_t2     <= mu_t1;
  end

  for (genvar lane = 0; lane < FARROW_LANES; lane++) begin : g_lane
    svk_timing_farrow u_farrow (
        .clk      (clk),
        .window_t2(window_t2),
        .mu_t2    (mu_t2[lane]),
        .value_t7 (value_t7[lane])
    );
  end

  // ==========================================================================
  // T7: Gardner history, symbol assembly
  // ==========================================================================
  timing_control_t  control_t7;
  timing_burst_t    burst_t7;
  index_t           carrier_t7;
  logic             history_write_t7;
  gardner_history_t history_read_t7;
  gardner_history_t history_t7;
  gardner_history_t history_next_t7;
  logic             history_change_t7;
  logic             current_t7;
  logic             push_t7;
  logic             detect_t7;
  svk_interp_item_t item_t7;
  svk_symbol_t      detector_previous_t7;

  assign control_t7      = control_pipe[7];
  assign burst_t7        = burst_pipe[7];
  assign carrier_t7      = carrier_index(control_t7.tag.carrier);
  assign preload_carrier = carrier_t7;

  svk_context_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .WIDTH       (GARDNER_BITS)
  ) u_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_restart (regs_restart),
      .read_enable  (control_pipe[6].valid && (control_pipe[6].strobes != 2'd0)),
      .read_carrier (carrier_index(control_pipe[6].tag.carrier)),
      .read_data    (history_read_t7),
      .write_enable (history_write_t7),
      .write_carrier(carrier_t7),
      .write_data   (history_next_t7)
  );

  // A burst timing step starts the Gardner history afresh
  assign history_t7 = control_t7.step ? '0 : history_read_t7;

  // Strobe cases: mid; on time; mid then on time; on time then mid
  always_comb begin
    history_next_t7     = history_t7;
    item_t7.tag         = control_t7.tag;
    item_t7.mid         = history_t7.pending_mid;
    item_t7.on_time     = value_t7[0];
    item_t7.burst       = '0;
    item_t7.burst.kind  = burst_t7.kind;
    item_t7.burst.index = burst_t7.index;
    item_t7.burst.first = burst_t7.first;
    item_t7.burst.last  = burst_t7.last;
    if (burst_t7.first) begin
      item_t7.burst.preload = preload_t7;
    end
    detector_previous_t7 = history_t7.previous_on_time;
    if (control_t7.strobes == 2'd1) begin
      if (control_t7.first_on_time) begin
        history_next_t7.previous_on_time = value_t7[0];
      end else begin
        history_next_t7.pending_mid = value_t7[0];
      end
    end else if (control_t7.strobes == 2'd2) begin
      if (control_t7.first_on_time) begin
        history_next_t7.previous_on_time = value_t7[0];
        history_next_t7.pending_mid      = value_t7[1];
      end else begin
        item_t7.mid                      = value_t7[0];
        item_t7.on_time                  = value_t7[1];
        history_next_t7.pending_mid      = value_t7[0];
        history_next_t7.previous_on_time = value_t7[1];
      end
    end
  end

  assign current_t7 = control_t7.valid && !is_stale(control_t7.tag, regs_state);
  assign history_change_t7 = (control_t7.strobes != 2'd0) || control_t7.step;
  assign history_write_t7 = current_t7 && history_change_t7;
  assign push_t7 = current_t7 && control_t7.emits;
  assign detect_t7 = push_t7 && control_t7.closed && (config_q[carrier_t7].modulation != MOD_OQPSK);

  // ==========================================================================
  // T8 to T10: Gardner detector
  // ==========================================================================
  logic                              error_valid;
  svk_tag_t                          error_tag;
  logic                              error_gains;
  timing_error_t                     error_value;
  logic          [DETECT_STAGES-1:0] detect_stage_valid;
  svk_tag_t      [DETECT_STAGES-1:0] detect_stage_tag;

  svk_timing_detector u_detector (
      .clk           (clk),
      .rst_n         (rst_n),
      .detect_t7     (detect_t7),
      .tag_t7        (control_t7.tag),
      .gains_t7      (control_t7.gains),
      .previous_t7   (detector_previous_t7),
      .mid_t7        (item_t7.mid),
      .on_time_t7    (item_t7.on_time),
      .squash_valid  (squash_valid),
      .squash_carrier(squash_carrier),
      .error_valid   (error_valid),
      .error_tag     (error_tag),
      .error_gains   (error_gains),
      .error_value   (error_value),
      .stage_valid   (detect_stage_valid),
      .stage_tag     (detect_stage_tag)
  );

  // ==========================================================================
  // Loop filters
  // ==========================================================================
  logic     [LOOP_STAGES-1:0] loop_stage_valid;
  svk_tag_t [LOOP_STAGES-1:0] loop_stage_tag;

  svk_timing_loop #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_loop (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_config               (config_q),
      .regs_state                (regs_state),
      .regs_restart              (regs_restart),
      .detect_valid              (error_valid),
      .detect_tag                (error_tag),
      .detect_gains              (error_gains),
      .detect_error              (error_value),
      .squash_valid              (squash_valid),
      .squash_carrier            (squash_carrier),
      .clear_valid               (issue_t0 && (burst_step_t0 || burst_leave_t0)),
      .clear_carrier             (carrier_t0),
      .carrier_timing_lock       (carrier_timing_lock),
      .carrier_timing_error_valid(carrier_timing_error_valid),
      .carrier_timing_error_item (carrier_timing_error_item),
      .fill_request              (fill_request),
      .fill_carrier              (fill_carrier),
      .fill_step                 (fill_step),
      .stage_valid               (loop_stage_valid),
      .stage_tag                 (loop_stage_tag)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] output_stale;

  svk_timing_output #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DEPTH       (OUTPUT_DEPTH)
  ) u_output (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_restart        (regs_restart),
      .push_valid          (push_t7),
      .push_ready          (push_ready),
      .push_item           (item_t7),
      .timing_carrier_valid(timing_carrier_valid),
      .timing_carrier_ready(timing_carrier_ready),
      .timing_carrier_item (timing_carrier_item),
      .level               (output_level),
      .stale_held          (output_stale)
  );

  // Items between issue and the output queue
  always_comb begin
    inflight_items = LEVEL_BITS'(control_t1.valid && control_t1.emits);
    for (int stage = 2; stage <= 7; stage++) begin
      inflight_items = inflight_items +
                       LEVEL_BITS'(control_pipe[stage].valid && control_pipe[stage].emits);
    end
  end

  // ==========================================================================
  // T8: interpolants of waiting burst carriers to svk_burst
  // ==========================================================================
  // The open loop runs at W_n, which is at most one interval, and yields at
  // most one interpolant a sample. The port therefore needs no queue.
  logic burst_valid_t8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_t8 <= 1'b0;
    end else begin
      burst_valid_t8 <= current_t7 && control_t7.send && (control_t7.strobes != 2'd0);
    end
  end

  always_ff @(posedge clk) begin
    timing_burst_item.tag     <= control_t7.tag;
    timing_burst_item.on_time <= control_t7.first_on_time;
    timing_burst_item.count   <= burst_t7.count;
    timing_burst_item.value   <= value_t7[0];
  end

  assign timing_burst_valid = burst_valid_t8;

  // ==========================================================================
  // Idle report
  // ==========================================================================
  localparam int unsigned PIPE_STAGES = 8 + DETECT_STAGES + LOOP_STAGES;

  logic     [PIPE_STAGES-1:0] pipe_valid;
  svk_tag_t [PIPE_STAGES-1:0] pipe_tag;

  always_comb begin
    pipe_valid[0] = control_t1.valid;
    pipe_tag[0]   = control_t1.tag;
    for (int stage = 2; stage <= 7; stage++) begin
      pipe_valid[stage-1] = control_pipe[stage].valid;
      pipe_tag[stage-1]   = control_pipe[stage].tag;
    end
    pipe_valid[7+:DETECT_STAGES]             = detect_stage_valid;
    pipe_tag[7+:DETECT_STAGES]               = detect_stage_tag;
    pipe_valid[7+DETECT_STAGES+:LOOP_STAGES] = loop_stage_valid;
    pipe_tag[7+DETECT_STAGES+:LOOP_STAGES]   = loop_stage_tag;
    pipe_valid[PIPE_STAGES-1]                = burst_valid_t8;
    pipe_tag[PIPE_STAGES-1]                  = timing_burst_item.tag;
  end

  // Idle is registered to keep regs_state and the input item off a path to an
  // output. It counts the item accepted in the clock, which is held in the next,
  // and the registers ignore it in the restart clock and the one after.
  localparam int unsigned HELD_ITEMS = PIPE_STAGES + INPUT_SLOTS + 1;

  logic     [  HELD_ITEMS-1:0] held_valid;
  svk_tag_t [  HELD_ITEMS-1:0] held_tag;
  logic     [NUM_CARRIERS-1:0] idle_next;

  always_comb begin
    held_valid = {engine_timing_valid && engine_timing_ready, input_slot_valid, pipe_valid};
    held_tag   = {engine_timing_item.tag, input_slot_tag, pipe_tag};
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      idle_next[carrier] = !output_stale[carrier];
      for (int item = 0; item < HELD_ITEMS; item++) begin
        if (held_valid[item] && (carrier_index(
                held_tag[item].carrier
            ) == index_t'(carrier)) && (held_tag[item].epoch != regs_state[carrier].epoch)) begin
          idle_next[carrier] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_regs_idle <= '1;
    end else begin
      timing_regs_idle <= idle_next;
    end
  end

endmodule

// ============================================================================
// svk_carrier.sv : AGC, Costas loop, lock, MER and soft quantizer
// ============================================================================

module svk_carrier
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  svk_carrier_config_t    [NUM_CARRIERS-1:0]       regs_config,
    input  svk_carrier_state_t     [NUM_CARRIERS-1:0]       regs_state,
    input  logic                   [NUM_CARRIERS-1:0]       regs_restart,
    input  logic                                            timing_carrier_valid,
    output logic                                            timing_carrier_ready,
    input  svk_interp_item_t                                timing_carrier_item,
    input  logic                                            acq_carrier_valid,
    input  svk_preload_item_t                               acq_carrier_item,
    input  logic                   [NUM_CARRIERS-1:0]       resolver_carrier_lock,
    input  logic                   [NUM_CARRIERS-1:0]       framer_carrier_lock,
    output logic                                            carrier_timing_error_valid,
    output svk_timing_error_item_t                          carrier_timing_error_item,
    output logic                                            carrier_resolver_valid,
    input  logic                                            carrier_resolver_ready,
    output svk_soft_item_t                                  carrier_resolver_item,
    output logic                   [NUM_CARRIERS-1:0]       carrier_acq_request,
    output logic                   [NUM_CARRIERS-1:0]       carrier_acq_request_parity,
    output logic                   [NUM_CARRIERS-1:0]       carrier_acq_preloaded,
    output logic                   [NUM_CARRIERS-1:0]       carrier_timing_lock,
    output logic                   [NUM_CARRIERS-1:0]       carrier_regs_lock,
    output logic                   [NUM_CARRIERS-1:0]       carrier_regs_lock_lost,
    output logic                   [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
    output logic                   [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
    output logic                   [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
    output logic                   [NUM_CARRIERS-1:0]       carrier_regs_idle,
    output logic                   [NUM_CARRIERS-1:0]       carrier_timing_abandon,
    output logic                   [NUM_CARRIERS-1:0]       carrier_regs_burst_abandoned,
    output logic                   [NUM_CARRIERS-1:0]       carrier_regs_burst_confirmed
);

  // ==========================================================================
  // Constants and helpers
  // ==========================================================================
  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned OUTPUT_DEPTH = 11;
  localparam int unsigned STAGES = 7;
  localparam int unsigned SOFT_STAGES = 9;
  localparam int unsigned QUEUE_DEPTH = NUM_CARRIERS + 2;

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic stale(input svk_tag_t tag,
                                 input svk_carrier_state_t [NUM_CARRIERS-1:0] state);
    return is_stale(tag, state[carrier_index(tag.carrier)]);
  endfunction

  // ==========================================================================
  // Input queue and configuration copy
  // ==========================================================================
  // The configuration only changes in a restart clock, and a symbol that is not
  // stale reaches it no earlier than the second restart of a start, so a copy
  // one clock late keeps regs_config off the loop and AGC paths.
  svk_carrier_config_t [      NUM_CARRIERS-1:0] config_q;
  logic                                         symbol_valid;
  logic                                         symbol_ready;
  svk_carrier_input_t                           input_entry;
  svk_carrier_input_t                           symbol_entry;
  svk_interp_item_t                             symbol_item;
  logic                [      NUM_CARRIERS-1:0] carrier_free_c0;
  logic                [CARRIER_INDEX_BITS-1:0] carrier_c0;
  logic                [       QUEUE_DEPTH-1:0] input_slot_valid;
  svk_carrier_input_t  [       QUEUE_DEPTH-1:0] input_slot_entry;
  svk_tag_t            [       QUEUE_DEPTH-1:0] input_slot_tag;

  always_ff @(posedge clk) begin
    config_q <= regs_config;
  end

  svk_carrier_queue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DEPTH       (QUEUE_DEPTH)
  ) u_input (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_state  (regs_state),
      .push_valid  (timing_carrier_valid),
      .push_ready  (timing_carrier_ready),
      .push_item   (input_entry),
      .carrier_free(carrier_free_c0),
      .pop_valid   (symbol_valid),
      .pop_ready   (symbol_ready),
      .pop_item    (symbol_entry),
      .pop_carrier (carrier_c0),
      .slot_valid  (input_slot_valid),
      .slot_item   (input_slot_entry)
  );

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      input_slot_tag[slot] = input_slot_entry[slot].symbol.tag;
    end
  end

  assign symbol_item = symbol_entry.symbol;

  // ==========================================================================
  // Preloads
  // ==========================================================================
  // A preload goes to the first current symbol accepted after it, so it is
  // taken into the input buffer with that symbol rather than at issue.
  logic   [NUM_CARRIERS-1:0]                  preload_pending_q;
  logic   [NUM_CARRIERS-1:0][PHASE_WIDTH-1:0] preload_frequency_q;
  logic   [NUM_CARRIERS-1:0]                  busy_q;
  logic                                       preload_ok;
  index_t                                     preload_carrier;
  index_t                                     accept_carrier;
  logic                                       accept_current;

  assign preload_carrier = carrier_index(acq_carrier_item.tag.carrier);
  assign preload_ok = acq_carrier_valid && !stale(acq_carrier_item.tag, regs_state);
  assign accept_carrier = carrier_index(timing_carrier_item.tag.carrier);
  assign accept_current = timing_carrier_valid && timing_carrier_ready && !stale(
      timing_carrier_item.tag, regs_state
  );

  always_comb begin
    input_entry.symbol    = timing_carrier_item;
    input_entry.preload   = preload_pending_q[accept_carrier];
    input_entry.frequency = preload_frequency_q[accept_carrier];
  end

  // ==========================================================================
  // C0: issue
  // ==========================================================================
  index_t                               retire_carrier_c0;
  logic                                 stale_c0;
  logic                                 credit_ok_c0;
  logic                                 issue_c0;
  logic                                 drop_c0;
  svk_carrier_control_t [SOFT_STAGES:1] control;
  // Each stage reads only the position flags that it acts on
  /* verilator lint_off UNUSEDSIGNAL */
  svk_carrier_burst_t   [SOFT_STAGES:1] burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 context_write_c7;

  // One symbol of a carrier in flight; the next may issue while the last retires.
  // A dropped burst symbol waits the same way, because the symbol ahead of it
  // can still abandon or end the burst. The queue offers only symbols of free
  // carriers.
  assign retire_carrier_c0 = carrier_index(control[STAGES].tag.carrier);
  assign stale_c0 = stale(symbol_item.tag, regs_state);

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      carrier_free_c0[c] = !busy_q[c] || (control[STAGES].valid && (retire_carrier_c0 == index_t'(c)));
    end
  end

  assign symbol_ready = stale_c0 || drop_c0 || credit_ok_c0;
  assign issue_c0     = symbol_valid && !stale_c0 && !drop_c0 && credit_ok_c0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q            <= '0;
      preload_pending_q <= '0;
    end else begin
      if (control[STAGES].valid) begin
        busy_q[carrier_index(control[STAGES].tag.carrier)] <= 1'b0;
      end
      if (issue_c0) begin
        busy_q[carrier_c0] <= 1'b1;
      end
      if (accept_current) begin
        preload_pending_q[accept_carrier] <= 1'b0;
      end
      if (preload_ok) begin
        preload_pending_q[preload_carrier] <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          preload_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (preload_ok) begin
      preload_frequency_q[preload_carrier] <= acq_carrier_item.frequency;
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  logic        [PHASE_WIDTH-1:0] preload_frequency_c1;
  svk_symbol_t                   mid_c1;
  svk_symbol_t                   on_time_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control <= '0;
    end else begin
      control[1].valid   <= issue_c0;
      control[1].tag     <= symbol_item.tag;
      control[1].preload <= symbol_entry.preload;
      for (int stage = 2; stage <= SOFT_STAGES; stage++) begin
        control[stage] <= control[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    preload_frequency_c1 <= symbol_entry.frequency;
    mid_c1               <= symbol_item.mid;
    on_time_c1           <= symbol_item.on_time;
  end

  // ==========================================================================
  // Preload parity
  // ==========================================================================
  logic symbol_parity_c7;

  svk_carrier_parity #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_STAGES (SOFT_STAGES)
  ) u_parity (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_state                (regs_state),
      .regs_restart              (regs_restart),
      .control                   (control),
      .carrier_c0                (carrier_c0),
      .preload_c0                (symbol_entry.preload),
      .symbol_parity_c7          (symbol_parity_c7),
      .carrier_acq_request_parity(carrier_acq_request_parity)
  );

  // ==========================================================================
  // Context store, read at C0 and C2, written at retire
  // ==========================================================================
  svk_carrier_front_t                         front_read_c1;
  svk_carrier_front_t                         front_next_c7;
  svk_carrier_back_t                          back_read_c3;
  svk_carrier_back_t                          back_next_c7;
  svk_carrier_front_t                         front_c1;
  svk_carrier_back_t                          back_c3;
  rail_t                                      decision_i_c4;
  rail_t                                      decision_q_c4;
  wide_rail_t                                 magnitude_i_c4;
  wide_rail_t                                 magnitude_q_c4;
  svk_carrier_back_t                          back_c6;
  logic               [    MISMATCH_BITS-1:0] mismatches_next_c6;
  logic               [BURST_NOISE_WIDTH-1:0] burst_noise_c7;
  logic               [     NUM_CARRIERS-1:0] burst_lock;

  assign context_write_c7 = control[STAGES].valid && !stale(control[STAGES].tag, regs_state);

  svk_context_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .WIDTH       ($bits(svk_carrier_front_t)),
      .INITIAL     (FRONT_INITIAL)
  ) u_front_context (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_restart (regs_restart),
      .read_enable  (issue_c0),
      .read_carrier (carrier_c0),
      .read_data    (front_read_c1),
      .write_enable (context_write_c7),
      .write_carrier(carrier_index(control[STAGES].tag.carrier)),
      .write_data   (front_next_c7)
  );

  svk_context_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .WIDTH       ($bits(svk_carrier_back_t))
  ) u_back_context (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_restart (regs_restart),
      .read_enable  (control[2].valid),
      .read_carrier (carrier_index(control[2].tag.carrier)),
      .read_data    (back_read_c3),
      .write_enable (context_write_c7),
      .write_carrier(carrier_index(control[STAGES].tag.carrier)),
      .write_data   (back_next_c7)
  );

  // ==========================================================================
  // Burst positions and context preloads
  // ==========================================================================
  svk_carrier_burst #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_STAGES (SOFT_STAGES)
  ) u_burst (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_config                 (config_q),
      .regs_state                  (regs_state),
      .regs_restart                (regs_restart),
      .carrier_c0                  (carrier_c0),
      .position_c0                 (symbol_item.burst),
      .pop_c0                      (symbol_valid && symbol_ready && !stale_c0),
      .issue_c0                    (issue_c0),
      .drop_c0                     (drop_c0),
      .control                     (control),
      .preload_frequency_c1        (preload_frequency_c1),
      .front_read_c1               (front_read_c1),
      .front_c1                    (front_c1),
      .back_read_c3                (back_read_c3),
      .back_c3                     (back_c3),
      .decision_i_c4               (decision_i_c4),
      .decision_q_c4               (decision_q_c4),
      .magnitude_i_c4              (magnitude_i_c4),
      .magnitude_q_c4              (magnitude_q_c4),
      .mismatches_c6               (back_c6.mismatches),
      .mismatches_next_c6          (mismatches_next_c6),
      .burst                       (burst),
      .noise_c7                    (burst_noise_c7),
      .burst_lock                  (burst_lock),
      .carrier_timing_abandon      (carrier_timing_abandon),
      .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
      .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed)
  );

  // ==========================================================================
  // C1: AGC and NCO phases
  // ==========================================================================
  svk_symbol_t        on_time_c3;
  svk_symbol_t        mid_c3;
  logic        [15:0] gain_c1;
  svk_symbol_t        on_agc_c1;
  svk_symbol_t        mid_agc_c1;
  logic        [ 9:0] mid_index_c1;

  assign gain_c1 = front_c1.gain[GAIN_BITS-1-:16];
  assign on_agc_c1.i = saturate_rail((36'($signed({1'b0, gain_c1})) * 36'(on_time_c1.i)) >>> 12);
  assign on_agc_c1.q = saturate_rail((36'($signed({1'b0, gain_c1})) * 36'(on_time_c1.q)) >>> 12);
  assign mid_agc_c1.i = saturate_rail((36'($signed({1'b0, gain_c1})) * 36'(mid_c1.i)) >>> 12);
  assign mid_agc_c1.q = saturate_rail((36'($signed({1'b0, gain_c1})) * 36'(mid_c1.q)) >>> 12);
  // Mid interpolant is half a symbol earlier; only the table index is needed
  assign mid_index_c1 = 10'((front_c1.phase - PHASE_WIDTH'($signed(
      front_c1.frequency
  ) >>> 1)) >> 22);

  svk_carrier_rotator u_on_time_rotator (
      .clk           (clk),
      .phase_index_c1(front_c1.phase[PHASE_WIDTH-1-:10]),
      .point_c1      (on_agc_c1),
      .point_c3      (on_time_c3)
  );

  svk_carrier_rotator u_mid_rotator (
      .clk           (clk),
      .phase_index_c1(mid_index_c1),
      .point_c1      (mid_agc_c1),
      .point_c3      (mid_c3)
  );

  svk_carrier_front_t front_c2;
  svk_carrier_front_t front_c3;
  svk_carrier_front_t front_c4;
  svk_carrier_front_t front_c5;
  svk_carrier_front_t front_c6;

  always_ff @(posedge clk) begin
    front_c2 <= front_c1;
    front_c3 <= front_c2;
    front_c4 <= front_c3;
    front_c5 <= front_c4;
    front_c6 <= front_c5;
  end

  // ==========================================================================
  // C3 to C5: decisions and error terms
  // ==========================================================================
  svk_modulation_e        modulation_c3;
  logic            [15:0] reference_c3;

  assign modulation_c3 = config_q[carrier_index(control[3].tag.carrier)].modulation;
  assign reference_c3  = config_q[carrier_index(control[3].tag.carrier)].agc_reference;

  logic                           decide_c5;
  wide_rail_t                     costas_c5;
  wide_rail_t                     amplitude_c5;
  logic signed [SYMBOL_WIDTH+1:0] metric_c5;
  logic signed [SYMBOL_WIDTH+2:0] turn_difference_c5;
  logic signed [SYMBOL_WIDTH+1:0] error_i_c5;
  logic signed [SYMBOL_WIDTH+1:0] error_q_c5;
  wide_rail_t                     ideal_i_c5;
  wide_rail_t                     ideal_q_c5;

  svk_carrier_decision u_decision (
      .clk                (clk),
      .modulation_c3      (modulation_c3),
      .reference_c3       (reference_c3),
      .tail_c3            (burst[3].tail),
      .negative_c3        (burst[3].negative),
      .primed_c3          (back_c3.primed),
      .previous_on_time_c3(back_c3.previous_on_time),
      .on_time_c3         (on_time_c3),
      .mid_c3             (mid_c3),
      .decision_i_c4      (decision_i_c4),
      .decision_q_c4      (decision_q_c4),
      .magnitude_i_c4     (magnitude_i_c4),
      .magnitude_q_c4     (magnitude_q_c4),
      .decide_c5          (decide_c5),
      .costas_c5          (costas_c5),
      .amplitude_c5       (amplitude_c5),
      .metric_c5          (metric_c5),
      .turn_difference_c5 (turn_difference_c5),
      .error_i_c5         (error_i_c5),
      .error_q_c5         (error_q_c5),
      .ideal_i_c5         (ideal_i_c5),
      .ideal_q_c5         (ideal_q_c5)
  );

  // OQPSK Gardner differences and history
  svk_carrier_back_t                  back_c4;
  svk_symbol_t                        on_time_c4;
  rail_t                              mid_q_c4;
  rail_t                              mid_i_c4;
  logic signed       [SYMBOL_WIDTH:0] detector_i_c4;
  logic signed       [SYMBOL_WIDTH:0] detector_q_c4;

  always_ff @(posedge clk) begin
    back_c4 <= back_c3;
    on_time_c4 <= on_time_c3;
    mid_q_c4 <= mid_c3.q;
    mid_i_c4 <= mid_c3.i;
    detector_i_c4 <= (SYMBOL_WIDTH + 1)'(back_c3.previous_on_time.i) - (SYMBOL_WIDTH + 1)'(on_time_c3.i);
    detector_q_c4 <= (SYMBOL_WIDTH + 1)'(back_c3.previous_mid_q) - (SYMBOL_WIDTH + 1)'(mid_c3.q);
  end

  // ==========================================================================
  // C4: OQPSK Gardner products
  // ==========================================================================
  typedef logic signed [2*SYMBOL_WIDTH+2:0] detector_t;
  svk_carrier_back_t                      back_c5;
  svk_symbol_t                            on_time_c5;
  rail_t                                  mid_q_c5;
  logic signed       [2*SYMBOL_WIDTH+2:0] detector_c5;

  always_ff @(posedge clk) begin
    detector_c5        <= detector_t'(mid_i_c4) * detector_t'(detector_i_c4) +
                          detector_t'(back_c4.previous_on_time.q) * detector_t'(detector_q_c4);
    back_c5 <= back_c4;
    on_time_c5 <= on_time_c4;
    mid_q_c5 <= mid_q_c4;
  end

  // ==========================================================================
  // C5: products
  // ==========================================================================
  typedef logic signed [2*SYMBOL_WIDTH+4:0] power_t;
  index_t                                  carrier_c5;
  logic        [           GAIN_WIDTH-1:0] kp_c5;
  logic        [           GAIN_WIDTH-1:0] ki_c5;
  logic signed [GAIN_WIDTH+SYMBOL_WIDTH:0] proportional_c6;
  logic signed [GAIN_WIDTH+SYMBOL_WIDTH:0] integral_c6;
  logic        [       2*SYMBOL_WIDTH+3:0] error_power_c6;
  logic        [       2*SYMBOL_WIDTH+3:0] signal_power_c6;
  logic        [         SYMBOL_WIDTH+2:0] error_magnitude_c6;
  logic signed [       2*SYMBOL_WIDTH+2:0] detector_c6;
  logic                                    decide_c6;
  wide_rail_t                              amplitude_c6;
  logic signed [         SYMBOL_WIDTH+1:0] metric_c6;
  logic signed [         SYMBOL_WIDTH+2:0] turn_difference_c6;
  svk_symbol_t                             on_time_c6;
  rail_t                                   mid_q_c6;

  assign carrier_c5 = carrier_index(control[5].tag.carrier);
  assign kp_c5 = burst[5].burst_gains ? config_q[carrier_c5].burst_carrier_kp : config_q[carrier_c5].carrier_kp;
  assign ki_c5 = burst[5].burst_gains ? config_q[carrier_c5].burst_carrier_ki : config_q[carrier_c5].carrier_ki;

  always_ff @(posedge clk) begin
    proportional_c6 <= $signed({1'b0, kp_c5}) * costas_c5;
    integral_c6 <= $signed({1'b0, ki_c5}) * costas_c5;
    error_power_c6     <= (2 * SYMBOL_WIDTH + 4)'(power_t'(error_i_c5) * power_t'(error_i_c5) +
                                                 power_t'(error_q_c5) * power_t'(error_q_c5));
    signal_power_c6    <= (2 * SYMBOL_WIDTH + 4)'(power_t'(ideal_i_c5) * power_t'(ideal_i_c5) +
                                                 power_t'(ideal_q_c5) * power_t'(ideal_q_c5));
    error_magnitude_c6 <= (SYMBOL_WIDTH + 3)'(error_i_c5[SYMBOL_WIDTH+1] ? -error_i_c5 : error_i_c5) +
                          (SYMBOL_WIDTH + 3)'(error_q_c5[SYMBOL_WIDTH+1] ? -error_q_c5 : error_q_c5);
    detector_c6 <= detector_c5;
    decide_c6 <= decide_c5;
    amplitude_c6 <= amplitude_c5;
    metric_c6 <= metric_c5;
    turn_difference_c6 <= turn_difference_c5;
    back_c6 <= back_c5;
    on_time_c6 <= on_time_c5;
    mid_q_c6 <= mid_q_c5;
  end

  // ==========================================================================
  // C6: loop and AGC
  // ==========================================================================
  logic               [            15:0] reference_c6;
  logic               [             4:0] agc_shift_c6;
  index_t                                carrier_c6;
  logic                                  stale_c6;
  logic                                  loop_closed_c6;
  logic                                  lock_loop_closed_c6;
  logic               [NUM_CARRIERS-1:0] state_lock;
  logic                                  mer_end_c6;
  logic               [            15:0] noise_c6;
  svk_carrier_front_t                    front_next_c6;
  svk_carrier_back_t                     back_next_c6;
  svk_carrier_back_t                     estimator_back_c6;
  logic signed        [   GAIN_BITS+1:0] gain_sum_c6;

  assign carrier_c6 = carrier_index(control[6].tag.carrier);
  assign reference_c6 = config_q[carrier_c6].agc_reference;
  assign agc_shift_c6 = config_q[carrier_c6].agc_shift;
  assign stale_c6 = stale(control[6].tag, regs_state);

  assign gain_sum_c6 = $signed(
      {2'b00, front_c6.gain}
  ) + (GAIN_BITS + 2)'(((GAIN_BITS + 2)'($signed(
      {1'b0, reference_c6}
  )) - (GAIN_BITS + 2)'(amplitude_c6)) <<< 5 >>> agc_shift_c6);

  // ==========================================================================
  // C6: quarter turn of a locked OQPSK carrier
  // ==========================================================================
  logic [TURN_SCORE_BITS-1:0] turn_score_next_c6;
  logic                       turn_hold_c6;
  logic                       quarter_turn_c6;
  logic [    PHASE_WIDTH-1:0] turn_offset_c6;
  logic                       oqpsk_c6;

  assign oqpsk_c6 = (config_q[carrier_c6].modulation == MOD_OQPSK);

  svk_carrier_turn #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_STAGES (SOFT_STAGES)
  ) u_turn (
      .reference_c6      (reference_c6),
      .decide_c6         (decide_c6),
      .oqpsk_c6          (oqpsk_c6),
      .carrier_c6        (carrier_c6),
      .carrier_regs_lock (carrier_regs_lock),
      .control           (control),
      .stored_score_c6   (back_c6.turn_score),
      .turn_difference_c6(turn_difference_c6),
      .turn_hold_c6      (turn_hold_c6),
      .quarter_turn_c6   (quarter_turn_c6),
      .turn_offset_c6    (turn_offset_c6),
      .turn_score_next_c6(turn_score_next_c6)
  );

  always_comb begin
    front_next_c6 = front_c6;
    front_next_c6.phase = front_c6.phase + front_c6.frequency;
    if (loop_closed_c6) begin
      front_next_c6.frequency = front_c6.frequency + PHASE_WIDTH'(integral_c6 >>> 5);
      front_next_c6.phase     = front_c6.phase + front_next_c6.frequency + PHASE_WIDTH'(proportional_c6 <<< 1) +
                                turn_offset_c6;
    end
    if (decide_c6) begin
      if (gain_sum_c6 < 0) begin
        front_next_c6.gain = '0;
      end else if (gain_sum_c6 > $signed((GAIN_BITS + 2)'({GAIN_BITS{1'b1}}))) begin
        front_next_c6.gain = '1;
      end else begin
        front_next_c6.gain = gain_sum_c6[GAIN_BITS-1:0];
      end
    end
  end

  svk_carrier_estimator #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_estimator (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_config             (config_q),
      .regs_state              (regs_state),
      .regs_restart            (regs_restart),
      .resolver_carrier_lock   (resolver_carrier_lock),
      .framer_carrier_lock     (framer_carrier_lock),
      .control_c6              (control[6]),
      .burst_c6                (burst[6].item),
      .decide_c6               (decide_c6 && !burst[6].tail),
      .back_c6                 (back_c6),
      .metric_c6               (metric_c6),
      .error_power_c6          (error_power_c6),
      .signal_power_c6         (signal_power_c6),
      .error_magnitude_c6      (error_magnitude_c6),
      .estimator_back_next_c6  (estimator_back_c6),
      .estimator_loop_closed_c6(lock_loop_closed_c6),
      .estimator_mer_end_c6    (mer_end_c6),
      .estimator_noise_c6      (noise_c6),
      .carrier_acq_request     (carrier_acq_request),
      .carrier_acq_preloaded   (carrier_acq_preloaded),
      .carrier_timing_lock     (carrier_timing_lock),
      .carrier_regs_lock       (state_lock),
      .carrier_regs_lock_lost  (carrier_regs_lock_lost),
      .carrier_regs_mer_error  (carrier_regs_mer_error),
      .carrier_regs_mer_signal (carrier_regs_mer_signal),
      .carrier_regs_noise      (carrier_regs_noise)
  );

  // The lock state machine does not run for a burst carrier, whose loop runs
  // on every tail and payload symbol and whose lock follows the burst
  assign loop_closed_c6 = lock_loop_closed_c6 || (burst[6].item && decide_c6);
  assign carrier_regs_lock = state_lock | burst_lock;

  always_comb begin
    back_next_c6                  = estimator_back_c6;
    back_next_c6.mismatches       = mismatches_next_c6;
    back_next_c6.primed           = 1'b1;
    back_next_c6.turn_score       = turn_score_next_c6;
    back_next_c6.previous_on_time = on_time_c6;
    back_next_c6.previous_mid_q   = mid_q_c6;
  end

  // ==========================================================================
  // C7: retire, timing error, soft item
  // ==========================================================================
  logic        decide_c7;
  logic        mer_end_c7;
  logic [15:0] noise_c7;
  logic        quarter_turn_c7;

  always_ff @(posedge clk) begin
    front_next_c7   <= front_next_c6;
    back_next_c7    <= back_next_c6;
    decide_c7       <= decide_c6;
    mer_end_c7      <= mer_end_c6;
    noise_c7        <= noise_c6;
    quarter_turn_c7 <= quarter_turn_c6;
  end

  // Timing error for OQPSK carriers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_timing_error_valid <= 1'b0;
    end else begin
      carrier_timing_error_valid <= control[6].valid && !stale_c6 &&
                                    (config_q[carrier_c6].modulation == MOD_OQPSK);
    end
  end

  always_ff @(posedge clk) begin
    carrier_timing_error_item.tag   <= control[6].tag;
    carrier_timing_error_item.error <= turn_hold_c6 ? '0 : saturate_rail(36'(detector_c6 >>> 15));
  end

  // Soft decisions
  svk_soft_item_t                     soft_item_c7;
  svk_soft_item_t                     soft_item_c9;
  logic                               decide_c9;
  logic                               push_c9;
  svk_modulation_e                    modulation_c4;
  logic            [NUM_CARRIERS-1:0] soft_stale;

  assign modulation_c4 = config_q[carrier_index(control[4].tag.carrier)].modulation;
  assign soft_item_c7.tag = control[7].tag;
  assign soft_item_c7.carrier_lock = carrier_regs_lock[carrier_index(
      control[7].tag.carrier
  )] || burst[7].item;
  assign soft_item_c7.quarter_turn = quarter_turn_c7;
  assign soft_item_c7.preload_parity = symbol_parity_c7;
  assign soft_item_c7.soft_values = '0;
  assign soft_item_c7.burst_start = burst[7].start;
  assign soft_item_c7.burst_end = burst[7].last;

  svk_carrier_soft #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_state    (regs_state),
      .regs_restart  (regs_restart),
      .modulation_c4 (modulation_c4),
      .decision_i_c4 (decision_i_c4),
      .decision_q_c4 (decision_q_c4),
      .magnitude_i_c4(magnitude_i_c4),
      .magnitude_q_c4(magnitude_q_c4),
      .carrier_c6    (control[6].tag.carrier),
      .item_c7       (soft_item_c7),
      .decide_c7     (decide_c7 && !burst[7].tail),
      .item_c9       (soft_item_c9),
      .decide_c9     (decide_c9),
      .window_end_c7 (context_write_c7 && (mer_end_c7 || burst[7].first)),
      .tag_c7        (control[7].tag),
      .noise_c7      (burst[7].first ? burst_noise_c7 : noise_c7),
      .stale_pending (soft_stale)
  );

  assign push_c9 = control[9].valid && decide_c9 && !stale(control[9].tag, regs_state);

  // ==========================================================================
  // Output queue and idle
  // ==========================================================================
  svk_carrier_output #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .OUTPUT_DEPTH(OUTPUT_DEPTH),
      .STAGES      (SOFT_STAGES),
      .INPUT_SLOTS (QUEUE_DEPTH)
  ) u_output (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_state            (regs_state),
      .regs_restart          (regs_restart),
      .input_slot_valid      (input_slot_valid),
      .input_slot_tag        (input_slot_tag),
      .accept_valid          (timing_carrier_valid && timing_carrier_ready),
      .accept_tag            (timing_carrier_item.tag),
      .control               (control),
      .soft_stale            (soft_stale),
      .push_valid            (push_c9),
      .push_item             (soft_item_c9),
      .carrier_resolver_valid(carrier_resolver_valid),
      .carrier_resolver_ready(carrier_resolver_ready),
      .carrier_resolver_item (carrier_resolver_item),
      .credit_ok             (credit_ok_c0),
      .carrier_regs_idle     (carrier_regs_idle)
  );

endmodule

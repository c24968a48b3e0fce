// ============================================================================
// svk_carrier_estimator.sv : lock state machine, lock timer, MER and noise
// ============================================================================

module svk_carrier_estimator
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                [NUM_CARRIERS-1:0] resolver_carrier_lock,
    input logic                [NUM_CARRIERS-1:0] framer_carrier_lock,

    // The soft schedule flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  svk_carrier_control_t                      control_c6,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      burst_c6,
    input  logic                                      decide_c6,
    input  svk_carrier_back_t                         back_c6,
    input  logic signed          [  SYMBOL_WIDTH+1:0] metric_c6,
    input  logic                 [2*SYMBOL_WIDTH+3:0] error_power_c6,
    input  logic                 [2*SYMBOL_WIDTH+3:0] signal_power_c6,
    input  logic                 [  SYMBOL_WIDTH+2:0] error_magnitude_c6,
    output svk_carrier_back_t                         estimator_back_next_c6,
    output logic                                      estimator_loop_closed_c6,
    output logic                                      estimator_mer_end_c6,
    output logic                 [              15:0] estimator_noise_c6,

    output logic [NUM_CARRIERS-1:0]       carrier_acq_request,
    output logic [NUM_CARRIERS-1:0]       carrier_acq_preloaded,
    output logic [NUM_CARRIERS-1:0]       carrier_timing_lock,
    output logic [NUM_CARRIERS-1:0]       carrier_regs_lock,
    output logic [NUM_CARRIERS-1:0]       carrier_regs_lock_lost,
    output logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
    output logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
    output logic [NUM_CARRIERS-1:0][15:0] carrier_regs_noise
);

  logic [CARRIER_INDEX_BITS-1:0] carrier;
  logic                          current;
  logic [                  15:0] lock_threshold;
  logic [                   3:0] lock_window;
  logic [                   3:0] mer_window;
  logic [                  15:0] lock_timeout;

  assign carrier        = CARRIER_INDEX_BITS'(control_c6.tag.carrier);
  assign current        = control_c6.valid && !is_stale(control_c6.tag, regs_state[carrier]);
  assign lock_threshold = regs_config[carrier].lock_threshold;
  assign lock_window    = regs_config[carrier].lock_window_log2;
  assign mer_window     = regs_config[carrier].mer_window_log2;
  assign lock_timeout   = regs_config[carrier].carrier_lock_timeout;

  // ==========================================================================
  // MER and noise window
  // ==========================================================================
  logic [SUM_BITS-1:0] error_sum;
  logic [SUM_BITS-1:0] signal_sum;
  logic [SUM_BITS-1:0] noise_sum;

  assign error_sum = add_saturate(back_c6.error_sum, SUM_BITS'(error_power_c6 >> 16));
  assign signal_sum = add_saturate(back_c6.signal_sum, SUM_BITS'(signal_power_c6 >> 16));
  assign noise_sum = add_saturate(back_c6.noise_sum, SUM_BITS'(error_magnitude_c6));
  assign estimator_mer_end_c6 = decide_c6 && ((back_c6.mer_count + 1'b1) == (COUNT_BITS'(1) << mer_window));

  always_comb begin
    logic [SUM_BITS-1:0] noise_mean;
    noise_mean         = noise_sum >> ({1'b0, mer_window} + 5'd1);
    estimator_noise_c6 = (noise_mean > SUM_BITS'(16'hffff)) ? 16'hffff : noise_mean[15:0];
  end

  // ==========================================================================
  // Decoding, registered at the unit boundary
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] decoding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q <= '0;
    end else begin
      decoding_q <= resolver_carrier_lock & framer_carrier_lock;
    end
  end

  // ==========================================================================
  // Lock state of the item's carrier
  // ==========================================================================
  svk_carrier_lock_e [NUM_CARRIERS-1:0] lock_state_q;
  svk_carrier_lock_e                    state_now;
  svk_carrier_lock_e                    state_next;
  logic                                 decoding;

  // A preload restarts the pull-in from any state. A burst carrier stays in
  // the acquire state, so that it never locks, times out or requests.
  assign state_now = burst_c6 ? LOCK_ACQUIRE : control_c6.preload ? LOCK_PULL_IN : lock_state_q[carrier];
  assign decoding = decoding_q[carrier];
  assign estimator_loop_closed_c6 = decide_c6 && (state_now != LOCK_ACQUIRE);

  // ==========================================================================
  // Lock window
  // ==========================================================================
  logic signed [SUM_BITS-1:0] lock_sum;
  logic signed [SUM_BITS-1:0] lock_mean;
  logic                       lock_end;
  logic                       lock_rise;
  logic                       lock_lost;

  assign lock_sum = back_c6.lock_sum + SUM_BITS'(metric_c6);
  assign lock_end  = estimator_loop_closed_c6 && ((back_c6.lock_count + 1'b1) == (COUNT_BITS'(1) << lock_window));
  assign lock_mean = lock_sum >>> lock_window;
  assign lock_rise = lock_end && (state_now == LOCK_PULL_IN) && (lock_mean >= $signed(
      SUM_BITS'(lock_threshold)
  ));
  assign lock_lost = lock_end && (state_now == LOCK_LOCKED) && (lock_mean < $signed(
      SUM_BITS'(lock_threshold >> 1)
  ));

  // ==========================================================================
  // Lock timer, counting pull-in decisions without decoding
  // ==========================================================================
  logic                  timer_run;
  logic [TIMER_BITS-1:0] timer_count;
  logic                  timer_expired;

  assign timer_run = decide_c6 && (state_now == LOCK_PULL_IN) && !decoding && (lock_timeout != '0);
  assign timer_count = back_c6.timer_count + 1'b1;
  assign timer_expired = timer_run && !lock_rise && (timer_count == {lock_timeout, TIMER_UNIT_BITS'(0)});

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_next = state_now;
    unique case (state_now)
      LOCK_PULL_IN: begin
        if (lock_rise) begin
          state_next = LOCK_LOCKED;
        end else if (timer_expired) begin
          state_next = LOCK_ACQUIRE;
        end
      end
      LOCK_LOCKED: begin
        if (lock_lost) begin
          state_next = decoding ? LOCK_PULL_IN : LOCK_ACQUIRE;
        end
      end
      default: begin
        state_next = LOCK_ACQUIRE;
      end
    endcase
  end

  // ==========================================================================
  // Next context
  // ==========================================================================
  always_comb begin
    estimator_back_next_c6 = back_c6;
    if (decide_c6) begin
      estimator_back_next_c6.error_sum  = estimator_mer_end_c6 ? '0 : error_sum;
      estimator_back_next_c6.signal_sum = estimator_mer_end_c6 ? '0 : signal_sum;
      estimator_back_next_c6.noise_sum  = estimator_mer_end_c6 ? '0 : noise_sum;
      estimator_back_next_c6.mer_count  = estimator_mer_end_c6 ? '0 : back_c6.mer_count + 1'b1;
    end
    if (estimator_loop_closed_c6) begin
      estimator_back_next_c6.lock_sum   = lock_end ? '0 : lock_sum;
      estimator_back_next_c6.lock_count = lock_end ? '0 : back_c6.lock_count + 1'b1;
    end
    if (decide_c6) begin
      estimator_back_next_c6.timer_count = timer_run ? timer_count : '0;
    end
  end

  // ==========================================================================
  // Status outputs and events
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_q <= {NUM_CARRIERS{LOCK_ACQUIRE}};
    end else begin
      if (current) begin
        lock_state_q[carrier] <= state_next;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          lock_state_q[c] <= LOCK_ACQUIRE;
        end
      end
    end
  end

  // A decoding carrier tracks its phase, so an OQPSK timing loop may close
  // before carrier lock. Its lock metric can stay below the threshold until
  // timing has converged.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      carrier_regs_lock[c] = (lock_state_q[c] == LOCK_LOCKED);
      carrier_timing_lock[c] = carrier_regs_lock[c] || ((lock_state_q[c] == LOCK_PULL_IN) && decoding_q[c]);
    end
  end

  // An expiry or a loss without decoding is the only way into acquisition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_regs_lock_lost  <= '0;
      carrier_acq_request     <= '0;
      carrier_acq_preloaded   <= '0;
      carrier_regs_mer_error  <= '0;
      carrier_regs_mer_signal <= '0;
      carrier_regs_noise      <= '0;
    end else begin
      carrier_regs_lock_lost <= '0;
      carrier_acq_request    <= '0;
      carrier_acq_preloaded  <= '0;
      if (current) begin
        carrier_regs_lock_lost[carrier] <= lock_lost;
        carrier_acq_request[carrier] <= (state_now != LOCK_ACQUIRE) && (state_next == LOCK_ACQUIRE);
        carrier_acq_preloaded[carrier] <= control_c6.preload;
        if (estimator_mer_end_c6) begin
          carrier_regs_mer_error[carrier]  <= error_sum;
          carrier_regs_mer_signal[carrier] <= signal_sum;
          carrier_regs_noise[carrier]      <= estimator_noise_c6;
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          carrier_regs_mer_error[c]  <= '0;
          carrier_regs_mer_signal[c] <= '0;
          carrier_regs_noise[c]      <= '0;
        end
      end
    end
  end

endmodule

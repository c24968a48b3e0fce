// ============================================================================
// svk_carrier_pkg.sv : carrier recovery contexts and arithmetic helpers
// ============================================================================

package svk_carrier_pkg;
  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned GAIN_BITS = 24;
  localparam int unsigned SUM_BITS = 32;
  localparam int unsigned COUNT_BITS = 16;
  localparam int unsigned TIMER_UNIT_BITS = 8;
  localparam int unsigned TIMER_BITS = 16 + TIMER_UNIT_BITS;
  localparam logic [GAIN_BITS-1:0] GAIN_ONE = GAIN_BITS'(1 << 20);
  localparam int unsigned TURN_SCORE_BITS = SYMBOL_WIDTH + 3;
  localparam int unsigned TURN_LIMIT_SHIFT = 4;
  localparam int unsigned TURN_HOLD_SHIFT = 2;
  localparam logic [PHASE_WIDTH-1:0] QUARTER_TURN = PHASE_WIDTH'(1) << (PHASE_WIDTH - 2);
  localparam int unsigned MISMATCH_BITS = BURST_CONFIRM_BITS;
  localparam int unsigned PRELOAD_PHASE_SHIFT = 4;

  typedef logic signed [SYMBOL_WIDTH-1:0] rail_t;
  typedef logic signed [SYMBOL_WIDTH:0] wide_rail_t;

  // Sums of two rails or two magnitudes reach 2^16, and their 8PSK weighted
  // values carry 12 fraction bits
  localparam int unsigned OPERAND_BITS = SYMBOL_WIDTH + 2;
  localparam int unsigned WEIGHT_SHIFT = 12;
  localparam int unsigned WEIGHTED_BITS = OPERAND_BITS + WEIGHT_SHIFT + 2;

  typedef logic signed [OPERAND_BITS-1:0] operand_t;
  typedef logic signed [WEIGHTED_BITS-1:0] weighted_t;

  localparam int COSINE_WEIGHT = 3784;
  localparam int SINE_WEIGHT = 1567;

  // Input buffer entry, with the preload decided at acceptance
  typedef struct packed {
    svk_interp_item_t       symbol;
    logic                   preload;
    logic [PHASE_WIDTH-1:0] frequency;
  } svk_carrier_input_t;

  // --------------------------------------------------------------------------
  // Per-carrier contexts
  // --------------------------------------------------------------------------
  // Loop state read at issue
  typedef struct packed {
    logic [PHASE_WIDTH-1:0] phase;
    logic [PHASE_WIDTH-1:0] frequency;
    logic [GAIN_BITS-1:0]   gain;
  } svk_carrier_front_t;

  // Estimator state and decision history, read two clocks later
  typedef struct packed {
    logic signed [SUM_BITS-1:0] lock_sum;
    logic [COUNT_BITS-1:0]      lock_count;
    logic [TIMER_BITS-1:0]      timer_count;
    logic [SUM_BITS-1:0]        error_sum;
    logic [SUM_BITS-1:0]        signal_sum;
    logic [SUM_BITS-1:0]        noise_sum;
    logic [COUNT_BITS-1:0]      mer_count;
    logic [TURN_SCORE_BITS-1:0] turn_score;
    logic                       primed;
    svk_symbol_t                previous_on_time;
    rail_t                      previous_mid_q;
    logic [MISMATCH_BITS-1:0]   mismatches;
  } svk_carrier_back_t;

  localparam svk_carrier_front_t FRONT_INITIAL = '{phase: '0, frequency: '0, gain: GAIN_ONE};

  // Acquisition and lock sequence of a carrier
  typedef enum logic [1:0] {
    LOCK_ACQUIRE = 2'd0,
    LOCK_PULL_IN = 2'd1,
    LOCK_LOCKED  = 2'd2
  } svk_carrier_lock_e;

  typedef struct packed {
    logic     valid;
    svk_tag_t tag;
    logic     preload;
  } svk_carrier_control_t;

  // Burst position of a symbol in flight; all zero for a continuous carrier
  typedef struct packed {
    logic item;
    logic tail;
    logic first;
    logic last;
    logic start;
    logic negative;
    logic counted;
    logic final_tail;
    logic burst_gains;
  } svk_carrier_burst_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  function automatic rail_t saturate_rail(input logic signed [35:0] value);
    if (value > 36'sd32767) begin
      return 16'sh7fff;
    end
    if (value < -36'sd32768) begin
      return 16'sh8000;
    end
    return value[SYMBOL_WIDTH-1:0];
  endfunction

  function automatic logic [SUM_BITS-1:0] add_saturate(input logic [SUM_BITS-1:0] sum,
                                                       input logic [SUM_BITS-1:0] term);
    logic [SUM_BITS:0] total;
    total = {1'b0, sum} + {1'b0, term};
    return total[SUM_BITS] ? '1 : total[SUM_BITS-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // 8PSK weights, round(4096 x), by shift and add
  // --------------------------------------------------------------------------
  // cos(pi/8): COSINE_WEIGHT = 4096 - 256 - 64 + 8
  function automatic weighted_t times_cosine(input operand_t value);
    weighted_t term;
    term = weighted_t'(value);
    return (term <<< 12) - (term <<< 8) - (term <<< 6) + (term <<< 3);
  endfunction

  // sin(pi/8): SINE_WEIGHT = 2048 - 512 + 32 - 1
  function automatic weighted_t times_sine(input operand_t value);
    weighted_t term;
    term = weighted_t'(value);
    return (term <<< 11) - (term <<< 9) + (term <<< 5) - term;
  endfunction

  // 2 sin(pi/8): 3135 = 2048 + 1024 + 64 - 1
  function automatic weighted_t times_chord(input operand_t value);
    weighted_t term;
    term = weighted_t'(value);
    return (term <<< 11) + (term <<< 10) + (term <<< 6) - term;
  endfunction

  // cos(pi/8) - sin(pi/8): 2217 = 2048 + 128 + 32 + 8 + 1
  function automatic weighted_t times_difference(input operand_t value);
    weighted_t term;
    term = weighted_t'(value);
    return (term <<< 11) + (term <<< 7) + (term <<< 5) + (term <<< 3) + term;
  endfunction

  function automatic wide_rail_t magnitude(input rail_t value);
    return value[SYMBOL_WIDTH-1] ? -wide_rail_t'(value) : wide_rail_t'(value);
  endfunction

  // The carrier field of the tag has already selected the state
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_stale(input svk_tag_t tag, input svk_carrier_state_t state);
    return !state.enable || (state.epoch != tag.epoch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

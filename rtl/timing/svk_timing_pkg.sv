// ============================================================================
// svk_timing_pkg.sv : types and helpers shared by the timing units
// ============================================================================

package svk_timing_pkg;

  import svk_pkg::*;

  localparam int unsigned INTEGRATOR_BITS = 32;
  localparam int unsigned FARROW_LANES = 2;
  localparam int unsigned PI_PATHS = 2;
  localparam int unsigned PATH_INTERNAL = 0;
  localparam int unsigned PATH_EXTERNAL = 1;

  // eta is U5.23, because a burst timing step may add up to 30 intervals
  localparam int unsigned ETA_BITS = TIMING_STEP_WIDTH + 4;

  typedef logic signed [TIMING_ERR_WIDTH-1:0] timing_error_t;

  // Per-sample control carried down the pipeline
  typedef struct packed {
    logic       valid;
    svk_tag_t   tag;
    logic [1:0] strobes;
    logic       first_on_time;
    logic       emits;
    logic       send;
    logic       closed;
    logic       gains;
    logic       step;
  } timing_control_t;

  // Count of the sample's first interpolant and position of its item
  typedef struct packed {
    logic [BURST_COUNT_BITS-1:0]   count;
    svk_burst_position_e           kind;
    logic [BURST_SYMBOLS_BITS-1:0] index;
    logic                          first;
    logic                          last;
  } timing_burst_t;

  // Event marks of a sample, taken from its carrier when it is accepted
  typedef struct packed {
    logic handoff;
    logic abandon;
  } timing_marks_t;

  // Input buffer entry
  typedef struct packed {
    svk_mf_item_t  item;
    timing_marks_t marks;
  } timing_input_t;

  // An item is stale once its carrier has restarted or stopped
  function automatic logic epoch_stale(input svk_epoch_t epoch, input svk_carrier_state_t state);
    return !state.enable || (state.epoch != epoch);
  endfunction

  // Clamps a wide signed value to the 16-bit symbol and error range
  function automatic logic signed [SYMBOL_WIDTH-1:0] saturate_word(input logic signed [34:0] value);
    if (value > 35'sd32767) begin
      return 16'sh7fff;
    end
    if (value < -35'sd32768) begin
      return 16'sh8000;
    end
    return value[SYMBOL_WIDTH-1:0];
  endfunction

endpackage

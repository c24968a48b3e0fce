// ============================================================================
// svk_burst_estimator_pkg.sv : estimator stage offsets, widths and types
// ============================================================================

package svk_burst_estimator_pkg;

  import svk_pkg::*;
  import svk_burst_pkg::*;

  // --------------------------------------------------------------------------
  // Stage offsets, clocks after detection_valid
  // --------------------------------------------------------------------------
  localparam int unsigned E_READ          = 1;
  localparam int unsigned E_ROTATE        = 2;
  localparam int unsigned E_PRODUCT       = 3;
  localparam int unsigned E_TREE          = 4;
  localparam int unsigned E_CENTRE        = 8;
  localparam int unsigned E_GROUP         = 9;
  localparam int unsigned E_LAG           = 10;
  localparam int unsigned ARCTAN_LATENCY  = 19;
  localparam int unsigned E_GROUP_ANGLES  = E_GROUP + ARCTAN_LATENCY;
  localparam int unsigned E_LAG_ANGLES    = E_LAG + ARCTAN_LATENCY;
  localparam int unsigned E_TIMING        = E_LAG_ANGLES;
  localparam int unsigned SQRT_LATENCY    = 8;
  localparam int unsigned RECIP_LATENCY   = 4;
  localparam int unsigned E_GAIN          = 45;
  localparam int unsigned E_PHASE         = 54;
  localparam int unsigned E_HANDOFF       = 55;
  localparam int unsigned LATENCY         = 57;

  // values stay in their register for this many clocks after the load
  localparam int unsigned HOLD_CLOCKS     = 4;
  localparam int unsigned CONTEXT_HOPS    = (LATENCY - 1) / HOLD_CLOCKS + 1;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned MULTIPLIERS     = 22;
  localparam int unsigned LAG8_PAIRS      = 56;
  localparam int unsigned PHASES          = 4;
  localparam int unsigned SQUARES         = WINDOW_VALUES / PHASES;
  localparam int unsigned BLOCKS          = 4;
  // A block sum reaches +8,192 when four values of -2,048 meet s(k) = -1, so
  // it is one bit wider than 14
  localparam int unsigned BLOCK_WIDTH     = 15;
  localparam int unsigned ENERGY_WIDTH    = 30;
  localparam int unsigned ARCTAN_INPUT    = 21;
  localparam int unsigned ARCTAN_WIDTH    = 23;
  localparam int unsigned MAGNITUDE_WIDTH = 22;
  localparam int unsigned SHIFT_BITS      = 5;
  localparam int unsigned ROOT_WIDTH      = 16;
  localparam int unsigned UNWRAP_WIDTH    = 27;
  localparam int unsigned SUM_WIDTH       = 17;
  localparam int unsigned RECIP_WIDTH     = 17;
  localparam int unsigned DELTA_LIMIT     = 16384;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef logic signed [ANGLE_WIDTH-1:0] svk_burst_angle_t;
  typedef logic [MAGNITUDE_WIDTH-1:0] svk_burst_magnitude_t;

  typedef struct packed {
    logic signed [ARCTAN_INPUT-1:0] i;
    logic signed [ARCTAN_INPUT-1:0] q;
  } svk_burst_vector_t;

  typedef struct packed {
    logic signed [BLOCK_WIDTH-1:0] i;
    logic signed [BLOCK_WIDTH-1:0] q;
  } svk_burst_block_t;

  // carried beside the datapath from detection_valid to the hand-off
  typedef struct packed {
    svk_tag_t                    tag;
    logic                        on_time;
    logic [BURST_COUNT_BITS-1:0] count;
    svk_modulation_e             modulation;
    logic [15:0]                 agc_reference;
  } svk_burst_context_t;

endpackage

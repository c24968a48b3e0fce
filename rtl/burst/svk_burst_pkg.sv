// ============================================================================
// svk_burst_pkg.sv : burst detector constants and internal records
// ============================================================================

package svk_burst_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned WINDOW_VALUES = 64;
  localparam int unsigned WINDOW_PRODUCTS = 63;
  localparam int unsigned SLOT_BITS = 6;
  localparam int unsigned VALUE_WIDTH = 12;
  localparam int unsigned PRODUCT_WIDTH = 13;
  localparam int unsigned CORR_WIDTH = 19;
  localparam int unsigned PAIR_CORR_WIDTH = 20;
  localparam int unsigned POWER_WIDTH = 31;
  localparam int unsigned PAIR_POWER_WIDTH = 32;
  localparam int unsigned PEAK_POWER_WIDTH = 39;
  localparam int unsigned ANGLE_WIDTH = 20;

  // --------------------------------------------------------------------------
  // Estimator constants
  // --------------------------------------------------------------------------
  localparam int unsigned ARCTAN_STEPS = 18;
  localparam logic [16:0] GAMMA_BPSK = 17'd20860;
  localparam logic [16:0] GAMMA_QPSK = 17'd29501;
  localparam logic [16:0] PSI_BPSK = 17'd11769;
  localparam logic [16:0] PSI_QPSK = 17'd16644;
  localparam logic [25:0] LAMBDA = 26'd41398913;

  // --------------------------------------------------------------------------
  // Window values and complex words
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [VALUE_WIDTH-1:0] i;
    logic signed [VALUE_WIDTH-1:0] q;
  } svk_burst_value_t;

  typedef struct packed {
    logic signed [CORR_WIDTH-1:0] i;
    logic signed [CORR_WIDTH-1:0] q;
  } svk_burst_corr_t;

  // one X word, slots in physical order; slot k of the RAM holds the value
  // written when the slot pointer was k
  typedef svk_burst_value_t [WINDOW_VALUES-1:0] svk_burst_window_t;

  typedef struct packed {
    svk_carrier_t carrier;
    logic         on_time;
  } svk_burst_window_address_t;

  // --------------------------------------------------------------------------
  // Detection record, correlator to estimator
  // --------------------------------------------------------------------------
  // centre is C(c), prior and after C(c - 1) and C(c + 1); newest_slot is
  // the X slot that holds x_c(63)
  typedef struct packed {
    svk_tag_t                    tag;
    logic                        on_time;
    logic [BURST_COUNT_BITS-1:0] count;
    logic [SLOT_BITS-1:0]        newest_slot;
    svk_burst_corr_t             prior;
    svk_burst_corr_t             centre;
    svk_burst_corr_t             after;
    logic [PEAK_POWER_WIDTH-1:0] power;
    logic [PAIR_POWER_WIDTH-1:0] pair_power;
  } svk_burst_detection_t;

endpackage

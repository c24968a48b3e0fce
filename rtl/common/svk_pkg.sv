// ============================================================================
// svk_pkg.sv : shared widths, types and stream items
// ============================================================================

package svk_pkg;

  // --------------------------------------------------------------------------
  // Build ranges
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_CARRIERS      = 16;
  localparam int unsigned MIN_INPUT_WIDTH   = 12;
  localparam int unsigned MAX_INPUT_WIDTH   = 16;
  localparam int unsigned MIN_SOFT_WIDTH    = 3;
  localparam int unsigned MAX_SOFT_WIDTH    = 5;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int unsigned CARRIER_BITS      = 4;
  localparam int unsigned EPOCH_BITS        = 2;
  localparam int unsigned PHASE_WIDTH       = 32;
  localparam int unsigned SAMPLE_WIDTH      = 18;
  localparam int unsigned COEF_WIDTH        = 18;
  localparam int unsigned MF_WIDTH          = 16;
  localparam int unsigned SYMBOL_WIDTH      = 16;
  localparam int unsigned TIMING_ERR_WIDTH  = 16;
  localparam int unsigned TIMING_STEP_WIDTH = 24;
  localparam int unsigned TIMING_RECIP_WIDTH = 18;
  localparam int unsigned GAIN_WIDTH        = 16;
  localparam int unsigned EXPONENT_WIDTH    = 3;
  localparam int unsigned CIC_RATIO_WIDTH   = 7;
  localparam int unsigned BIN_WIDTH         = 11;
  localparam int unsigned COUNTER_WIDTH     = 32;
  localparam int unsigned PUNCTURE_POS_BITS = 3;
  localparam int unsigned HYPOTHESIS_BITS   = 7;
  localparam int unsigned SOFT_VALUES       = 6;

  // --------------------------------------------------------------------------
  // Parameter limits
  // --------------------------------------------------------------------------
  localparam int unsigned MIN_CIC_RATIO     = 2;
  localparam int unsigned MAX_CIC_RATIO     = 64;
  localparam int unsigned MAX_HALFBANDS     = 3;
  localparam int unsigned MIN_DECIMATION    = 3;
  localparam int unsigned MAX_ACQ_FRAMES    = 16;
  localparam int unsigned PACKET_BYTES      = 188;
  localparam int unsigned CODEWORD_BYTES    = 204;
  localparam logic [7:0]  SYNC_BYTE         = 8'h47;
  localparam logic [7:0]  SYNC_BYTE_INVERTED = 8'hB8;

  // --------------------------------------------------------------------------
  // Coefficient banks
  // --------------------------------------------------------------------------
  localparam int unsigned PREFILTER_SLOTS   = 7;
  localparam int unsigned MATCHED_SLOTS     = 33;
  localparam int unsigned COEF_INDEX_BITS   = 6;
  localparam int unsigned COEF_BANK_BITS    = 3;

  typedef enum logic [COEF_BANK_BITS-1:0] {
    BANK_HALFBAND1   = 3'd0,
    BANK_HALFBAND2   = 3'd1,
    BANK_HALFBAND3   = 3'd2,
    BANK_COMPENSATOR = 3'd3,
    BANK_MATCHED     = 3'd4
  } svk_coef_bank_e;

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MOD_BPSK  = 2'd0,
    MOD_QPSK  = 2'd1,
    MOD_OQPSK = 2'd2,
    MOD_8PSK  = 2'd3
  } svk_modulation_e;

  typedef enum logic [2:0] {
    RATE_1_2 = 3'd0,
    RATE_2_3 = 3'd1,
    RATE_3_4 = 3'd2,
    RATE_5_6 = 3'd3,
    RATE_7_8 = 3'd4
  } svk_code_rate_e;

  // --------------------------------------------------------------------------
  // Stream tag
  // --------------------------------------------------------------------------
  typedef logic [CARRIER_BITS-1:0] svk_carrier_t;
  typedef logic [EPOCH_BITS-1:0] svk_epoch_t;

  typedef struct packed {
    svk_carrier_t carrier;
    svk_epoch_t   epoch;
  } svk_tag_t;

  // --------------------------------------------------------------------------
  // Per-carrier run state and parameter set
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       enable;
    svk_epoch_t epoch;
  } svk_carrier_state_t;

  typedef struct packed {
    // tuner
    logic [PHASE_WIDTH-1:0]        nco_word;
    logic [CIC_RATIO_WIDTH-1:0]    cic_ratio;
    // filter engine
    logic [1:0]                    halfband_count;
    logic [COEF_WIDTH-1:0]         output_gain;
    logic [EXPONENT_WIDTH-1:0]     output_exponent;
    // timing recovery
    logic [TIMING_STEP_WIDTH-1:0]  timing_step;
    logic [TIMING_RECIP_WIDTH-1:0] timing_step_recip;
    logic [GAIN_WIDTH-1:0]         timing_kp;
    logic [GAIN_WIDTH-1:0]         timing_ki;
    // carrier recovery
    svk_modulation_e               modulation;
    logic [GAIN_WIDTH-1:0]         carrier_kp;
    logic [GAIN_WIDTH-1:0]         carrier_ki;
    logic [15:0]                   agc_reference;
    logic [4:0]                    agc_shift;
    logic [15:0]                   lock_threshold;
    logic [3:0]                    lock_window_log2;
    logic [3:0]                    mer_window_log2;
    logic [15:0]                   carrier_lock_timeout;
    // acquisition
    logic [4:0]                    acq_frames;
    logic [15:0]                   acq_settle;
    // resolver
    svk_code_rate_e                code_rate;
    logic [3:0]                    resolver_window_log2;
    logic [7:0]                    resolver_margin;
    logic [7:0]                    resolver_threshold;
    logic [15:0]                   resolver_timeout;
    // framer
    logic [3:0]                    framer_hits;
    logic [3:0]                    framer_misses;
    logic [15:0]                   framer_map_timeout;
    // output
    logic                          drop_uncorrectable;
  } svk_carrier_config_t;

  // --------------------------------------------------------------------------
  // Stream items between units
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SAMPLE_WIDTH-1:0] i;
    logic signed [SAMPLE_WIDTH-1:0] q;
  } svk_sample_t;

  typedef struct packed {
    svk_tag_t                   tag;
    logic signed [MF_WIDTH-1:0] i;
    logic signed [MF_WIDTH-1:0] q;
  } svk_mf_item_t;

  typedef struct packed {
    logic signed [SYMBOL_WIDTH-1:0] i;
    logic signed [SYMBOL_WIDTH-1:0] q;
  } svk_symbol_t;

  // mid is the interpolant half a symbol before on_time
  typedef struct packed {
    svk_tag_t    tag;
    svk_symbol_t mid;
    svk_symbol_t on_time;
  } svk_interp_item_t;

  typedef struct packed {
    svk_tag_t                           tag;
    logic signed [TIMING_ERR_WIDTH-1:0] error;
  } svk_timing_error_item_t;

  typedef struct packed {
    svk_tag_t               tag;
    logic [PHASE_WIDTH-1:0] frequency;
  } svk_preload_item_t;

  typedef struct packed {
    svk_carrier_t                  carrier;
    logic signed [BIN_WIDTH-1:0]   bin;
    logic [PHASE_WIDTH-1:0]        frequency;
  } svk_acq_result_t;

  // Soft value slots of a symbol. BPSK, QPSK and OQPSK use the I and Q slots
  // and leave the others zero. 8PSK fills the triples T0 and T45 as (s0, s1, s2).
  localparam int unsigned SOFT_SLOT_I       = 0;
  localparam int unsigned SOFT_SLOT_Q       = 1;
  localparam int unsigned SOFT_SLOT_T0      = 0;
  localparam int unsigned SOFT_SLOT_T45     = 3;

  typedef logic signed [MAX_SOFT_WIDTH-1:0] svk_soft_t;

  // soft values use the low SOFT_WIDTH bits, sign-extended to MAX_SOFT_WIDTH;
  // preload_parity counts the carrier's preloads since its restart, modulo 2
  typedef struct packed {
    svk_tag_t                      tag;
    svk_soft_t [SOFT_VALUES-1:0]   soft_values;
    logic                          carrier_lock;
    logic                          quarter_turn;
    logic                          preload_parity;
  } svk_soft_item_t;

  typedef struct packed {
    svk_tag_t                         tag;
    logic signed [MAX_SOFT_WIDTH-1:0] value;
    logic [PUNCTURE_POS_BITS-1:0]     position;
    logic                             resolution_change;
  } svk_code_bit_item_t;

  typedef struct packed {
    svk_tag_t tag;
    logic     data;
    logic     resolution_change;
  } svk_bit_item_t;

  typedef struct packed {
    svk_tag_t   tag;
    logic [7:0] data;
    logic       first;
  } svk_byte_item_t;

  typedef struct packed {
    svk_tag_t   tag;
    logic [7:0] data;
    logic       first;
    logic       last;
    logic       uncorrectable;
  } svk_packet_byte_t;

  typedef struct packed {
    svk_carrier_t                 carrier;
    svk_coef_bank_e               bank;
    logic [COEF_INDEX_BITS-1:0]   index;
  } svk_coef_address_t;

  typedef struct packed {
    svk_carrier_t carrier;
    logic [3:0]   count;
  } svk_count_event_t;

endpackage

// ============================================================================
// svk_pkg.sv : shared widths, types and stream items
// ============================================================================

package svk_pkg;

  // --------------------------------------------------------------------------
  // Build ranges
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_CARRIERS = 16;
  localparam int unsigned MIN_INPUT_WIDTH = 12;
  localparam int unsigned MAX_INPUT_WIDTH = 16;
  localparam int unsigned MIN_SOFT_WIDTH = 3;
  localparam int unsigned MAX_SOFT_WIDTH = 5;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int unsigned CARRIER_BITS = 4;
  localparam int unsigned EPOCH_BITS = 2;
  localparam int unsigned PHASE_WIDTH = 32;
  localparam int unsigned SAMPLE_WIDTH = 18;
  localparam int unsigned COEF_WIDTH = 18;
  localparam int unsigned MF_WIDTH = 16;
  localparam int unsigned SYMBOL_WIDTH = 16;
  localparam int unsigned TIMING_ERR_WIDTH = 16;
  localparam int unsigned TIMING_STEP_WIDTH = 24;
  localparam int unsigned TIMING_RECIP_WIDTH = 18;
  localparam int unsigned GAIN_WIDTH = 16;
  localparam int unsigned EXPONENT_WIDTH = 3;
  localparam int unsigned CIC_RATIO_WIDTH = 7;
  localparam int unsigned BIN_WIDTH = 11;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned PUNCTURE_POS_BITS = 3;
  localparam int unsigned HYPOTHESIS_BITS = 7;
  localparam int unsigned SOFT_VALUES = 6;

  // --------------------------------------------------------------------------
  // Parameter limits
  // --------------------------------------------------------------------------
  localparam int unsigned MIN_CIC_RATIO = 2;
  localparam int unsigned MAX_CIC_RATIO = 64;
  localparam int unsigned MAX_HALFBANDS = 3;
  localparam int unsigned MIN_DECIMATION = 3;
  localparam int unsigned MAX_ACQ_FRAMES = 16;
  localparam int unsigned PACKET_BYTES = 188;
  localparam int unsigned CODEWORD_BYTES = 204;
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam logic [7:0] SYNC_BYTE_INVERTED = 8'hB8;

  // --------------------------------------------------------------------------
  // Burst mode
  // --------------------------------------------------------------------------
  localparam int unsigned BURST_PACKETS_BITS = 5;
  localparam int unsigned BURST_CONFIRM_BITS = 5;
  localparam int unsigned BURST_SYMBOLS_BITS = 16;
  localparam int unsigned BURST_FILL_BITS = 2;
  localparam int unsigned BURST_COUNT_BITS = 8;
  localparam int unsigned BURST_TAU_WIDTH = 24;
  localparam int unsigned BURST_GAIN_WIDTH = 24;
  localparam int unsigned BURST_NOISE_WIDTH = 16;
  localparam int unsigned BURST_RATE_WIDTH = 47;
  localparam int unsigned BURST_METRIC_WIDTH = 16;
  localparam int unsigned BURST_OFFSET_WIDTH = 17;
  localparam int unsigned BURST_UW_SYMBOLS = 64;
  localparam int unsigned BURST_TAIL_SYMBOLS = 32;
  localparam int unsigned BURST_FIRST_TAIL = 15;
  localparam int unsigned BURST_PREAMBLE = BURST_UW_SYMBOLS + BURST_TAIL_SYMBOLS;

  // bit k set where the preamble sign s(k) is -1, k = 0 to 95
  localparam logic [BURST_PREAMBLE-1:0] BURST_SIGN_NEGATIVE = 96'hE369_132A_07DE_7585_C6D2_2654;

  // --------------------------------------------------------------------------
  // Coefficient banks
  // --------------------------------------------------------------------------
  localparam int unsigned PREFILTER_SLOTS = 7;
  localparam int unsigned MATCHED_SLOTS = 33;
  localparam int unsigned COEF_INDEX_BITS = 6;
  localparam int unsigned COEF_BANK_BITS = 3;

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
    // burst mode; symbols, fill and rate are formed at START
    logic                          burst_mode;
    logic [BURST_PACKETS_BITS-1:0] burst_packets;
    logic [BURST_CONFIRM_BITS-1:0] burst_confirm;
    logic [15:0]                   burst_threshold;
    logic [15:0]                   burst_gear;
    logic [GAIN_WIDTH-1:0]         burst_timing_kp;
    logic [GAIN_WIDTH-1:0]         burst_timing_ki;
    logic [GAIN_WIDTH-1:0]         burst_carrier_kp;
    logic [GAIN_WIDTH-1:0]         burst_carrier_ki;
    logic [BURST_SYMBOLS_BITS-1:0] burst_symbols;
    logic [BURST_FILL_BITS-1:0]    burst_fill;
    logic [BURST_RATE_WIDTH-1:0]   burst_rate;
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

  // --------------------------------------------------------------------------
  // Burst items
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BURST_WAITING = 2'd0,
    BURST_TAIL    = 2'd1,
    BURST_PAYLOAD = 2'd2
  } svk_burst_state_e;

  typedef enum logic [1:0] {
    POSITION_NONE    = 2'd0,
    POSITION_TAIL    = 2'd1,
    POSITION_PAYLOAD = 2'd2
  } svk_burst_position_e;

  // frequency F and phase P63 in the carrier's phase format, gain G as U4.20
  typedef struct packed {
    logic [PHASE_WIDTH-1:0]       frequency;
    logic [PHASE_WIDTH-1:0]       phase;
    logic [BURST_GAIN_WIDTH-1:0]  gain;
    logic [BURST_NOISE_WIDTH-1:0] noise;
  } svk_burst_preload_t;

  // index is the tail symbol t or the payload symbol n; preload is valid on first
  typedef struct packed {
    svk_burst_position_e           kind;
    logic [BURST_SYMBOLS_BITS-1:0] index;
    logic                          first;
    logic                          last;
    svk_burst_preload_t            preload;
  } svk_burst_position_t;

  typedef struct packed {
    svk_tag_t                    tag;
    logic                        on_time;
    logic [BURST_COUNT_BITS-1:0] count;
    svk_symbol_t                 value;
  } svk_burst_interp_item_t;

  // tau0 is the position of tail symbol 0, 8.16 interpolants
  typedef struct packed {
    svk_tag_t                   tag;
    logic [BURST_TAU_WIDTH-1:0] tau0;
    svk_burst_preload_t         preload;
  } svk_burst_handoff_item_t;

  typedef struct packed {
    svk_carrier_t                         carrier;
    logic [BURST_METRIC_WIDTH-1:0]        metric;
    logic [PHASE_WIDTH-1:0]               frequency;
    logic signed [BURST_OFFSET_WIDTH-1:0] offset;
    logic                                 on_time;
  } svk_burst_status_t;

  // --------------------------------------------------------------------------
  // Symbol streams
  // --------------------------------------------------------------------------
  // mid is the interpolant half a symbol before on_time
  typedef struct packed {
    svk_tag_t            tag;
    svk_symbol_t         mid;
    svk_symbol_t         on_time;
    svk_burst_position_t burst;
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
    svk_carrier_t                carrier;
    logic signed [BIN_WIDTH-1:0] bin;
    logic [PHASE_WIDTH-1:0]      frequency;
  } svk_acq_result_t;

  // Soft value slots of a symbol. BPSK, QPSK and OQPSK use the I and Q slots
  // and leave the others zero. 8PSK fills the triples T0 and T45 as (s0, s1, s2).
  localparam int unsigned SOFT_SLOT_I = 0;
  localparam int unsigned SOFT_SLOT_Q = 1;
  localparam int unsigned SOFT_SLOT_T0 = 0;
  localparam int unsigned SOFT_SLOT_T45 = 3;

  typedef logic signed [MAX_SOFT_WIDTH-1:0] svk_soft_t;

  // soft values use the low SOFT_WIDTH bits, sign-extended to MAX_SOFT_WIDTH;
  // preload_parity counts the carrier's preloads since its restart, modulo 2
  typedef struct packed {
    svk_tag_t                    tag;
    svk_soft_t [SOFT_VALUES-1:0] soft_values;
    logic                        carrier_lock;
    logic                        quarter_turn;
    logic                        preload_parity;
    logic                        burst_start;
    logic                        burst_end;
  } svk_soft_item_t;

  typedef struct packed {
    svk_tag_t                         tag;
    logic signed [MAX_SOFT_WIDTH-1:0] value;
    logic [PUNCTURE_POS_BITS-1:0]     position;
    logic                             resolution_change;
    logic                             burst_start;
    logic                             burst_last;
  } svk_code_bit_item_t;

  typedef struct packed {
    svk_tag_t tag;
    logic     data;
    logic     resolution_change;
    logic     burst_start;
    logic     burst_last;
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
    svk_carrier_t               carrier;
    svk_coef_bank_e             bank;
    logic [COEF_INDEX_BITS-1:0] index;
  } svk_coef_address_t;

  typedef struct packed {
    svk_carrier_t carrier;
    logic [3:0]   count;
  } svk_count_event_t;

endpackage

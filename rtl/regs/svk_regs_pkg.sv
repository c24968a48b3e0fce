// ============================================================================
// svk_regs_pkg.sv : register map constants of svk_regs
// ============================================================================

package svk_regs_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Identification
  // --------------------------------------------------------------------------
  localparam logic [31:0] BLOCK_ID = 32'h5356_4B44;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0002;

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------
  localparam int unsigned OFFSET_BITS = 6;

  typedef enum logic [2:0] {
    GLOBAL_ID            = 3'd0,
    GLOBAL_VERSION       = 3'd1,
    GLOBAL_BUILD         = 3'd2,
    GLOBAL_IRQ_STATUS    = 3'd3,
    GLOBAL_EVENT_PENDING = 3'd4,
    GLOBAL_ENABLE_STATUS = 3'd5,
    GLOBAL_BUSY_STATUS   = 3'd6
  } svk_regs_global_e;

  // carrier block word offsets
  localparam logic [OFFSET_BITS-1:0] WORD_CONTROL = 6'h00;
  localparam logic [OFFSET_BITS-1:0] WORD_STATUS = 6'h01;
  localparam logic [OFFSET_BITS-1:0] WORD_ACQ_BIN = 6'h02;
  localparam logic [OFFSET_BITS-1:0] WORD_ACQ_FREQUENCY = 6'h03;
  localparam logic [OFFSET_BITS-1:0] WORD_MER_ERROR = 6'h04;
  localparam logic [OFFSET_BITS-1:0] WORD_MER_SIGNAL = 6'h05;
  localparam logic [OFFSET_BITS-1:0] WORD_NOISE = 6'h06;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_METRIC = 6'h0B;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_FREQUENCY = 6'h0C;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_TIMING = 6'h0D;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_STATE = 6'h0E;
  localparam logic [OFFSET_BITS-1:0] WORD_EVENT_STATUS = 6'h08;
  localparam logic [OFFSET_BITS-1:0] WORD_EVENT_ENABLE = 6'h09;
  localparam logic [OFFSET_BITS-1:0] WORD_COUNTER_CLEAR = 6'h0A;
  localparam logic [OFFSET_BITS-1:0] WORD_COUNTER_FIRST = 6'h10;
  localparam logic [OFFSET_BITS-1:0] WORD_NCO_WORD = 6'h20;
  localparam logic [OFFSET_BITS-1:0] WORD_DECIMATION = 6'h21;
  localparam logic [OFFSET_BITS-1:0] WORD_OUTPUT_GAIN = 6'h22;
  localparam logic [OFFSET_BITS-1:0] WORD_TIMING_STEP = 6'h23;
  localparam logic [OFFSET_BITS-1:0] WORD_TIMING_STEP_RECIP = 6'h24;
  localparam logic [OFFSET_BITS-1:0] WORD_TIMING_GAIN = 6'h25;
  localparam logic [OFFSET_BITS-1:0] WORD_MODE = 6'h26;
  localparam logic [OFFSET_BITS-1:0] WORD_CARRIER_GAIN = 6'h27;
  localparam logic [OFFSET_BITS-1:0] WORD_AGC = 6'h28;
  localparam logic [OFFSET_BITS-1:0] WORD_LOCK = 6'h29;
  localparam logic [OFFSET_BITS-1:0] WORD_ACQUISITION = 6'h2A;
  localparam logic [OFFSET_BITS-1:0] WORD_RESOLVER = 6'h2B;
  localparam logic [OFFSET_BITS-1:0] WORD_RESOLVER_TIMEOUT = 6'h2C;
  localparam logic [OFFSET_BITS-1:0] WORD_FRAMER = 6'h2D;
  localparam logic [OFFSET_BITS-1:0] WORD_CARRIER_TIMEOUT = 6'h2E;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST = 6'h2F;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_DETECT = 6'h30;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_GEAR = 6'h31;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_TIMING_GAIN = 6'h32;
  localparam logic [OFFSET_BITS-1:0] WORD_BURST_CARRIER_GAIN = 6'h33;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COMMAND_NONE    = 2'd0,
    COMMAND_START   = 2'd1,
    COMMAND_STOP    = 2'd2,
    COMMAND_ILLEGAL = 2'd3
  } svk_regs_command_e;

  // --------------------------------------------------------------------------
  // Decoded APB target
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TARGET_GLOBAL  = 2'd0,
    TARGET_CARRIER = 2'd1,
    TARGET_COEF    = 2'd2,
    TARGET_NONE    = 2'd3
  } svk_regs_target_e;

  // --------------------------------------------------------------------------
  // Events and counters
  // --------------------------------------------------------------------------
  localparam int unsigned EVENT_COUNT = 16;
  localparam int unsigned COUNTER_COUNT = 15;

  localparam int unsigned EVENT_OVERRUN = 0;
  localparam int unsigned EVENT_LOCK_LOSS = 1;
  localparam int unsigned EVENT_CYCLE_SLIP = 2;
  localparam int unsigned EVENT_RESOLVER_TIMEOUT = 3;
  localparam int unsigned EVENT_POLARITY_SLIP = 4;
  localparam int unsigned EVENT_SYNC_LOSS = 5;
  localparam int unsigned EVENT_CORRECTED = 6;
  localparam int unsigned EVENT_UNCORRECTABLE = 7;
  localparam int unsigned EVENT_DELIVERED = 8;
  localparam int unsigned EVENT_DROPPED = 9;
  localparam int unsigned EVENT_NORM_ERROR = 10;
  localparam int unsigned EVENT_ACQ_DONE = 11;
  localparam int unsigned EVENT_HUNT_OVERFLOW = 12;
  localparam int unsigned EVENT_BURST_ABANDONED = 13;
  localparam int unsigned EVENT_BURST_CONFIRMED = 14;
  localparam int unsigned EVENT_SYNC_ERROR = 15;

  // Counters 0 to 9, 11 and 13 share the number of their event, the others do not
  localparam int unsigned COUNTER_HUNT_OVERFLOW = 10;
  localparam int unsigned COUNTER_ACQ_DONE = EVENT_ACQ_DONE;
  localparam int unsigned COUNTER_BURST_CONFIRMED = 12;
  localparam int unsigned COUNTER_BURST_ABANDONED = 13;
  localparam int unsigned COUNTER_SYNC_ERROR = 14;

  function automatic int unsigned counter_event(input int unsigned counter);
    unique case (counter)
      COUNTER_HUNT_OVERFLOW:   return EVENT_HUNT_OVERFLOW;
      COUNTER_BURST_CONFIRMED: return EVENT_BURST_CONFIRMED;
      COUNTER_SYNC_ERROR:      return EVENT_SYNC_ERROR;
      COUNTER_BURST_ABANDONED: return EVENT_BURST_ABANDONED;
      default:                 return counter;
    endcase
  endfunction

  localparam int unsigned INCREMENT_BITS = 4;

  // --------------------------------------------------------------------------
  // Start sequence and rate rules
  // --------------------------------------------------------------------------
  localparam int unsigned RECIPROCAL_BITS = 20;
  localparam int unsigned LANE_SUM_BITS = 24;
  localparam int unsigned DECIMATION_BITS = 23;
  localparam int unsigned MATCHED_SUM_BITS = 28;
  localparam int unsigned PRODUCT_BITS = 47;
  localparam int unsigned RATE_SUM_BITS = 52;
  localparam int unsigned NORM_TIMER_BITS = 16;
  localparam int unsigned BUSY_HOLD_BITS = 2;
  localparam logic [BUSY_HOLD_BITS-1:0] BUSY_HOLD_CLOCKS = 2'd2;

  localparam logic [LANE_SUM_BITS-1:0] LANE_LIMIT = LANE_SUM_BITS'(1 << 20);
  localparam logic [MATCHED_SUM_BITS-1:0] MATCHED_LIMIT = MATCHED_SUM_BITS'(1 << 23);
  // floor(2^47 x 80 / 333.33)
  localparam logic [RATE_SUM_BITS-1:0] RATE_LIMIT = RATE_SUM_BITS'(48'h1EB8_660D_8844);

  localparam logic [TIMING_STEP_WIDTH-1:0] TIMING_STEP_MIN = 24'h40_0000;
  localparam logic [TIMING_STEP_WIDTH-1:0] TIMING_STEP_MAX = 24'h80_0000;
  localparam logic [TIMING_RECIP_WIDTH-1:0] TIMING_RECIP_MIN = 18'h1_0000;
  localparam logic [TIMING_RECIP_WIDTH-1:0] TIMING_RECIP_MAX = 18'h2_0000;
  localparam logic [15:0] AGC_REFERENCE_MIN = 16'h0001;
  localparam logic [15:0] AGC_REFERENCE_MAX = 16'h7FFF;
  localparam logic [4:0] ACQ_FRAMES_MIN_8PSK = 5'd4;
  localparam logic [15:0] MAP_TIMEOUT_MIN_TIE = 16'd3;
  localparam logic [3:0] HITS_MIN_TIE = 4'd2;

  // --------------------------------------------------------------------------
  // Burst registers and payload length
  // --------------------------------------------------------------------------
  localparam logic [BURST_PACKETS_BITS-1:0] BURST_PACKETS_MIN = 5'd1;
  localparam logic [BURST_PACKETS_BITS-1:0] BURST_PACKETS_MAX = 5'd16;
  localparam logic [BURST_CONFIRM_BITS-1:0] BURST_CONFIRM_MAX = 5'd16;
  localparam int unsigned BURST_RECIPROCAL_BITS = 21;
  localparam int unsigned BURST_QUOTIENT_SHIFT = 20;
  localparam int unsigned BURST_STEPS_BITS = 15;
  localparam int unsigned BURST_CODE_BITS = 16;

  // V(n) = ceil(2^20 / n) for the divisors of the payload length
  localparam logic [BURST_RECIPROCAL_BITS-1:0] BURST_RECIPROCAL_1 = 21'h10_0000;
  localparam logic [BURST_RECIPROCAL_BITS-1:0] BURST_RECIPROCAL_2 = 21'h08_0000;
  localparam logic [BURST_RECIPROCAL_BITS-1:0] BURST_RECIPROCAL_3 = 21'h05_5556;
  localparam logic [BURST_RECIPROCAL_BITS-1:0] BURST_RECIPROCAL_5 = 21'h03_3334;
  localparam logic [BURST_RECIPROCAL_BITS-1:0] BURST_RECIPROCAL_7 = 21'h02_4925;

  // --------------------------------------------------------------------------
  // Resolver settings per code rate
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0] window_log2;
    logic [7:0] margin;
    logic [7:0] threshold;
  } svk_regs_resolver_t;

  // window log2, margin, threshold
  localparam svk_regs_resolver_t RESOLVER_RATE_1_2 = '{4'd8, 8'd8, 8'd32};
  localparam svk_regs_resolver_t RESOLVER_RATE_2_3 = '{4'd9, 8'd6, 8'd20};
  localparam svk_regs_resolver_t RESOLVER_RATE_3_4 = '{4'd10, 8'd4, 8'd16};
  localparam svk_regs_resolver_t RESOLVER_RATE_5_6 = '{4'd10, 8'd4, 8'd10};
  localparam svk_regs_resolver_t RESOLVER_RATE_7_8 = '{4'd10, 8'd3, 8'd8};

  // A RESOLVER of 0 stands for the settings of the set's own code rate
  function automatic svk_carrier_config_t apply_rate_resolver(input svk_carrier_config_t set);
    svk_regs_resolver_t rate_resolver;
    unique case (set.code_rate)
      RATE_1_2: rate_resolver = RESOLVER_RATE_1_2;
      RATE_2_3: rate_resolver = RESOLVER_RATE_2_3;
      RATE_3_4: rate_resolver = RESOLVER_RATE_3_4;
      RATE_5_6: rate_resolver = RESOLVER_RATE_5_6;
      default:  rate_resolver = RESOLVER_RATE_7_8;
    endcase
    if ({set.resolver_window_log2, set.resolver_margin, set.resolver_threshold} == '0) begin
      set.resolver_window_log2 = rate_resolver.window_log2;
      set.resolver_margin      = rate_resolver.margin;
      set.resolver_threshold   = rate_resolver.threshold;
    end
    return set;
  endfunction

  // --------------------------------------------------------------------------
  // Shadow reset values
  // --------------------------------------------------------------------------
  localparam svk_carrier_config_t CONFIG_RESET = '{
      nco_word: 32'h0000_0000,
      cic_ratio: 7'd4,
      halfband_count: 2'd0,
      output_gain: 18'h1_0000,
      output_exponent: 3'd0,
      timing_step: 24'h80_0000,
      timing_step_recip: 18'h1_0000,
      timing_kp: 16'h0000,
      timing_ki: 16'h0000,
      modulation: MOD_QPSK,
      carrier_kp: 16'h0000,
      carrier_ki: 16'h0000,
      agc_reference: 16'h4000,
      agc_shift: 5'd8,
      lock_threshold: 16'h1000,
      lock_window_log2: 4'd8,
      mer_window_log2: 4'd10,
      carrier_lock_timeout: 16'h0040,
      acq_frames: 5'd4,
      acq_settle: 16'h0400,
      code_rate: RATE_1_2,
      resolver_window_log2: 4'd0,
      resolver_margin: 8'h00,
      resolver_threshold: 8'h00,
      resolver_timeout: 16'h1000,
      framer_hits: 4'd3,
      framer_misses: 4'd3,
      framer_map_timeout: 16'h0004,
      drop_uncorrectable: 1'b0,
      burst_mode: 1'b0,
      burst_packets: 5'd1,
      burst_confirm: 5'd8,
      burst_threshold: 16'h1400,
      burst_gear: 16'h0200,
      burst_timing_kp: 16'h0000,
      burst_timing_ki: 16'h0000,
      burst_carrier_kp: 16'h0000,
      burst_carrier_ki: 16'h0000,
      burst_symbols: 16'h0000,
      burst_fill: 2'd0,
      burst_rate: 47'h0
  };

  // The units never see the reserved RESOLVER value, not even before the first restart
  localparam svk_carrier_config_t ACTIVE_RESET = apply_rate_resolver(CONFIG_RESET);

endpackage

// ============================================================================
// svk_acq_pkg.sv : acquisition engine widths and functions
// ============================================================================

package svk_acq_pkg;

  import svk_pkg::*;
  import svk_acq_table_pkg::*;

  // --------------------------------------------------------------------------
  // Frame and transform
  // --------------------------------------------------------------------------
  localparam int unsigned FFT_POINTS = 1024;
  localparam int unsigned FFT_BITS = 10;
  localparam int unsigned FFT_STAGES = 5;
  localparam int unsigned FFT_WIDTH = 18;
  localparam int unsigned TWIDDLE_WIDTH = 16;
  localparam int unsigned TWIDDLE_FRACTION = 15;

  // --------------------------------------------------------------------------
  // Nonlinearity, block exponent and accumulation
  // --------------------------------------------------------------------------
  localparam int unsigned MAGNITUDE_BITS = SYMBOL_WIDTH - 1;
  localparam int unsigned MEAN_SHIFT = FFT_BITS + 2;
  localparam int unsigned MAGNITUDE_SUM_BITS = MAGNITUDE_BITS + MEAN_SHIFT;
  localparam int unsigned MEAN_TARGET_BITS = 13;
  localparam int unsigned BLOCK_SHIFT_BITS = 4;
  localparam int unsigned EXPONENT_BITS = 7;
  localparam int unsigned POWER_EXPONENT_BITS = 9;
  localparam int unsigned ALIGN_BITS = 6;
  localparam int unsigned POWER_WIDTH = 32;
  localparam int unsigned ACC_WIDTH = 36;
  localparam int unsigned TERM_WIDTH = 2 * FFT_WIDTH + 1;
  localparam int unsigned CORR_FRAME_WIDTH = 44;
  localparam int unsigned CORR_WIDTH = 48;
  localparam int unsigned SETTLE_WIDTH = 16;
  localparam int unsigned FRAMES_WIDTH = 5;
  localparam int signed FOLD_MARGIN = 510;

  // --------------------------------------------------------------------------
  // Eighth power (8PSK)
  // --------------------------------------------------------------------------
  localparam int unsigned LEVEL_BITS = SYMBOL_WIDTH + 1;
  localparam int unsigned MOMENT_BITS = 2 * LEVEL_BITS + FFT_BITS - 1;
  localparam int unsigned EIGHTH_SHIFT_BITS = 5;
  localparam int signed EIGHTH_SHIFT_BASE = 39;
  localparam int signed EIGHTH_SHIFT_LOW = -4;
  localparam int signed EIGHTH_SHIFT_HIGH = 15;

  // --------------------------------------------------------------------------
  // Pass schedule, in clocks from the first frame buffer read
  // --------------------------------------------------------------------------
  localparam int unsigned BUTTERFLY_LATENCY = 1;
  localparam int unsigned TWIDDLE_LATENCY = 4;
  localparam int unsigned POWER_LATENCY = 4;
  localparam int unsigned FFT_LATENCY       = FFT_POINTS - 1 + 2 * FFT_STAGES * BUTTERFLY_LATENCY
                                              + (FFT_STAGES - 1) * TWIDDLE_LATENCY;
  localparam int unsigned PASS_BITS = 12;
  localparam int unsigned SYMBOL_START = 2 + POWER_LATENCY;
  localparam int unsigned TERM_START = SYMBOL_START + 2;
  localparam int unsigned CORR_ALIGN_AT = TERM_START + FFT_POINTS;
  localparam int unsigned SPECTRUM_START = SYMBOL_START + FFT_LATENCY;
  localparam int unsigned WRITE_START = SPECTRUM_START + 4;
  localparam int unsigned PASS_CLOCKS = WRITE_START + FFT_POINTS;
  // 8PSK feeds the transform later by the eighth-power stage
  localparam int unsigned EIGHTH_LATENCY = 3;
  localparam int unsigned EIGHTH_SHIFT_AT = 2;
  localparam int unsigned EXPONENT_AT = EIGHTH_SHIFT_AT + 1;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef logic signed [FFT_WIDTH-1:0] fft_data_t;

  typedef struct packed {
    fft_data_t re;
    fft_data_t im;
  } fft_complex_t;

  typedef struct packed {
    svk_symbol_t on_time;
    svk_symbol_t mid;
  } frame_word_t;

  typedef struct packed {
    logic signed [TWIDDLE_WIDTH-1:0] cosine;
    logic signed [TWIDDLE_WIDTH-1:0] sine;
  } twiddle_t;


  // cos and sin of 2 pi angle / 1024
  function automatic twiddle_t twiddle_lookup(input logic [FFT_BITS-1:0] angle);
    logic        [              7:0] index;
    logic        [              7:0] mirror;
    logic signed [TWIDDLE_WIDTH-1:0] low;
    logic signed [TWIDDLE_WIDTH-1:0] high;
    twiddle_t                        result;
    index  = angle[7:0];
    mirror = 8'd0 - index;
    low    = SINE_TABLE[index];
    // The table stops at 255 so that it maps to a 256-word ROM; angle 256 is
    // the clamped full-scale value.
    high   = (index == '0) ? SINE_QUARTER : SINE_TABLE[mirror];
    unique case (angle[9:8])
      2'd0: begin
        result.cosine = high;
        result.sine   = low;
      end
      2'd1: begin
        result.cosine = -low;
        result.sine   = high;
      end
      2'd2: begin
        result.cosine = -high;
        result.sine   = -low;
      end
      default: begin
        result.cosine = low;
        result.sine   = -high;
      end
    endcase
    return result;
  endfunction

endpackage

// ============================================================================
// svk_acq_pkg.sv : acquisition engine widths and twiddle table
// ============================================================================

package svk_acq_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Frame and transform
  // --------------------------------------------------------------------------
  localparam int unsigned FFT_POINTS = 1024;
  localparam int unsigned FFT_BITS = 10;
  localparam int unsigned FFT_STAGES = 5;
  localparam int unsigned FFT_WIDTH = 18;
  localparam int unsigned TWIDDLE_WIDTH = 16;
  localparam int unsigned TWIDDLE_FRACTION = 15;
  localparam int unsigned TABLE_ENTRIES = 257;

  // --------------------------------------------------------------------------
  // Nonlinearity, block exponent and accumulation
  // --------------------------------------------------------------------------
  localparam int unsigned MAGNITUDE_BITS = SYMBOL_WIDTH - 1;
  localparam int unsigned MEAN_SHIFT = FFT_BITS + 2;
  localparam int unsigned MAGNITUDE_SUM_BITS = MAGNITUDE_BITS + MEAN_SHIFT;
  localparam int unsigned MEAN_TARGET_BITS = 13;
  localparam int unsigned BLOCK_SHIFT_BITS = 4;
  localparam int unsigned EXPONENT_BITS = 7;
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

  // --------------------------------------------------------------------------
  // Quarter-wave sine, round(32768 sin(2 pi j / 1024)) clamped to 32767
  // --------------------------------------------------------------------------
  localparam logic [TWIDDLE_WIDTH-1:0] SINE_TABLE[TABLE_ENTRIES] = '{
      16'd0,
      16'd201,
      16'd402,
      16'd603,
      16'd804,
      16'd1005,
      16'd1206,
      16'd1407,
      16'd1608,
      16'd1809,
      16'd2009,
      16'd2210,
      16'd2411,
      16'd2611,
      16'd2811,
      16'd3012,
      16'd3212,
      16'd3412,
      16'd3612,
      16'd3812,
      16'd4011,
      16'd4211,
      16'd4410,
      16'd4609,
      16'd4808,
      16'd5007,
      16'd5205,
      16'd5404,
      16'd5602,
      16'd5800,
      16'd5998,
      16'd6195,
      16'd6393,
      16'd6590,
      16'd6787,
      16'd6983,
      16'd7180,
      16'd7376,
      16'd7571,
      16'd7767,
      16'd7962,
      16'd8157,
      16'd8351,
      16'd8546,
      16'd8740,
      16'd8933,
      16'd9127,
      16'd9319,
      16'd9512,
      16'd9704,
      16'd9896,
      16'd10088,
      16'd10279,
      16'd10469,
      16'd10660,
      16'd10850,
      16'd11039,
      16'd11228,
      16'd11417,
      16'd11605,
      16'd11793,
      16'd11980,
      16'd12167,
      16'd12354,
      16'd12540,
      16'd12725,
      16'd12910,
      16'd13095,
      16'd13279,
      16'd13463,
      16'd13646,
      16'd13828,
      16'd14010,
      16'd14192,
      16'd14373,
      16'd14553,
      16'd14733,
      16'd14912,
      16'd15091,
      16'd15269,
      16'd15447,
      16'd15624,
      16'd15800,
      16'd15976,
      16'd16151,
      16'd16326,
      16'd16500,
      16'd16673,
      16'd16846,
      16'd17018,
      16'd17190,
      16'd17361,
      16'd17531,
      16'd17700,
      16'd17869,
      16'd18037,
      16'd18205,
      16'd18372,
      16'd18538,
      16'd18703,
      16'd18868,
      16'd19032,
      16'd19195,
      16'd19358,
      16'd19520,
      16'd19681,
      16'd19841,
      16'd20001,
      16'd20160,
      16'd20318,
      16'd20475,
      16'd20632,
      16'd20788,
      16'd20943,
      16'd21097,
      16'd21251,
      16'd21403,
      16'd21555,
      16'd21706,
      16'd21856,
      16'd22006,
      16'd22154,
      16'd22302,
      16'd22449,
      16'd22595,
      16'd22740,
      16'd22884,
      16'd23028,
      16'd23170,
      16'd23312,
      16'd23453,
      16'd23593,
      16'd23732,
      16'd23870,
      16'd24008,
      16'd24144,
      16'd24279,
      16'd24414,
      16'd24548,
      16'd24680,
      16'd24812,
      16'd24943,
      16'd25073,
      16'd25202,
      16'd25330,
      16'd25457,
      16'd25583,
      16'd25708,
      16'd25833,
      16'd25956,
      16'd26078,
      16'd26199,
      16'd26320,
      16'd26439,
      16'd26557,
      16'd26674,
      16'd26791,
      16'd26906,
      16'd27020,
      16'd27133,
      16'd27246,
      16'd27357,
      16'd27467,
      16'd27576,
      16'd27684,
      16'd27791,
      16'd27897,
      16'd28002,
      16'd28106,
      16'd28209,
      16'd28311,
      16'd28411,
      16'd28511,
      16'd28610,
      16'd28707,
      16'd28803,
      16'd28899,
      16'd28993,
      16'd29086,
      16'd29178,
      16'd29269,
      16'd29359,
      16'd29448,
      16'd29535,
      16'd29622,
      16'd29707,
      16'd29792,
      16'd29875,
      16'd29957,
      16'd30038,
      16'd30118,
      16'd30196,
      16'd30274,
      16'd30350,
      16'd30425,
      16'd30499,
      16'd30572,
      16'd30644,
      16'd30715,
      16'd30784,
      16'd30853,
      16'd30920,
      16'd30986,
      16'd31050,
      16'd31114,
      16'd31177,
      16'd31238,
      16'd31298,
      16'd31357,
      16'd31415,
      16'd31471,
      16'd31527,
      16'd31581,
      16'd31634,
      16'd31686,
      16'd31737,
      16'd31786,
      16'd31834,
      16'd31881,
      16'd31927,
      16'd31972,
      16'd32015,
      16'd32058,
      16'd32099,
      16'd32138,
      16'd32177,
      16'd32214,
      16'd32251,
      16'd32286,
      16'd32319,
      16'd32352,
      16'd32383,
      16'd32413,
      16'd32442,
      16'd32470,
      16'd32496,
      16'd32522,
      16'd32546,
      16'd32568,
      16'd32590,
      16'd32610,
      16'd32629,
      16'd32647,
      16'd32664,
      16'd32679,
      16'd32693,
      16'd32706,
      16'd32718,
      16'd32729,
      16'd32738,
      16'd32746,
      16'd32753,
      16'd32758,
      16'd32762,
      16'd32766,
      16'd32767,
      16'd32767
  };

  // cos and sin of 2 pi angle / 1024
  function automatic twiddle_t twiddle_lookup(input logic [FFT_BITS-1:0] angle);
    logic        [              7:0] index;
    logic        [              8:0] mirror;
    logic signed [TWIDDLE_WIDTH-1:0] low;
    logic signed [TWIDDLE_WIDTH-1:0] high;
    twiddle_t                        result;
    index  = angle[7:0];
    mirror = 9'd256 - {1'b0, index};
    low    = SINE_TABLE[{1'b0, index}];
    high   = SINE_TABLE[mirror];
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

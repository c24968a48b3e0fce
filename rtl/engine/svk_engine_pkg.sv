// ============================================================================
// svk_engine_pkg.sv : filter engine constants and pipeline items
// ============================================================================

package svk_engine_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Stages and windows
  // --------------------------------------------------------------------------
  localparam int unsigned PREFILTER_STAGES = 4;
  localparam int unsigned STAGE_BITS = 2;
  localparam logic [STAGE_BITS-1:0] STAGE_COMPENSATOR = 2'd3;

  // destination 0 is the matched-filter queue, 1 to 3 the stage buffers
  localparam logic [STAGE_BITS-1:0] DEST_MATCHED = 2'd0;

  localparam int unsigned PREFILTER_WINDOW = 27;
  localparam int unsigned PREFILTER_STORED = 25;
  localparam int unsigned HALFBAND_CENTRE = 13;
  localparam int unsigned COMPENSATOR_FIRST = 14;

  localparam int unsigned SAMPLE_BITS = 2 * SAMPLE_WIDTH;
  localparam int unsigned PREFILTER_BITS = PREFILTER_STORED * SAMPLE_BITS;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  localparam int unsigned COEF_FRACTION = 17;
  localparam int unsigned GAIN_SHIFT = 18;
  localparam int unsigned PRESUM_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned ACC_WIDTH = 37;
  localparam int unsigned GAIN_PRODUCT_WIDTH = SAMPLE_WIDTH + COEF_WIDTH;

  // L1-norm limits in coefficient units (2^17 is a norm of one)
  localparam logic [ACC_WIDTH-1:0] HALFBAND_NORM_LIMIT = ACC_WIDTH'(1) << 18;
  localparam logic [ACC_WIDTH-1:0] COMPENSATOR_NORM_LIMIT = ACC_WIDTH'(1) << 19;
  localparam logic [ACC_WIDTH-1:0] MATCHED_NORM_LIMIT = ACC_WIDTH'(1) << 19;

  // --------------------------------------------------------------------------
  // Queue sizes
  // --------------------------------------------------------------------------
  localparam int unsigned INPUT_DEPTH = 8;
  localparam int unsigned BUFFER_DEPTH = 8;
  localparam int unsigned BUFFER_COUNT_BITS = 4;
  localparam int unsigned MATCHED_QUEUE_DEPTH = 16;
  localparam int unsigned OUTPUT_DEPTH = 16;

  // clocks a norm job waits for a free slot before it takes one
  localparam int unsigned NORM_PATIENCE = 1024;

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [EXPONENT_WIDTH-1:0] exponent;
    logic [COEF_WIDTH-1:0]     mantissa;
  } svk_output_gain_t;

  typedef struct packed {
    svk_epoch_t  epoch;
    svk_sample_t first;
    svk_sample_t second;
  } svk_engine_input_item_t;

  typedef struct packed {
    svk_tag_t    tag;
    svk_sample_t sample;
  } svk_engine_stage_item_t;

  // carrier is the index within the lane
  typedef struct packed {
    logic                  norm;
    svk_carrier_t          carrier;
    logic [STAGE_BITS-1:0] stage;
    logic [STAGE_BITS-1:0] dest;
    svk_epoch_t            epoch;
  } svk_engine_job_t;

  localparam int unsigned SHIFTED_WIDTH = ACC_WIDTH + 1 - COEF_FRACTION;

  localparam logic signed [SHIFTED_WIDTH-1:0] SAMPLE_MAX = SHIFTED_WIDTH'((1 << (SAMPLE_WIDTH - 1)) - 1);
  localparam logic signed [SHIFTED_WIDTH-1:0] SAMPLE_MIN = -SHIFTED_WIDTH'(1 << (SAMPLE_WIDTH - 1));

  // Round half up at bit 17, then saturate to a sample
  function automatic logic signed [SAMPLE_WIDTH-1:0] round_saturate_sample(
      input logic signed [ACC_WIDTH-1:0] acc);
    logic signed [SHIFTED_WIDTH-1:0] shifted;
    shifted = SHIFTED_WIDTH'(($signed({acc[ACC_WIDTH-1], acc}) + $signed(
                              (ACC_WIDTH + 1)'(1 << (COEF_FRACTION - 1)))) >>> COEF_FRACTION);
    if (shifted > SAMPLE_MAX) begin
      return SAMPLE_WIDTH'(SAMPLE_MAX);
    end
    if (shifted < SAMPLE_MIN) begin
      return SAMPLE_WIDTH'(SAMPLE_MIN);
    end
    return shifted[SAMPLE_WIDTH-1:0];
  endfunction

endpackage

// ============================================================================
// svk_acq_eighth.sv : eighth power as the square of the fourth
// ============================================================================

module svk_acq_eighth
  import svk_pkg::*;
  import svk_acq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 advance,
    input  logic signed  [EIGHTH_SHIFT_BITS-1:0] eighth_shift,
    input  fft_complex_t                         power_in,
    output fft_complex_t                         power_out
);

  localparam int unsigned SCALED_BITS = FFT_WIDTH + EIGHTH_SHIFT_HIGH + 1;
  localparam int unsigned PRODUCT_BITS = 2 * SYMBOL_WIDTH;

  typedef logic signed [SCALED_BITS-1:0] scaled_t;
  typedef logic signed [SYMBOL_WIDTH-1:0] rail_t;
  typedef logic signed [PRODUCT_BITS:0] product_t;

  localparam scaled_t LARGEST_RAIL = scaled_t'(2 ** (SYMBOL_WIDTH - 1) - 1);

  rail_t                          scaled_re_1_q;
  rail_t                          scaled_im_1_q;
  logic signed [PRODUCT_BITS-1:0] re_re_2_q;
  logic signed [PRODUCT_BITS-1:0] im_im_2_q;
  logic signed [PRODUCT_BITS-1:0] re_im_2_q;
  product_t                       eighth_re;
  product_t                       eighth_im;

  // Left shift, or right shift with rounding, then symmetric saturation
  function automatic rail_t scale(input fft_data_t rail,
                                  input logic signed [EIGHTH_SHIFT_BITS-1:0] shift);
    scaled_t value;
    if (shift >= 0) begin
      value = scaled_t'(rail) <<< shift;
    end else begin
      value = (scaled_t'(rail) + (scaled_t'(1) <<< (-shift - 1))) >>> (-shift);
    end
    if (value > LARGEST_RAIL) begin
      value = LARGEST_RAIL;
    end else if (value < -LARGEST_RAIL) begin
      value = -LARGEST_RAIL;
    end
    return SYMBOL_WIDTH'(value);
  endfunction

  // ==========================================================================
  // Fourth power scaled by the frame's eighth-power exponent
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (advance) begin
      scaled_re_1_q <= scale(power_in.re, eighth_shift);
      scaled_im_1_q <= scale(power_in.im, eighth_shift);
    end
  end

  // ==========================================================================
  // Squaring: z8 = w^2 / 2^15
  // ==========================================================================
  assign eighth_re = product_t'(re_re_2_q) - product_t'(im_im_2_q) + product_t'(1 << 14);
  assign eighth_im = product_t'(re_im_2_q) + product_t'(1 << 13);

  always_ff @(posedge clk) begin
    if (advance) begin
      re_re_2_q <= scaled_re_1_q * scaled_re_1_q;
      im_im_2_q <= scaled_im_1_q * scaled_im_1_q;
      re_im_2_q <= scaled_re_1_q * scaled_im_1_q;
      power_out <= '{re: fft_data_t'(eighth_re >>> 15), im: fft_data_t'(eighth_im >>> 14)};
    end
  end

endmodule

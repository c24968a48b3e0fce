// ============================================================================
// svk_acq_twiddle.sv : twiddle rotation between radix-2^2 stages
// ============================================================================

module svk_acq_twiddle
  import svk_acq_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                        clk,
    input  logic                        advance,
    input  logic         [FFT_BITS-1:0] position,
    input  fft_complex_t                data_in,
    output fft_complex_t                data_out
);

  localparam int unsigned BLOCK_BITS = FFT_BITS - 2 * STAGE;
  localparam int unsigned INDEX_BITS = BLOCK_BITS - 2;
  localparam int unsigned PRODUCT_BITS = FFT_WIDTH + TWIDDLE_WIDTH;
  localparam int unsigned SUM_BITS = PRODUCT_BITS + 1;

  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;

  logic         [INDEX_BITS-1:0] index;
  logic         [BLOCK_BITS-1:0] exponent;
  logic         [  FFT_BITS-1:0] angle_q;
  twiddle_t                      twiddle_q;
  fft_complex_t                  data_1_q;
  fft_complex_t                  data_2_q;
  product_t                      re_cos_q;
  product_t                      im_sin_q;
  product_t                      im_cos_q;
  product_t                      re_sin_q;
  sum_t                          rotated_re;
  sum_t                          rotated_im;

  // ==========================================================================
  // Angle: index times (k1 + 2 k2) within the block
  // ==========================================================================
  assign index = position[INDEX_BITS-1:0];

  always_comb begin
    exponent = '0;
    if (position[BLOCK_BITS-1]) begin
      exponent = exponent + BLOCK_BITS'(index);
    end
    if (position[BLOCK_BITS-2]) begin
      exponent = exponent + (BLOCK_BITS'(index) << 1);
    end
  end

  // ==========================================================================
  // Pipeline: angle, table, products, sums
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (advance) begin
      angle_q <= FFT_BITS'(exponent) << (2 * STAGE);
      data_1_q <= data_in;
      twiddle_q <= twiddle_lookup(angle_q);
      data_2_q <= data_1_q;
      re_cos_q <= data_2_q.re * twiddle_q.cosine;
      im_sin_q <= data_2_q.im * twiddle_q.sine;
      im_cos_q <= data_2_q.im * twiddle_q.cosine;
      re_sin_q <= data_2_q.re * twiddle_q.sine;
      data_out <= '{
          re: fft_data_t'(rotated_re >>> TWIDDLE_FRACTION),
          im: fft_data_t'(rotated_im >>> TWIDDLE_FRACTION)
      };
    end
  end

  // Multiply by cos - j sin, round half up
  assign rotated_re = sum_t'(re_cos_q) + sum_t'(im_sin_q) + sum_t'(1 << (TWIDDLE_FRACTION - 1));
  assign rotated_im = sum_t'(im_cos_q) - sum_t'(re_sin_q) + sum_t'(1 << (TWIDDLE_FRACTION - 1));

endmodule

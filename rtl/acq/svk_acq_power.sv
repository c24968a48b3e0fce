// ============================================================================
// svk_acq_power.sv : pipelined square and fourth power
// ============================================================================

module svk_acq_power
  import svk_pkg::*;
  import svk_acq_pkg::*;
(
    input  logic         clk,
    input  logic         advance,
    input  logic         fourth_power,
    input  svk_symbol_t  symbol_in,
    output fft_complex_t power_out
);

  localparam int unsigned SQUARE_BITS = 2 * SYMBOL_WIDTH;
  localparam int unsigned PRODUCT_BITS = 2 * FFT_WIDTH;

  typedef logic signed [SQUARE_BITS:0] square_t;
  typedef logic signed [PRODUCT_BITS:0] product_t;
  typedef logic signed [FFT_WIDTH:0] half_t;

  logic signed  [ SQUARE_BITS-1:0] re_re_1_q;
  logic signed  [ SQUARE_BITS-1:0] im_im_1_q;
  logic signed  [ SQUARE_BITS-1:0] re_im_1_q;
  fft_complex_t                    square_2_q;
  logic signed  [PRODUCT_BITS-1:0] re_re_3_q;
  logic signed  [PRODUCT_BITS-1:0] im_im_3_q;
  logic signed  [PRODUCT_BITS-1:0] re_im_3_q;
  fft_complex_t                    square_3_q;
  square_t                         square_re;
  square_t                         square_im;
  product_t                        fourth_re;
  product_t                        fourth_im;
  half_t                           half_re;
  half_t                           half_im;

  // ==========================================================================
  // First squaring: y = a^2 / 2^14
  // ==========================================================================
  assign square_re = square_t'(re_re_1_q) - square_t'(im_im_1_q) + square_t'(1 << 13);
  assign square_im = square_t'(re_im_1_q) + square_t'(1 << 12);

  always_ff @(posedge clk) begin
    if (advance) begin
      re_re_1_q  <= symbol_in.i * symbol_in.i;
      im_im_1_q  <= symbol_in.q * symbol_in.q;
      re_im_1_q  <= symbol_in.i * symbol_in.q;
      square_2_q <= '{re: fft_data_t'(square_re >>> 14), im: fft_data_t'(square_im >>> 13)};
    end
  end

  // ==========================================================================
  // Second squaring: z = y^2 / 2^18, or z = y / 2 for the square law
  // ==========================================================================
  assign fourth_re = product_t'(re_re_3_q) - product_t'(im_im_3_q) + product_t'(1 << 17);
  assign fourth_im = product_t'(re_im_3_q) + product_t'(1 << 16);
  assign half_re   = half_t'(square_3_q.re) + half_t'(1);
  assign half_im   = half_t'(square_3_q.im) + half_t'(1);

  always_ff @(posedge clk) begin
    if (advance) begin
      re_re_3_q  <= square_2_q.re * square_2_q.re;
      im_im_3_q  <= square_2_q.im * square_2_q.im;
      re_im_3_q  <= square_2_q.re * square_2_q.im;
      square_3_q <= square_2_q;
      if (fourth_power) begin
        power_out <= '{re: fft_data_t'(fourth_re >>> 18), im: fft_data_t'(fourth_im >>> 17)};
      end else begin
        power_out <= '{re: fft_data_t'(half_re >>> 1), im: fft_data_t'(half_im >>> 1)};
      end
    end
  end

endmodule

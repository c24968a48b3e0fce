// ============================================================================
// svk_acq_butterfly.sv : radix-2 feedback butterfly with delay line
// ============================================================================

module svk_acq_butterfly
  import svk_acq_pkg::*;
#(
    parameter int unsigned DELAY  = 512,
    parameter bit          ROTATE = 1'b0
) (
    input  logic                        clk,
    input  logic                        advance,
    input  logic         [FFT_BITS-1:0] position,
    input  fft_complex_t                data_in,
    output fft_complex_t                data_out
);

  localparam int unsigned DELAY_BITS = $clog2(DELAY);
  localparam int unsigned RAM_MIN_DELAY = 32;
  localparam int unsigned SUM_WIDTH = FFT_WIDTH + 1;

  typedef logic signed [SUM_WIDTH-1:0] sum_t;

  logic         second_half;
  logic         rotate;
  fft_complex_t delayed;
  fft_complex_t line_in;
  fft_complex_t sum_scaled;
  fft_complex_t difference_scaled;
  sum_t         operand_re;
  sum_t         operand_im;
  sum_t         sum_re;
  sum_t         sum_im;
  sum_t         difference_re;
  sum_t         difference_im;

  // ==========================================================================
  // Control from the stream position
  // ==========================================================================
  assign second_half = position[DELAY_BITS];

  if (ROTATE) begin : g_rotate
    assign rotate = position[DELAY_BITS+1] & position[DELAY_BITS];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // ==========================================================================
  // Butterfly, scaled by one half with rounding
  // ==========================================================================
  // Multiplication by -j swaps the rails of the second operand and moves the
  // negation into the adders, so no rail is ever negated on its own.
  always_comb begin
    operand_re    = rotate ? sum_t'(data_in.im) : sum_t'(data_in.re);
    operand_im    = rotate ? sum_t'(data_in.re) : sum_t'(data_in.im);
    sum_re        = sum_t'(delayed.re) + operand_re + sum_t'(1);
    difference_re = sum_t'(delayed.re) - operand_re + sum_t'(1);
    if (rotate) begin
      sum_im        = sum_t'(delayed.im) - operand_im + sum_t'(1);
      difference_im = sum_t'(delayed.im) + operand_im + sum_t'(1);
    end else begin
      sum_im        = sum_t'(delayed.im) + operand_im + sum_t'(1);
      difference_im = sum_t'(delayed.im) - operand_im + sum_t'(1);
    end
    sum_scaled.re        = fft_data_t'(sum_re >>> 1);
    sum_scaled.im        = fft_data_t'(sum_im >>> 1);
    difference_scaled.re = fft_data_t'(difference_re >>> 1);
    difference_scaled.im = fft_data_t'(difference_im >>> 1);
    line_in              = second_half ? difference_scaled : data_in;
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (advance) begin
      data_out <= second_half ? sum_scaled : delayed;
    end
  end

  // ==========================================================================
  // Feedback delay line
  // ==========================================================================
  if (DELAY >= RAM_MIN_DELAY) begin : g_ram_line
    logic [DELAY_BITS-1:0] read_address;

    // Reading one word ahead of the write pointer gives a delay of exactly DELAY
    assign read_address = position[DELAY_BITS-1:0] + 1'b1;

    // Lines of 32 words and more go on macros, which are smaller than flops
    // from that depth. Shorter lines stay shift registers.
    svk_ram_1r1w #(
        .DEPTH       (DELAY),
        .WIDTH       ($bits(fft_complex_t)),
        .BYPASS      (1'b0),
        .FORCE_MACROS(1'b1)
    ) u_line (
        .clk          (clk),
        .write_enable (advance),
        .write_address(position[DELAY_BITS-1:0]),
        .write_data   (line_in),
        .read_enable  (advance),
        .read_address (read_address),
        .read_data    (delayed)
    );
  end else if (DELAY > 1) begin : g_flop_line
    fft_complex_t line[DELAY];

    always_ff @(posedge clk) begin
      if (advance) begin
        line[0] <= line_in;
        for (int stage = 1; stage < DELAY; stage++) begin
          line[stage] <= line[stage-1];
        end
      end
    end

    assign delayed = line[DELAY-1];
  end else begin : g_flop_single
    always_ff @(posedge clk) begin
      if (advance) begin
        delayed <= line_in;
      end
    end
  end

endmodule

// ============================================================================
// svk_acq_pass.sv : per-frame transform, accumulation and peak search
// ============================================================================

module svk_acq_pass
  import svk_pkg::*;
  import svk_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic job_abort,
    input logic job_fourth_power,
    input logic job_eighth_power,

    // Completed frame
    input logic                        frame_done,
    input logic                        frame_first,
    input logic                        frame_last,
    input logic [BLOCK_SHIFT_BITS-1:0] frame_shift,
    input logic [     MOMENT_BITS-1:0] frame_moment,

    // Frame buffer read port
    output logic                       frame_read_enable,
    output logic        [FFT_BITS-1:0] frame_read_address,
    input  frame_word_t                frame_read_data,

    // Peak after the last frame
    output logic                peak_valid,
    output logic [FFT_BITS-1:0] peak_position,
    output logic                peak_sign_positive,
    output logic                peak_sign_negative
);

  typedef logic signed [CORR_WIDTH-1:0] correlation_t;
  typedef logic [ACC_WIDTH-1:0] accumulation_t;

  // Pass control
  logic                                    pass_active_q;
  logic          [          PASS_BITS-1:0] pass_count_q;
  logic          [          PASS_BITS-1:0] transform_count_q;
  logic                                    pass_last_clock;
  logic                                    pass_done_q;
  logic                                    first_q;
  logic                                    last_q;
  logic          [   BLOCK_SHIFT_BITS-1:0] shift_q;
  logic                                    fourth_power_q;
  logic                                    eighth_power_q;
  logic          [      EXPONENT_BITS-1:0] exponent_q;
  logic          [      EXPONENT_BITS-1:0] frame_exponent;
  logic          [         ALIGN_BITS-1:0] align_new_q;
  logic          [         ALIGN_BITS-1:0] align_old_q;
  logic signed   [  EIGHTH_SHIFT_BITS-1:0] eighth_shift_q;
  logic          [POWER_EXPONENT_BITS-1:0] power_exponent_q;
  logic          [POWER_EXPONENT_BITS-1:0] power_frame_exponent;
  logic          [         ALIGN_BITS-1:0] power_align_new_q;
  logic          [         ALIGN_BITS-1:0] power_align_old_q;

  // Readout and nonlinearity
  frame_word_t                             normalized_q;
  fft_complex_t                            on_time_power;
  fft_complex_t                            mid_power;
  fft_complex_t                            on_time_eighth;
  logic                                    symbol_valid;
  logic          [           FFT_BITS-1:0] symbol_position;
  fft_complex_t                            transform_in;
  fft_complex_t                            spectrum;

  // Fold correlation
  logic signed   [        2*FFT_WIDTH-1:0] mid_im_on_re_q;
  logic signed   [        2*FFT_WIDTH-1:0] mid_re_on_im_q;
  logic signed   [         TERM_WIDTH-1:0] term_q;
  logic signed   [   CORR_FRAME_WIDTH-1:0] frame_correlation_q;
  correlation_t                            aligned_old_correlation_q;
  correlation_t                            aligned_new_correlation_q;
  correlation_t                            correlation_q;

  // Accumulation
  logic          [        2*FFT_WIDTH-1:0] re_square_q;
  logic          [        2*FFT_WIDTH-1:0] im_square_q;
  logic          [        POWER_WIDTH-1:0] power_q;
  accumulation_t                           aligned_old_q;
  accumulation_t                           aligned_new_q;
  accumulation_t                           sum_q;
  accumulation_t                           accumulator_read_data;
  logic                                    read_window;
  logic                                    align_window;
  logic                                    write_window;
  logic          [           FFT_BITS-1:0] read_position;
  logic          [           FFT_BITS-1:0] write_position;
  accumulation_t                           peak_value_q;
  logic          [           FFT_BITS-1:0] peak_position_q;

  // ==========================================================================
  // Pass schedule
  // ==========================================================================
  // Every stage of a pass is keyed to pass_count_q, and the whole data path
  // advances only while a pass runs. The transform and the stages after it
  // follow transform_count_q, which trails by the eighth-power stage for 8PSK.
  assign pass_last_clock = (transform_count_q == PASS_BITS'(PASS_CLOCKS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q     <= 1'b0;
      pass_count_q      <= '0;
      transform_count_q <= '0;
      pass_done_q       <= 1'b0;
    end else if (job_abort) begin
      pass_active_q     <= 1'b0;
      pass_count_q      <= '0;
      transform_count_q <= '0;
      pass_done_q       <= 1'b0;
    end else begin
      pass_done_q <= pass_active_q & pass_last_clock & last_q;
      if (frame_done) begin
        pass_active_q     <= 1'b1;
        pass_count_q      <= '0;
        transform_count_q <= job_eighth_power ? -PASS_BITS'(EIGHTH_LATENCY) : '0;
      end else if (pass_active_q) begin
        pass_active_q     <= ~pass_last_clock;
        pass_count_q      <= pass_last_clock ? '0 : pass_count_q + 1'b1;
        transform_count_q <= pass_last_clock ? '0 : transform_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Block exponents
  // ==========================================================================
  // The frame exponent counts powers of two of gain in |X|^2: 8 per bit of
  // input shift for the fourth power, 4 for the square.
  function automatic logic [EXPONENT_BITS-1:0] exponent_bits(
      input logic [BLOCK_SHIFT_BITS-1:0] shift, input logic fourth_power);
    return fourth_power ? EXPONENT_BITS'({shift, 3'b000}) : EXPONENT_BITS'({shift, 2'b00});
  endfunction

  assign frame_exponent = exponent_bits(frame_shift, job_fourth_power);

  function automatic logic [ALIGN_BITS-1:0] limit_align(input logic [EXPONENT_BITS-1:0] value);
    return (value > EXPONENT_BITS'((1 << ALIGN_BITS) - 1)) ? '1 : ALIGN_BITS'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (frame_done) begin
      first_q        <= frame_first;
      last_q         <= frame_last;
      shift_q        <= frame_shift;
      fourth_power_q <= job_fourth_power;
      eighth_power_q <= job_eighth_power;
      if (frame_first) begin
        exponent_q  <= frame_exponent;
        align_new_q <= '0;
        align_old_q <= '0;
      end else if (frame_exponent >= exponent_q) begin
        align_new_q <= limit_align(frame_exponent - exponent_q);
        align_old_q <= '0;
      end else begin
        exponent_q  <= frame_exponent;
        align_new_q <= '0;
        align_old_q <= limit_align(exponent_q - frame_exponent);
      end
    end
  end

  // The power words of 8PSK carry their own exponent, 16 per bit of input
  // shift and 4 per bit of the eighth-power shift, offset to stay positive.
  // The correlation of the fourth powers keeps the exponent above.
  function automatic logic signed [EIGHTH_SHIFT_BITS-1:0] eighth_shift(
      input logic [MOMENT_BITS-1:0] moment, input logic [BLOCK_SHIFT_BITS-1:0] shift);
    int value;
    value = EIGHTH_SHIFT_BASE - 4 * int'(shift);
    for (int bit_index = 0; bit_index < MOMENT_BITS; bit_index++) begin
      if (moment[bit_index]) begin
        value = EIGHTH_SHIFT_BASE - 4 * int'(shift) - bit_index - 1;
      end
    end
    if (value < EIGHTH_SHIFT_LOW) begin
      value = EIGHTH_SHIFT_LOW;
    end else if (value > EIGHTH_SHIFT_HIGH) begin
      value = EIGHTH_SHIFT_HIGH;
    end
    return EIGHTH_SHIFT_BITS'(value);
  endfunction

  function automatic logic [ALIGN_BITS-1:0] limit_power_align(
      input logic [POWER_EXPONENT_BITS-1:0] value);
    return (value > POWER_EXPONENT_BITS'((1 << ALIGN_BITS) - 1)) ? '1 : ALIGN_BITS'(value);
  endfunction

  always_comb begin
    if (eighth_power_q) begin
      power_frame_exponent = POWER_EXPONENT_BITS'(16 * int'(shift_q) +
                                                  4 * (int'(eighth_shift_q) - EIGHTH_SHIFT_LOW));
    end else begin
      power_frame_exponent = POWER_EXPONENT_BITS'(exponent_bits(shift_q, fourth_power_q));
    end
  end

  always_ff @(posedge clk) begin
    if (pass_active_q && pass_count_q == PASS_BITS'(EIGHTH_SHIFT_AT)) begin
      eighth_shift_q <= eighth_shift(frame_moment, shift_q);
    end
    if (pass_active_q && pass_count_q == PASS_BITS'(EXPONENT_AT)) begin
      if (first_q) begin
        power_exponent_q  <= power_frame_exponent;
        power_align_new_q <= '0;
        power_align_old_q <= '0;
      end else if (power_frame_exponent >= power_exponent_q) begin
        power_align_new_q <= limit_power_align(power_frame_exponent - power_exponent_q);
        power_align_old_q <= '0;
      end else begin
        power_exponent_q  <= power_frame_exponent;
        power_align_new_q <= '0;
        power_align_old_q <= limit_power_align(power_exponent_q - power_frame_exponent);
      end
    end
  end

  // ==========================================================================
  // Frame readout and normalization
  // ==========================================================================
  assign frame_read_enable  = pass_active_q & (pass_count_q < PASS_BITS'(FFT_POINTS));
  assign frame_read_address = pass_count_q[FFT_BITS-1:0];

  localparam int unsigned SHIFTED_BITS = SYMBOL_WIDTH + (1 << BLOCK_SHIFT_BITS) - 1;

  typedef logic signed [SHIFTED_BITS-1:0] shifted_t;

  localparam shifted_t LARGEST_RAIL = shifted_t'(2 ** (SYMBOL_WIDTH - 1) - 1);

  // Shift by the block exponent and saturate symmetrically
  function automatic logic signed [SYMBOL_WIDTH-1:0] normalize(
      input logic signed [SYMBOL_WIDTH-1:0] rail, input logic [BLOCK_SHIFT_BITS-1:0] shift);
    shifted_t shifted;
    shifted = shifted_t'(rail) <<< shift;
    if (shifted > LARGEST_RAIL) begin
      shifted = LARGEST_RAIL;
    end else if (shifted < -LARGEST_RAIL) begin
      shifted = -LARGEST_RAIL;
    end
    return SYMBOL_WIDTH'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (pass_active_q) begin
      normalized_q.on_time.i <= normalize(frame_read_data.on_time.i, shift_q);
      normalized_q.on_time.q <= normalize(frame_read_data.on_time.q, shift_q);
      normalized_q.mid.i     <= normalize(frame_read_data.mid.i, shift_q);
      normalized_q.mid.q     <= normalize(frame_read_data.mid.q, shift_q);
    end
  end

  svk_acq_power u_on_time_power (
      .clk         (clk),
      .advance     (pass_active_q),
      .fourth_power(fourth_power_q),
      .symbol_in   (normalized_q.on_time),
      .power_out   (on_time_power)
  );

  svk_acq_power u_mid_power (
      .clk         (clk),
      .advance     (pass_active_q),
      .fourth_power(fourth_power_q),
      .symbol_in   (normalized_q.mid),
      .power_out   (mid_power)
  );

  svk_acq_eighth u_on_time_eighth (
      .clk         (clk),
      .advance     (pass_active_q),
      .eighth_shift(eighth_shift_q),
      .power_in    (on_time_power),
      .power_out   (on_time_eighth)
  );

  // ==========================================================================
  // Transform
  // ==========================================================================
  assign symbol_position = transform_count_q[FFT_BITS-1:0] - FFT_BITS'(SYMBOL_START);
  assign symbol_valid    = (transform_count_q - PASS_BITS'(SYMBOL_START)) < PASS_BITS'(FFT_POINTS);
  assign transform_in    = !symbol_valid ? '0 : eighth_power_q ? on_time_eighth : on_time_power;

  svk_acq_fft u_fft (
      .clk     (clk),
      .advance (pass_active_q),
      .position(symbol_position),
      .data_in (transform_in),
      .data_out(spectrum)
  );

  // ==========================================================================
  // Fold correlation: sum of Im(mid^P conj(on_time^P))
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (pass_active_q) begin
      mid_im_on_re_q <= mid_power.im * on_time_power.re;
      mid_re_on_im_q <= mid_power.re * on_time_power.im;
      term_q         <= TERM_WIDTH'(mid_im_on_re_q) - TERM_WIDTH'(mid_re_on_im_q);
      if (pass_count_q == PASS_BITS'(TERM_START)) begin
        frame_correlation_q <= CORR_FRAME_WIDTH'(term_q);
      end else if (pass_count_q < PASS_BITS'(CORR_ALIGN_AT)) begin
        frame_correlation_q <= frame_correlation_q + CORR_FRAME_WIDTH'(term_q);
      end
      if (pass_count_q == PASS_BITS'(CORR_ALIGN_AT)) begin
        aligned_old_correlation_q <= first_q ? correlation_t'(0) : correlation_q >>> align_old_q;
        aligned_new_correlation_q <= correlation_t'(frame_correlation_q) >>> align_new_q;
      end
      if (pass_count_q == PASS_BITS'(CORR_ALIGN_AT + 1)) begin
        correlation_q <= aligned_old_correlation_q + aligned_new_correlation_q;
      end
    end
  end

  // ==========================================================================
  // Power and accumulation
  // ==========================================================================
  // Bins leave the transform in bit-reversed order, and the accumulator is
  // addressed in that order, so a pass touches every word exactly once.
  assign read_window    = (transform_count_q - PASS_BITS'(SPECTRUM_START + 1)) < PASS_BITS'(FFT_POINTS);
  assign align_window   = (transform_count_q - PASS_BITS'(SPECTRUM_START + 2)) < PASS_BITS'(FFT_POINTS);
  assign write_window = (transform_count_q - PASS_BITS'(WRITE_START)) < PASS_BITS'(FFT_POINTS);
  assign read_position = transform_count_q[FFT_BITS-1:0] - FFT_BITS'(SPECTRUM_START + 1);
  assign write_position = transform_count_q[FFT_BITS-1:0] - FFT_BITS'(WRITE_START);

  always_ff @(posedge clk) begin
    if (pass_active_q) begin
      re_square_q <= (2 * FFT_WIDTH)'(spectrum.re * spectrum.re);
      im_square_q <= (2 * FFT_WIDTH)'(spectrum.im * spectrum.im);
      power_q     <= POWER_WIDTH'((re_square_q + im_square_q) >> 2);
      if (align_window) begin
        aligned_old_q <= first_q ? '0 : accumulator_read_data >> power_align_old_q;
        aligned_new_q <= ACC_WIDTH'(power_q) >> power_align_new_q;
      end
      sum_q <= aligned_old_q + aligned_new_q;
    end
  end

  svk_ram_1r1w #(
      .DEPTH (FFT_POINTS),
      .WIDTH (ACC_WIDTH),
      .BYPASS(1'b0)
  ) u_accumulator (
      .clk          (clk),
      .write_enable (pass_active_q & write_window),
      .write_address(write_position),
      .write_data   (sum_q),
      .read_enable  (pass_active_q & read_window & ~first_q),
      .read_address (read_position),
      .read_data    (accumulator_read_data)
  );

  // ==========================================================================
  // Streaming maximum, first position in stream order wins a tie
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (pass_active_q && write_window) begin
      if (transform_count_q == PASS_BITS'(WRITE_START) || sum_q > peak_value_q) begin
        peak_value_q    <= sum_q;
        peak_position_q <= write_position;
      end
    end
  end

  assign peak_valid         = pass_done_q;
  assign peak_position      = peak_position_q;
  assign peak_sign_positive = ~correlation_q[CORR_WIDTH-1] & (correlation_q != '0);
  assign peak_sign_negative = correlation_q[CORR_WIDTH-1];

endmodule

// ============================================================================
// svk_acq_fft.sv : 1,024-point radix-2^2 single-path delay-feedback FFT
// ============================================================================

module svk_acq_fft
  import svk_acq_pkg::*;
(
    input  logic                        clk,
    input  logic                        advance,
    input  logic         [FFT_BITS-1:0] position,
    input  fft_complex_t                data_in,
    output fft_complex_t                data_out
);

  localparam int unsigned ELEMENTS = 2 * FFT_STAGES;

  // Clocks from the transform input to the input of element e (butterfly e,
  // followed by a twiddle rotation after every odd butterfly but the last)
  function automatic int unsigned element_offset(input int unsigned element);
    int unsigned offset;
    offset = 0;
    for (int unsigned e = 0; e < element; e++) begin
      offset += (FFT_POINTS >> (e + 1)) + BUTTERFLY_LATENCY;
      if ((e % 2 == 1) && (e < ELEMENTS - 1)) begin
        offset += TWIDDLE_LATENCY;
      end
    end
    return offset;
  endfunction

  fft_complex_t butterfly_in [ELEMENTS];
  fft_complex_t butterfly_out[ELEMENTS];

  assign butterfly_in[0] = data_in;

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element
    localparam int unsigned OFFSET = element_offset(e);
    localparam int unsigned DELAY = FFT_POINTS >> (e + 1);
    localparam int unsigned STAGE = e / 2;

    logic [FFT_BITS-1:0] element_position;

    assign element_position = position - FFT_BITS'(OFFSET);

    svk_acq_butterfly #(
        .DELAY (DELAY),
        .ROTATE(e % 2 == 1)
    ) u_butterfly (
        .clk     (clk),
        .advance (advance),
        .position(element_position),
        .data_in (butterfly_in[e]),
        .data_out(butterfly_out[e])
    );

    if (e % 2 == 0) begin : g_first
      assign butterfly_in[e+1] = butterfly_out[e];
    end else if (e < ELEMENTS - 1) begin : g_twiddle
      logic [FFT_BITS-1:0] twiddle_position;

      assign twiddle_position = position - FFT_BITS'(OFFSET + DELAY + BUTTERFLY_LATENCY);

      svk_acq_twiddle #(
          .STAGE(STAGE)
      ) u_twiddle (
          .clk     (clk),
          .advance (advance),
          .position(twiddle_position),
          .data_in (butterfly_out[e]),
          .data_out(butterfly_in[e+1])
      );
    end
  end

  assign data_out = butterfly_out[ELEMENTS-1];

endmodule

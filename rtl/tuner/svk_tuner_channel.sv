// ============================================================================
// svk_tuner_channel.sv : one tuner channel, NCO, mixer and CIC
// ============================================================================

module svk_tuner_channel
  import svk_pkg::*;
#(
    parameter int unsigned INPUT_WIDTH = 14
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              adc_valid,
    input  logic        [    PHASE_WIDTH-1:0] nco_word,
    input  logic        [CIC_RATIO_WIDTH-1:0] cic_ratio,
    input  logic signed [    INPUT_WIDTH-1:0] data_i_s7,
    input  logic signed [    INPUT_WIDTH-1:0] data_q_s7,
    output logic                              output_valid,
    output svk_sample_t                       output_sample
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned NCO_WIDTH = 18;
  localparam int unsigned MIXER_WIDTH = 18;
  localparam int unsigned PRODUCT_WIDTH = INPUT_WIDTH + NCO_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 2;
  // The products of the unaligned input carry MAX_INPUT_WIDTH - INPUT_WIDTH
  // fewer zero bits, so the rounding shift drops by as much. The rounded sums
  // equal those of an input left-aligned to 16 bits.
  localparam int unsigned MIXER_SHIFT = INPUT_WIDTH;

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // A sample in the clock of a restart or while disabled is not taken
  logic valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= adc_valid & ~clear;
    end
  end

  // ==========================================================================
  // NCO
  // ==========================================================================
  logic                        valid_s7;
  logic signed [NCO_WIDTH-1:0] sine_s7;
  logic signed [NCO_WIDTH-1:0] cosine_s7;

  svk_tuner_nco #(
      .NCO_WIDTH(NCO_WIDTH)
  ) u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid_s1 (valid_s1),
      .nco_word (nco_word),
      .valid_s7 (valid_s7),
      .sine_s7  (sine_s7),
      .cosine_s7(cosine_s7)
  );

  // ==========================================================================
  // Mixer: multiply by exp(-j phase)
  // ==========================================================================
  // Three products instead of four (x_I + j x_Q)(cos - j sin):
  //   m_I = cos (x_I + x_Q) - x_Q (cos - sin)
  //   m_Q = cos (x_I + x_Q) - x_I (cos + sin)
  // Every product is exact, so the rounded sums equal the four-product form.
  logic                          valid_s8;
  logic                          valid_s9;
  logic signed [  INPUT_WIDTH:0] data_sum_s7;
  logic signed [    NCO_WIDTH:0] difference_s7;
  logic signed [    NCO_WIDTH:0] sum_s7;
  logic signed [PRODUCT_WIDTH:0] common_s8;
  logic signed [PRODUCT_WIDTH:0] quadrature_s8;
  logic signed [PRODUCT_WIDTH:0] in_phase_s8;
  logic signed [MIXER_WIDTH-1:0] sum_i_s8;
  logic signed [MIXER_WIDTH-1:0] sum_q_s8;
  logic signed [MIXER_WIDTH-1:0] mixed_i_s9;
  logic signed [MIXER_WIDTH-1:0] mixed_q_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7 & ~clear;
      valid_s9 <= valid_s8 & ~clear;
    end
  end

  assign data_sum_s7   = (INPUT_WIDTH + 1)'(data_i_s7) + (INPUT_WIDTH + 1)'(data_q_s7);
  assign difference_s7 = (NCO_WIDTH + 1)'(cosine_s7) - (NCO_WIDTH + 1)'(sine_s7);
  assign sum_s7        = (NCO_WIDTH + 1)'(cosine_s7) + (NCO_WIDTH + 1)'(sine_s7);

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      common_s8     <= (PRODUCT_WIDTH + 1)'(data_sum_s7 * cosine_s7);
      quadrature_s8 <= (PRODUCT_WIDTH + 1)'(data_q_s7 * difference_s7);
      in_phase_s8   <= (PRODUCT_WIDTH + 1)'(data_i_s7 * sum_s7);
    end
  end

  // |sum| stays below 2^(INPUT_WIDTH + 16.5), so the rounded value always fits 18 bits
  assign sum_i_s8 = MIXER_WIDTH'((SUM_WIDTH'(common_s8) - SUM_WIDTH'(quadrature_s8)
                  + SUM_WIDTH'(1 << (MIXER_SHIFT - 1))) >>> MIXER_SHIFT);
  assign sum_q_s8 = MIXER_WIDTH'((SUM_WIDTH'(common_s8) - SUM_WIDTH'(in_phase_s8)
                  + SUM_WIDTH'(1 << (MIXER_SHIFT - 1))) >>> MIXER_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      mixed_i_s9 <= sum_i_s8;
      mixed_q_s9 <= sum_q_s8;
    end
  end

  // ==========================================================================
  // CIC decimator
  // ==========================================================================
  svk_tuner_cic #(
      .MIXER_WIDTH(MIXER_WIDTH)
  ) u_cic (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .cic_ratio    (cic_ratio),
      .valid_s9     (valid_s9),
      .mixed_i_s9   (mixed_i_s9),
      .mixed_q_s9   (mixed_q_s9),
      .output_valid (output_valid),
      .output_sample(output_sample)
  );

endmodule

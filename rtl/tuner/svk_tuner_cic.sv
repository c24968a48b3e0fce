// ============================================================================
// svk_tuner_cic.sv : five-stage CIC decimator with gain normalization
// ============================================================================

module svk_tuner_cic
  import svk_pkg::*;
  import svk_tuner_tables_pkg::*;
#(
    parameter int unsigned MIXER_WIDTH = 18
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic        [CIC_RATIO_WIDTH-1:0] cic_ratio,
    input  logic                              valid_s9,
    input  logic signed [    MIXER_WIDTH-1:0] mixed_i_s9,
    input  logic signed [    MIXER_WIDTH-1:0] mixed_q_s9,
    output logic                              output_valid,
    output svk_sample_t                       output_sample
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned STAGES = 5;
  localparam int unsigned GROWTH = 30;
  localparam int unsigned ACCUMULATOR_WIDTH = MIXER_WIDTH + GROWTH;
  localparam int unsigned SCALED_WIDTH = 24;
  localparam int unsigned PRODUCT_WIDTH = SCALED_WIDTH + GAIN_MANTISSA_BITS;
  localparam int unsigned OUTPUT_SHIFT = 22;
  localparam int unsigned ROUNDED_WIDTH = PRODUCT_WIDTH - OUTPUT_SHIFT;

  localparam int SAMPLE_LIMIT = 1 << (SAMPLE_WIDTH - 1);
  localparam logic signed [ROUNDED_WIDTH-1:0] SAMPLE_MAX = ROUNDED_WIDTH'(SAMPLE_LIMIT - 1);
  localparam logic signed [ROUNDED_WIDTH-1:0] SAMPLE_MIN = -ROUNDED_WIDTH'(SAMPLE_LIMIT);
  localparam logic signed [PRODUCT_WIDTH-1:0] OUTPUT_HALF = PRODUCT_WIDTH'(1 << (OUTPUT_SHIFT - 1));

  typedef logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_t;

  // ==========================================================================
  // Integrators at the input rate
  // ==========================================================================
  logic         [STAGES-1:0] integrator_valid;
  logic         [STAGES-1:1] integrator_valid_q;
  accumulator_t [STAGES-1:0] integrator_i;
  accumulator_t [STAGES-1:0] integrator_q;
  accumulator_t [STAGES-1:0] integrator_next_i;
  accumulator_t [STAGES-1:0] integrator_next_q;

  // Stage k adds the sample that stage k - 1 took one clock earlier
  assign integrator_valid = {integrator_valid_q, valid_s9};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_valid_q <= '0;
    end else begin
      integrator_valid_q <= integrator_valid[STAGES-2:0] & {(STAGES - 1) {~clear}};
    end
  end

  assign integrator_next_i[0] = integrator_i[0] + ACCUMULATOR_WIDTH'(mixed_i_s9);
  assign integrator_next_q[0] = integrator_q[0] + ACCUMULATOR_WIDTH'(mixed_q_s9);

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_integrator_sum
    assign integrator_next_i[stage] = integrator_i[stage] + integrator_i[stage-1];
    assign integrator_next_q[stage] = integrator_q[stage] + integrator_q[stage-1];
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_integrator
    always_ff @(posedge clk) begin
      if (clear) begin
        integrator_i[stage] <= '0;
        integrator_q[stage] <= '0;
      end else if (integrator_valid[stage]) begin
        integrator_i[stage] <= integrator_next_i[stage];
        integrator_q[stage] <= integrator_next_q[stage];
      end
    end
  end

  // ==========================================================================
  // Decimation
  // ==========================================================================
  logic                       last_valid;
  logic [CIC_RATIO_WIDTH-1:0] decimation_count;
  logic                       decimation_dump;

  assign last_valid      = integrator_valid[STAGES-1];
  assign decimation_dump = last_valid & (decimation_count == cic_ratio - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decimation_count <= '0;
    end else if (clear) begin
      decimation_count <= '0;
    end else if (last_valid) begin
      decimation_count <= decimation_dump ? '0 : decimation_count + 1'b1;
    end
  end

  // ==========================================================================
  // Combs at the output rate, I and Q on alternate clocks
  // ==========================================================================
  // A dump is followed by at least one clock without one (R is at least 2),
  // so the Q rail takes the comb section in the clock after its I rail.
  logic                      quadrature_pending;
  accumulator_t              quadrature_hold;
  logic         [  STAGES:0] comb_valid;
  logic         [  STAGES:0] comb_rail;
  accumulator_t [  STAGES:0] comb_data;
  accumulator_t [STAGES-1:0] comb_delay_i;
  accumulator_t [STAGES-1:0] comb_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrature_pending <= 1'b0;
      comb_valid         <= '0;
      comb_rail          <= '0;
    end else if (clear) begin
      quadrature_pending <= 1'b0;
      comb_valid         <= '0;
      comb_rail          <= '0;
    end else begin
      quadrature_pending <= decimation_dump;
      comb_valid         <= {comb_valid[STAGES-1:0], decimation_dump | quadrature_pending};
      comb_rail          <= {comb_rail[STAGES-1:0], quadrature_pending};
    end
  end

  always_ff @(posedge clk) begin
    if (decimation_dump) begin
      comb_data[0]    <= integrator_next_i[STAGES-1];
      quadrature_hold <= integrator_next_q[STAGES-1];
    end else if (quadrature_pending) begin
      comb_data[0] <= quadrature_hold;
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_comb
    accumulator_t stage_delay;

    assign stage_delay = comb_rail[stage] ? comb_delay_q[stage] : comb_delay_i[stage];

    always_ff @(posedge clk) begin
      if (comb_valid[stage]) begin
        comb_data[stage+1] <= comb_data[stage] - stage_delay;
      end
    end

    always_ff @(posedge clk) begin
      if (clear) begin
        comb_delay_i[stage] <= '0;
        comb_delay_q[stage] <= '0;
      end else if (comb_valid[stage] && !comb_rail[stage]) begin
        comb_delay_i[stage] <= comb_data[stage];
      end else if (comb_valid[stage] && comb_rail[stage]) begin
        comb_delay_q[stage] <= comb_data[stage];
      end
    end
  end

  // ==========================================================================
  // Gain normalization: shift, mantissa multiply, round and saturate
  // ==========================================================================
  svk_tuner_gain_entry_t                     gain_entry;
  logic signed           [ SCALED_WIDTH-1:0] shifted_n1;
  logic                                      valid_n1;
  logic                                      valid_n2;
  logic                                      rail_n1;
  logic                                      rail_n2;
  logic signed           [ SCALED_WIDTH-1:0] scaled_n1;
  logic signed           [PRODUCT_WIDTH-1:0] product_n2;
  logic signed           [ROUNDED_WIDTH-1:0] rounded_n2;
  logic signed           [ SAMPLE_WIDTH-1:0] saturated_n2;
  logic signed           [ SAMPLE_WIDTH-1:0] in_phase_hold;

  // The ratio only changes at a restart, which empties the pipeline
  always_ff @(posedge clk) begin
    gain_entry <= gain(cic_ratio);
  end

  assign shifted_n1 = SCALED_WIDTH'(comb_data[STAGES] >>> gain_entry.shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_n1 <= 1'b0;
      valid_n2 <= 1'b0;
    end else begin
      valid_n1 <= comb_valid[STAGES] & ~clear;
      valid_n2 <= valid_n1 & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (comb_valid[STAGES]) begin
      rail_n1   <= comb_rail[STAGES];
      scaled_n1 <= shifted_n1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_n1) begin
      rail_n2    <= rail_n1;
      product_n2 <= scaled_n1 * $signed({1'b0, gain_entry.mantissa});
    end
  end

  assign rounded_n2 = ROUNDED_WIDTH'((product_n2 + OUTPUT_HALF) >>> OUTPUT_SHIFT);

  always_comb begin
    saturated_n2 = rounded_n2[SAMPLE_WIDTH-1:0];
    if (rounded_n2 > SAMPLE_MAX) begin
      saturated_n2 = SAMPLE_MAX[SAMPLE_WIDTH-1:0];
    end else if (rounded_n2 < SAMPLE_MIN) begin
      saturated_n2 = SAMPLE_MIN[SAMPLE_WIDTH-1:0];
    end
  end

  // ==========================================================================
  // Output: I is held until Q completes the sample
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_n2 && !rail_n2) begin
      in_phase_hold <= saturated_n2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_n2 && rail_n2) begin
      output_sample.i <= in_phase_hold;
      output_sample.q <= saturated_n2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid <= 1'b0;
    end else begin
      output_valid <= valid_n2 & rail_n2 & ~clear;
    end
  end

endmodule

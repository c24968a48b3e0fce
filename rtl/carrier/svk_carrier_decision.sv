// ============================================================================
// svk_carrier_decision.sv : hard decisions, Costas error and lock metric
// ============================================================================

module svk_carrier_decision
  import svk_pkg::*;
  import svk_carrier_pkg::*;
(
    input  logic                               clk,
    input  svk_modulation_e                    modulation_c3,
    input  logic            [            15:0] reference_c3,
    input  logic                               tail_c3,
    input  logic                               negative_c3,
    input  logic                               primed_c3,
    input  svk_symbol_t                        previous_on_time_c3,
    input  svk_symbol_t                        on_time_c3,
    input  svk_symbol_t                        mid_c3,
    output rail_t                              decision_i_c4,
    output rail_t                              decision_q_c4,
    output wide_rail_t                         magnitude_i_c4,
    output wide_rail_t                         magnitude_q_c4,
    output logic                               decide_c5,
    output wide_rail_t                         costas_c5,
    output wide_rail_t                         amplitude_c5,
    output logic signed     [SYMBOL_WIDTH+1:0] metric_c5,
    output logic signed     [SYMBOL_WIDTH+2:0] turn_difference_c5,
    output logic signed     [SYMBOL_WIDTH+1:0] error_i_c5,
    output logic signed     [SYMBOL_WIDTH+1:0] error_q_c5,
    output wide_rail_t                         ideal_i_c5,
    output wide_rail_t                         ideal_q_c5
);

  localparam int unsigned METRIC_BITS = SYMBOL_WIDTH + 2;

  typedef logic signed [METRIC_BITS-1:0] metric_t;

  // ==========================================================================
  // C3: decision point and the BPSK and QPSK terms
  // ==========================================================================
  logic       decide_c3;
  rail_t      decision_i_c3;
  rail_t      decision_q_c3;
  wide_rail_t abs_i_c3;
  wide_rail_t abs_q_c3;
  logic       q_major_c3;
  wide_rail_t larger_c3;
  wide_rail_t smaller_c3;
  wide_rail_t ideal_i_c3;
  wide_rail_t ideal_q_c3;
  metric_t    costas_c3;
  metric_t    metric_c3;
  metric_t    turned_metric_c3;
  logic       eight_phase_c3;
  logic       flip_c3;
  weighted_t  reference_cosine_c3;
  weighted_t  reference_sine_c3;
  wide_rail_t known_i_c3;
  wide_rail_t known_q_c3;
  logic       sign_i_c3;
  logic       sign_q_c3;

  // OQPSK pairs I of the previous on-time point with Q of this mid point
  always_comb begin
    if (modulation_c3 == MOD_OQPSK) begin
      decide_c3     = primed_c3;
      decision_i_c3 = previous_on_time_c3.i;
      decision_q_c3 = mid_c3.q;
    end else begin
      decide_c3     = 1'b1;
      decision_i_c3 = on_time_c3.i;
      decision_q_c3 = on_time_c3.q;
    end
  end

  assign abs_i_c3 = magnitude(decision_i_c3);
  assign abs_q_c3 = magnitude(decision_q_c3);
  assign q_major_c3 = abs_i_c3 < abs_q_c3;

  // A tail symbol is compared with its known point s p0, where p0 is 8PSK
  // point 0. Its rails times s take the place of the folded magnitudes, so
  // the octant datapath gives the data-aided error and amplitude unchanged.
  assign known_i_c3 = negative_c3 ? -wide_rail_t'(decision_i_c3) : wide_rail_t'(decision_i_c3);
  assign known_q_c3 = negative_c3 ? -wide_rail_t'(decision_q_c3) : wide_rail_t'(decision_q_c3);
  assign larger_c3 = tail_c3 ? known_i_c3 : q_major_c3 ? abs_q_c3 : abs_i_c3;
  assign smaller_c3 = tail_c3 ? known_q_c3 : q_major_c3 ? abs_i_c3 : abs_q_c3;
  assign sign_i_c3 = tail_c3 ? negative_c3 : decision_i_c3[SYMBOL_WIDTH-1];
  assign sign_q_c3 = tail_c3 ? negative_c3 : decision_q_c3[SYMBOL_WIDTH-1];
  assign ideal_i_c3 = decision_i_c3[SYMBOL_WIDTH-1] ? -wide_rail_t'({1'b0, reference_c3}) :
                                                       wide_rail_t'({1'b0, reference_c3});
  assign ideal_q_c3 = (modulation_c3 == MOD_BPSK) ? '0 :
                      decision_q_c3[SYMBOL_WIDTH-1] ? -wide_rail_t'({1'b0, reference_c3}) :
                                                      wide_rail_t'({1'b0, reference_c3});

  // Hard-decision Costas error and lock metric
  always_comb begin
    metric_t q_term;
    metric_t i_term;
    q_term = sign_i_c3 ? -metric_t'(decision_q_c3) : metric_t'(decision_q_c3);
    i_term = sign_q_c3 ? -metric_t'(decision_i_c3) : metric_t'(decision_i_c3);
    if (modulation_c3 == MOD_BPSK) begin
      costas_c3 = q_term;
      metric_c3 = metric_t'(abs_i_c3) - metric_t'(abs_q_c3);
    end else begin
      costas_c3 = q_term - i_term;
      metric_c3 = (metric_t'(smaller_c3) <<< 1) - metric_t'(larger_c3);
    end
  end

  // Lock metric of the OQPSK decision point turned by a quarter cycle
  always_comb begin
    wide_rail_t turned_i;
    wide_rail_t turned_q;
    metric_t    smaller;
    metric_t    larger;
    turned_i = magnitude(previous_on_time_c3.q);
    turned_q = magnitude(mid_c3.i);
    smaller = (turned_i < turned_q) ? metric_t'(turned_i) : metric_t'(turned_q);
    larger = (turned_i < turned_q) ? metric_t'(turned_q) : metric_t'(turned_i);
    turned_metric_c3 = (smaller <<< 1) - larger;
  end

  // 8PSK: the error changes sign with each reflection that folds the point
  // into the first octant
  assign eight_phase_c3 = (modulation_c3 == MOD_8PSK);
  assign flip_c3 = !tail_c3 && (decision_i_c3[SYMBOL_WIDTH-1] ^ decision_q_c3[SYMBOL_WIDTH-1] ^ q_major_c3);
  assign reference_cosine_c3 = times_cosine(operand_t'({1'b0, reference_c3}));
  assign reference_sine_c3 = times_sine(operand_t'({1'b0, reference_c3}));

  // ==========================================================================
  // C3 to C4 registers
  // ==========================================================================
  logic       eight_phase_c4;
  logic       decide_c4;
  rail_t      costas_c4;
  wide_rail_t amplitude_c4;
  metric_t    metric_c4;
  metric_t    turned_metric_c4;
  metric_t    error_i_c4;
  metric_t    error_q_c4;
  wide_rail_t ideal_i_c4;
  wide_rail_t ideal_q_c4;
  operand_t   larger_c4;
  operand_t   smaller_c4;
  logic       flip_c4;
  wide_rail_t reference_cosine_c4;
  wide_rail_t reference_sine_c4;

  always_ff @(posedge clk) begin
    eight_phase_c4 <= eight_phase_c3;
    decide_c4 <= decide_c3;
    costas_c4 <= saturate_rail(36'(costas_c3));
    amplitude_c4 <= (modulation_c3 == MOD_BPSK) ? abs_i_c3 : wide_rail_t'((operand_t'(abs_i_c3) + operand_t'(abs_q_c3)) >>> 1);
    metric_c4 <= metric_c3;
    turned_metric_c4 <= turned_metric_c3;
    error_i_c4 <= metric_t'(decision_i_c3) - metric_t'(ideal_i_c3);
    error_q_c4 <= metric_t'(decision_q_c3) - metric_t'(ideal_q_c3);
    ideal_i_c4 <= ideal_i_c3;
    ideal_q_c4 <= ideal_q_c3;
    decision_i_c4 <= decision_i_c3;
    decision_q_c4 <= decision_q_c3;
    magnitude_i_c4 <= abs_i_c3;
    magnitude_q_c4 <= abs_q_c3;
    larger_c4 <= operand_t'(larger_c3);
    smaller_c4 <= operand_t'(smaller_c3);
    flip_c4 <= flip_c3;
    reference_cosine_c4 <= wide_rail_t'(reference_cosine_c3 >>> WEIGHT_SHIFT);
    reference_sine_c4 <= wide_rail_t'(reference_sine_c3 >>> WEIGHT_SHIFT);
  end

  // ==========================================================================
  // C4: 8PSK error, amplitude and MER terms in the first octant
  // ==========================================================================
  // The flip inverts the operands (~x = -x - 1) and adds the missing
  // cosine less sine in the same tree, to keep a negation off the path.
  localparam weighted_t FLIP_CORRECTION = weighted_t'(COSINE_WEIGHT - SINE_WEIGHT);

  weighted_t  tangential_c4;
  weighted_t  radial_c4;
  wide_rail_t phase_error_c4;
  wide_rail_t radius_c4;

  always_comb begin
    operand_t smaller_term;
    operand_t larger_term;
    smaller_term = flip_c4 ? ~smaller_c4 : smaller_c4;
    larger_term = flip_c4 ? ~larger_c4 : larger_c4;
    tangential_c4 = times_cosine(smaller_term) - times_sine(larger_term) +
        (flip_c4 ? FLIP_CORRECTION : '0);
  end

  assign radial_c4      = times_cosine(larger_c4) + times_sine(smaller_c4);
  // The data-aided tail error reaches 42,808 and needs the extra bit
  assign phase_error_c4 = wide_rail_t'(tangential_c4 >>> WEIGHT_SHIFT);
  assign radius_c4      = wide_rail_t'(radial_c4 >>> WEIGHT_SHIFT);

  // ==========================================================================
  // C4 to C5 registers
  // ==========================================================================
  logic    eight_phase_c5;
  metric_t quadrant_metric_c5;
  metric_t phase_metric_c5;

  always_ff @(posedge clk) begin
    eight_phase_c5 <= eight_phase_c4;
    decide_c5 <= decide_c4;
    quadrant_metric_c5 <= metric_c4;
    turn_difference_c5 <= (SYMBOL_WIDTH + 3)'(turned_metric_c4) - (SYMBOL_WIDTH + 3)'(metric_c4);
    if (eight_phase_c4) begin
      costas_c5    <= phase_error_c4;
      amplitude_c5 <= radius_c4;
      error_i_c5   <= metric_t'(larger_c4) - metric_t'(reference_cosine_c4);
      error_q_c5   <= metric_t'(smaller_c4) - metric_t'(reference_sine_c4);
      ideal_i_c5   <= reference_cosine_c4;
      ideal_q_c5   <= reference_sine_c4;
    end else begin
      costas_c5    <= wide_rail_t'(costas_c4);
      amplitude_c5 <= amplitude_c4;
      error_i_c5   <= error_i_c4;
      error_q_c5   <= error_q_c4;
      ideal_i_c5   <= ideal_i_c4;
      ideal_q_c5   <= ideal_q_c4;
    end
  end

  // ==========================================================================
  // C5: 8PSK lock metric
  // ==========================================================================
  always_comb begin
    metric_t error_magnitude;
    error_magnitude = costas_c5[SYMBOL_WIDTH] ? -metric_t'(costas_c5) : metric_t'(costas_c5);
    phase_metric_c5 = metric_t'(amplitude_c5) - (error_magnitude <<< 2) - error_magnitude;
  end

  assign metric_c5 = eight_phase_c5 ? phase_metric_c5 : quadrant_metric_c5;

endmodule

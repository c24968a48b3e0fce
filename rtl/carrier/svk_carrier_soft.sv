// ============================================================================
// svk_carrier_soft.sv : 8PSK soft triples, shared scale multipliers and step
// ============================================================================

module svk_carrier_soft
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input  logic               [NUM_CARRIERS-1:0] regs_restart,
    input  svk_modulation_e                       modulation_c4,
    input  rail_t                                 decision_i_c4,
    input  rail_t                                 decision_q_c4,
    input  wide_rail_t                            magnitude_i_c4,
    input  wide_rail_t                            magnitude_q_c4,
    input  svk_carrier_t                          carrier_c6,
    input  svk_soft_item_t                        item_c7,
    input  logic                                  decide_c7,
    output svk_soft_item_t                        item_c9,
    output logic                                  decide_c9,
    input  logic                                  window_end_c7,
    input  svk_tag_t                              tag_c7,
    input  logic               [            15:0] noise_c7,
    output logic               [NUM_CARRIERS-1:0] stale_pending
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned PRODUCT_BITS = SYMBOL_WIDTH + 19;
  localparam int unsigned SCALE_LATENCY = 4;
  localparam logic [16:0] MANTISSA_INITIAL = 17'd65536;
  localparam logic [3:0] SHIFT_INITIAL = 4'd3;
  localparam int signed SOFT_MAX = (1 <<< (SOFT_WIDTH - 1)) - 1;
  localparam int signed SOFT_MIN = -(1 <<< (SOFT_WIDTH - 1));

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;

  // Rails of one triple, the excess of the larger magnitude over the smaller
  // with its rail's sign, and the difference of the magnitudes
  typedef struct packed {
    operand_t in_phase;
    operand_t quadrature;
    operand_t in_phase_excess;
    operand_t quadrature_excess;
    operand_t difference;
  } triple_input_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic svk_soft_t quantize(input product_t product, input logic [3:0] shift);
    product_t level;
    level = product >>> (5'd31 - {1'b0, shift});
    if (level > product_t'(SOFT_MAX)) begin
      return MAX_SOFT_WIDTH'(SOFT_MAX);
    end
    if (level < product_t'(SOFT_MIN)) begin
      return MAX_SOFT_WIDTH'(SOFT_MIN);
    end
    return level[MAX_SOFT_WIDTH-1:0];
  endfunction

  function automatic triple_input_t triple_input(
      input operand_t in_phase, input operand_t quadrature, input operand_t in_phase_magnitude,
      input operand_t quadrature_magnitude);
    triple_input_t result;
    result.in_phase          = in_phase;
    result.quadrature        = quadrature;
    result.in_phase_excess   = '0;
    result.quadrature_excess = '0;
    if (in_phase_magnitude > quadrature_magnitude) begin
      result.in_phase_excess = in_phase[OPERAND_BITS-1] ? in_phase + quadrature_magnitude :
                                                          in_phase - quadrature_magnitude;
    end
    if (quadrature_magnitude > in_phase_magnitude) begin
      result.quadrature_excess = quadrature[OPERAND_BITS-1] ? quadrature + in_phase_magnitude :
                                                              quadrature - in_phase_magnitude;
    end
    result.difference = in_phase_magnitude - quadrature_magnitude;
    return result;
  endfunction

  // ==========================================================================
  // C4: triple inputs
  // ==========================================================================
  // T45 works on (I + Q, Q - I). Its magnitudes are the sum and the
  // difference of the rail magnitudes, taken in parallel with the sums.
  operand_t      magnitude_i;
  operand_t      magnitude_q;
  operand_t      magnitude_sum;
  operand_t      magnitude_difference;
  logic          same_sign;
  triple_input_t straight_c4;
  triple_input_t turned_c4;

  assign magnitude_i = operand_t'(magnitude_i_c4);
  assign magnitude_q = operand_t'(magnitude_q_c4);
  assign magnitude_sum = magnitude_i + magnitude_q;
  assign magnitude_difference = (magnitude_i < magnitude_q) ? magnitude_q - magnitude_i :
                                                              magnitude_i - magnitude_q;
  assign same_sign = decision_i_c4[SYMBOL_WIDTH-1] == decision_q_c4[SYMBOL_WIDTH-1];

  assign straight_c4 = triple_input(
      operand_t'(decision_i_c4), operand_t'(decision_q_c4), magnitude_i, magnitude_q
  );
  assign turned_c4 = triple_input(
      operand_t'(decision_i_c4) + operand_t'(decision_q_c4),
      operand_t'(decision_q_c4) - operand_t'(decision_i_c4),
      same_sign ? magnitude_sum : magnitude_difference,
      same_sign ? magnitude_difference : magnitude_sum
  );

  // ==========================================================================
  // C5: weighted triples
  // ==========================================================================
  svk_modulation_e                   modulation_c5;
  triple_input_t                     straight_c5;
  triple_input_t                     turned_c5;
  wide_rail_t      [SOFT_VALUES-1:0] value_c5;
  wide_rail_t      [SOFT_VALUES-1:0] value_c6;

  always_ff @(posedge clk) begin
    modulation_c5 <= modulation_c4;
    straight_c5   <= straight_c4;
    turned_c5     <= turned_c4;
  end

  always_comb begin
    weighted_t [SOFT_VALUES-1:0] weighted;
    weighted[SOFT_SLOT_T0] = times_chord(straight_c5.quadrature) +
        times_difference(straight_c5.quadrature_excess);
    weighted[SOFT_SLOT_T0+1] = times_chord(straight_c5.in_phase) +
        times_difference(straight_c5.in_phase_excess);
    weighted[SOFT_SLOT_T0+2] = times_difference(straight_c5.difference);
    weighted[SOFT_SLOT_T45] = times_difference(turned_c5.quadrature) +
        times_sine(turned_c5.quadrature_excess);
    weighted[SOFT_SLOT_T45+1] = times_difference(turned_c5.in_phase) +
        times_sine(turned_c5.in_phase_excess);
    weighted[SOFT_SLOT_T45+2] = times_sine(turned_c5.difference);
    value_c5 = '0;
    unique case (modulation_c5)
      MOD_8PSK: begin
        for (int slot = 0; slot < SOFT_VALUES; slot++) begin
          value_c5[slot] = wide_rail_t'(weighted[slot] >>> WEIGHT_SHIFT);
        end
      end
      MOD_BPSK: begin
        value_c5[SOFT_SLOT_I] = wide_rail_t'(straight_c5.in_phase);
      end
      default: begin
        value_c5[SOFT_SLOT_I] = wide_rail_t'(straight_c5.in_phase);
        value_c5[SOFT_SLOT_Q] = wide_rail_t'(straight_c5.quadrature);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    value_c6 <= value_c5;
  end

  // ==========================================================================
  // Scale per carrier
  // ==========================================================================
  logic      [NUM_CARRIERS-1:0][16:0] mantissa_q;
  logic      [NUM_CARRIERS-1:0][ 3:0] shift_q;
  logic      [ SCALE_LATENCY:1]       pending_valid;
  svk_tag_t  [ SCALE_LATENCY:1]       pending_tag;
  logic      [            15:0]       step_c7;
  logic      [            16:0]       mantissa_r4;
  logic      [             3:0]       shift_r4;
  logic                               scale_write;
  index_t                             scale_carrier;

  // ==========================================================================
  // C6 to C9: values times reciprocal step
  // ==========================================================================
  logic      [            16:0]       mantissa_c6;
  logic      [             3:0]       shift_c6;
  product_t  [ SOFT_VALUES-1:0]       product_c7;
  logic      [             3:0]       shift_c7;
  svk_soft_t [ SOFT_VALUES-1:0]       soft_c8;
  svk_soft_t [ SOFT_VALUES-1:0]       soft_c9;

  assign mantissa_c6 = mantissa_q[carrier_index(carrier_c6)];
  assign shift_c6    = shift_q[carrier_index(carrier_c6)];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SOFT_VALUES; slot++) begin
      product_c7[slot] <= product_t'($signed({1'b0, mantissa_c6})) * product_t'(value_c6[slot]);
    end
    shift_c7 <= shift_c6;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SOFT_VALUES; slot++) begin
      soft_c8[slot] <= quantize(product_c7[slot], shift_c7);
    end
    soft_c9 <= soft_c8;
  end

  // Item fields and the decision flag ride along from C7
  svk_soft_item_t item_c8;
  svk_soft_item_t fields_c9;
  logic           decide_c8;

  always_ff @(posedge clk) begin
    item_c8   <= item_c7;
    fields_c9 <= item_c8;
    decide_c8 <= decide_c7;
    decide_c9 <= decide_c8;
  end

  always_comb begin
    item_c9             = fields_c9;
    item_c9.soft_values = soft_c9;
  end

  // ==========================================================================
  // New step after each MER window
  // ==========================================================================
  // The new scale lands four clocks after retire, before the next symbol of
  // the carrier reaches C6, so it applies from the symbol after the window.
  assign step_c7 = ((noise_c7 >> 1) == '0) ? 16'd1 : (noise_c7 >> 1);

  svk_carrier_reciprocal u_reciprocal (
      .clk        (clk),
      .step_r0    (step_c7),
      .mantissa_r4(mantissa_r4),
      .shift_r4   (shift_r4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[SCALE_LATENCY-1:1], window_end_c7};
    end
  end

  always_ff @(posedge clk) begin
    pending_tag <= {pending_tag[SCALE_LATENCY-1:1], tag_c7};
  end

  assign scale_carrier = carrier_index(pending_tag[SCALE_LATENCY].carrier);
  assign scale_write   = pending_valid[SCALE_LATENCY] &&
                         regs_state[scale_carrier].enable &&
                         (regs_state[scale_carrier].epoch == pending_tag[SCALE_LATENCY].epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_q <= {NUM_CARRIERS{MANTISSA_INITIAL}};
      shift_q    <= {NUM_CARRIERS{SHIFT_INITIAL}};
    end else begin
      if (scale_write) begin
        mantissa_q[scale_carrier] <= mantissa_r4;
        shift_q[scale_carrier]    <= shift_r4;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          mantissa_q[c] <= MANTISSA_INITIAL;
          shift_q[c]    <= SHIFT_INITIAL;
        end
      end
    end
  end

  // Scale updates still owed to a carrier's previous epoch
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      stale_pending[c] = 1'b0;
      for (int stage = 1; stage <= SCALE_LATENCY; stage++) begin
        if (pending_valid[stage] && (carrier_index(
                pending_tag[stage].carrier
            ) == index_t'(c)) && (pending_tag[stage].epoch != regs_state[c].epoch)) begin
          stale_pending[c] = 1'b1;
        end
      end
    end
  end

endmodule

// ============================================================================
// svk_burst_gain.sv : frequency unwrap, phase, AGC gain and noise
// ============================================================================

module svk_burst_gain
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                 [             LATENCY:0] stage_valid,
    input  svk_burst_block_t     [            BLOCKS-1:0] blocks_e8,
    input  logic                 [      ENERGY_WIDTH-1:0] energy_e8,
    input  logic                 [        SHIFT_BITS-1:0] group_shift_e9,
    input  svk_burst_angle_t                              angle_centre_e29,
    input  svk_burst_magnitude_t                          magnitude_centre_e29,
    input  svk_burst_angle_t                              angle_lag8_e29,
    input  svk_burst_angle_t                              angle_lag32_e29,
    input  logic signed          [BURST_OFFSET_WIDTH-1:0] delta_e45,
    input  logic                 [        ROOT_WIDTH-1:0] peak_e45,
    input  svk_modulation_e                               modulation_e39,
    input  logic                 [                  15:0] reference_e39,
    input  svk_modulation_e                               modulation_e48,
    input  logic                 [                  15:0] reference_e48,
    input  svk_modulation_e                               modulation_e53,
    output logic                 [       PHASE_WIDTH-1:0] frequency_e30,
    output logic                 [       PHASE_WIDTH-1:0] phase_e54,
    output logic                 [  BURST_GAIN_WIDTH-1:0] gain_e53,
    output logic                 [ BURST_NOISE_WIDTH-1:0] noise_e53
);

  localparam int unsigned E_ROTATE_BLOCKS = E_LAG_ANGLES + 1;
  localparam int unsigned E_SUM = E_ROTATE_BLOCKS + 2;
  localparam int unsigned E_VECTOR = E_SUM + 2;
  localparam int unsigned E_NOISE_ROOT = E_LAG_ANGLES + 3;
  localparam int unsigned E_SCALE = E_GAIN + RECIP_LATENCY;
  localparam int unsigned LAMBDA_HALF = 13;
  localparam int unsigned NOISE_PRODUCT = 2 * ROOT_WIDTH + 14;
  localparam int unsigned GAIN_PRODUCT = 31 + RECIP_WIDTH;
  localparam int unsigned NOISE_SCALED = NOISE_PRODUCT + RECIP_WIDTH;
  localparam int unsigned CORRECTION_LOW = 14;

  typedef logic signed [UNWRAP_WIDTH-1:0] unwrap_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;

  function automatic logic signed [ANGLE_WIDTH-1:0] wrap(input logic [ANGLE_WIDTH-1:0] angle);
    return $signed(angle);
  endfunction

  function automatic logic [SHIFT_BITS-1:0] vector_shift(input sum_t i, input sum_t q);
    logic [SHIFT_BITS-1:0] shift;
    logic signed [ARCTAN_INPUT-1:0] wide_i;
    logic signed [ARCTAN_INPUT-1:0] wide_q;
    wide_i = ARCTAN_INPUT'(i);
    wide_q = ARCTAN_INPUT'(q);
    shift  = '0;
    if (i != '0 || q != '0) begin
      for (int g = 1; g < ARCTAN_INPUT; g++) begin
        if ((wide_i <<< g) >>> g == wide_i && (wide_q <<< g) >>> g == wide_q) begin
          shift = SHIFT_BITS'(g);
        end
      end
    end
    return shift;
  endfunction

  // ==========================================================================
  // Held inputs
  // ==========================================================================
  svk_burst_block_t [      BLOCKS-1:0] blocks_e29;
  logic             [ENERGY_WIDTH-1:0] energy_e29;
  logic             [  SHIFT_BITS-1:0] group_shift_e30;
  logic             [  SHIFT_BITS-2:0] half_shift_e46;
  unwrap_t                             unwrap_e30;
  unwrap_t                             unwrap_e43;

  svk_burst_hold #(
      .WIDTH($bits(blocks_e8) + ENERGY_WIDTH),
      .FIRST(E_CENTRE),
      .HOPS (6)
  ) u_hold_centre (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   ({blocks_e8, energy_e8}),
      .value_out  ({blocks_e29, energy_e29})
  );

  svk_burst_hold #(
      .WIDTH(SHIFT_BITS),
      .FIRST(E_GROUP),
      .HOPS (6)
  ) u_hold_shift (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (group_shift_e9),
      .value_out  (group_shift_e30)
  );

  svk_burst_hold #(
      .WIDTH(SHIFT_BITS - 1),
      .FIRST(E_GROUP + 24),
      .HOPS (4)
  ) u_hold_shift_late (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (group_shift_e30[SHIFT_BITS-1:1]),
      .value_out  (half_shift_e46)
  );

  svk_burst_hold #(
      .WIDTH(UNWRAP_WIDTH),
      .FIRST(E_ROTATE_BLOCKS),
      .HOPS (4)
  ) u_hold_unwrap (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (unwrap_e30),
      .value_out  (unwrap_e43)
  );

  // ==========================================================================
  // E29: u8, u32, F and the table indices of the block rotations
  // ==========================================================================
  logic signed [UNWRAP_WIDTH-4:0]      unwrap8;
  unwrap_t                             unwrap32;
  logic        [      BLOCKS-1:0][9:0] index_e30;

  always_comb begin
    unwrap8 = ((UNWRAP_WIDTH - 3)'(angle_centre_e29) <<< 3) +
        (UNWRAP_WIDTH - 3)'(wrap(ANGLE_WIDTH'(angle_lag8_e29 - (angle_centre_e29 <<< 3))));
    unwrap32 = (unwrap_t'(unwrap8) <<< 2) +
        unwrap_t'(wrap(ANGLE_WIDTH'(angle_lag32_e29 - (unwrap8 <<< 2))));
  end

  always_ff @(posedge clk) begin
    if (stage_valid[E_LAG_ANGLES]) begin
      unwrap_e30    <= unwrap32;
      frequency_e30 <= PHASE_WIDTH'(unwrap32) << 7;
      index_e30[0]  <= 10'((32'(unwrap32) * 3) >> 16);
      index_e30[1]  <= 10'((32'(unwrap32) * 11) >> 16);
      index_e30[2]  <= 10'((32'(unwrap32) * 19) >> 16);
      index_e30[3]  <= 10'((32'(unwrap32) * 27) >> 16);
    end
  end

  // ==========================================================================
  // E30 to E33: block rotations, their sum V and its shift
  // ==========================================================================
  // The carrier rotator turns by minus its phase, so it is given the mirrored
  // index 1,023 - k, whose sine has the opposite sign and the same cosine.
  svk_symbol_t       [    BLOCKS-1:0] rotated_e32;
  sum_t                               sum_i_e33;
  sum_t                               sum_q_e33;
  svk_burst_vector_t                  vector_e34;
  logic              [SHIFT_BITS-1:0] vector_shift_e33;

  for (genvar m = 0; m < BLOCKS; m++) begin : g_rotator
    svk_carrier_rotator u_rotator (
        .clk           (clk),
        .phase_index_c1(~index_e30[m]),
        .point_c1      ('{i: SYMBOL_WIDTH'(blocks_e29[m].i), q: SYMBOL_WIDTH'(blocks_e29[m].q)}),
        .point_c3      (rotated_e32[m])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_valid[E_SUM]) begin
      sum_i_e33 <= sum_t'(rotated_e32[0].i) + sum_t'(rotated_e32[1].i)
                 + sum_t'(rotated_e32[2].i) + sum_t'(rotated_e32[3].i);
      sum_q_e33 <= sum_t'(rotated_e32[0].q) + sum_t'(rotated_e32[1].q)
                 + sum_t'(rotated_e32[2].q) + sum_t'(rotated_e32[3].q);
    end
  end

  assign vector_shift_e33 = vector_shift(sum_i_e33, sum_q_e33);

  always_ff @(posedge clk) begin
    if (stage_valid[E_SUM+1]) begin
      vector_e34.i <= ARCTAN_INPUT'(sum_i_e33) <<< vector_shift_e33;
      vector_e34.q <= ARCTAN_INPUT'(sum_q_e33) <<< vector_shift_e33;
    end
  end

  // ==========================================================================
  // E34 to E52: angle of V
  // ==========================================================================
  // V has a pipeline of its own. A free slot on the group pipelines would be
  // taken by the group of a detection that arrives 25 clocks later.
  svk_burst_angle_t     angle_sum_e53;
  svk_burst_magnitude_t unused_magnitude;

  svk_burst_arctangent u_arctangent (
      .clk            (clk),
      .rst_n          (rst_n),
      .vector_valid_a0(stage_valid[E_VECTOR]),
      .vector_a0      (vector_e34),
      .angle_a19      (angle_sum_e53),
      .magnitude_a19  (unused_magnitude)
  );

  // ==========================================================================
  // E45 to E53: move to the symbol centre and remove theta0
  // ==========================================================================
  logic signed [BURST_OFFSET_WIDTH+CORRECTION_LOW:0] correction_low_e46;
  logic signed [BURST_OFFSET_WIDTH+UNWRAP_WIDTH-CORRECTION_LOW-1:0] correction_high_e46;
  logic [ANGLE_WIDTH-1:0] correction_e47;
  logic [ANGLE_WIDTH-1:0] correction_e51;
  logic [ANGLE_WIDTH-1:0] theta0;

  always_ff @(posedge clk) begin
    if (stage_valid[E_GAIN]) begin
      correction_low_e46  <= delta_e45 * $signed({1'b0, unwrap_e43[CORRECTION_LOW-1:0]});
      correction_high_e46 <= delta_e45 * $signed(unwrap_e43[UNWRAP_WIDTH-1:CORRECTION_LOW]);
    end
    if (stage_valid[E_GAIN+1]) begin
      correction_e47 <= ANGLE_WIDTH'(((BURST_OFFSET_WIDTH + UNWRAP_WIDTH)'(correction_high_e46)
                      <<< CORRECTION_LOW) + (BURST_OFFSET_WIDTH + UNWRAP_WIDTH)'(correction_low_e46)
                      >>> 21);
    end
    if (stage_valid[E_GAIN+5]) begin
      correction_e51 <= correction_e47;
    end
  end

  always_comb begin
    unique case (modulation_e53)
      MOD_BPSK: theta0 = '0;
      MOD_8PSK: theta0 = ANGLE_WIDTH'(1 << 16);
      default:  theta0 = ANGLE_WIDTH'(1 << 17);
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage_valid[E_PHASE-1]) begin
      phase_e54 <= {ANGLE_WIDTH'(angle_sum_e53) - theta0 - correction_e51, 12'd0};
    end
  end

  // ==========================================================================
  // E29 to E31: N64 = max(0, E - floor(M0 LAMBDA / 2^(g + 16)))
  // ==========================================================================
  logic [  MAGNITUDE_WIDTH+LAMBDA_HALF-1:0] lambda_low_e30;
  logic [  MAGNITUDE_WIDTH+LAMBDA_HALF-1:0] lambda_high_e30;
  logic [                   ENERGY_WIDTH:0] signal_e31;
  logic [                 ENERGY_WIDTH-1:0] noise64_e32;
  logic [MAGNITUDE_WIDTH+2*LAMBDA_HALF-1:0] lambda_product;

  assign lambda_product = ((MAGNITUDE_WIDTH + 2 * LAMBDA_HALF)'(lambda_high_e30) << LAMBDA_HALF)
                        + (MAGNITUDE_WIDTH + 2 * LAMBDA_HALF)'(lambda_low_e30);

  always_ff @(posedge clk) begin
    if (stage_valid[E_LAG_ANGLES]) begin
      lambda_low_e30  <= (MAGNITUDE_WIDTH + LAMBDA_HALF)'(magnitude_centre_e29)
                       * (MAGNITUDE_WIDTH + LAMBDA_HALF)'(LAMBDA[LAMBDA_HALF-1:0]);
      lambda_high_e30 <= (MAGNITUDE_WIDTH + LAMBDA_HALF)'(magnitude_centre_e29)
                       * (MAGNITUDE_WIDTH + LAMBDA_HALF)'(LAMBDA[2*LAMBDA_HALF-1:LAMBDA_HALF]);
    end
    if (stage_valid[E_LAG_ANGLES+1]) begin
      signal_e31 <= (ENERGY_WIDTH + 1)'(lambda_product >> (6'(group_shift_e30) + 6'd16));
    end
    if (stage_valid[E_LAG_ANGLES+2]) begin
      noise64_e32 <= ((ENERGY_WIDTH + 1)'(energy_e29) > signal_e31)
                   ? ENERGY_WIDTH'((ENERGY_WIDTH + 1)'(energy_e29) - signal_e31) : '0;
    end
  end

  // ==========================================================================
  // E32 to E41: q = isqrt(N64) and A_ref Psi q
  // ==========================================================================
  logic [   ROOT_WIDTH-1:0] noise_root_e40;
  logic [             30:0] reference_psi_e40;
  logic [             46:0] psi_high_e41;
  logic [             46:0] psi_low_e41;
  logic [NOISE_PRODUCT-1:0] noise_product_e42;
  logic [NOISE_PRODUCT-1:0] noise_product_e46;
  logic [             16:0] psi;
  logic [             16:0] gamma;

  svk_burst_sqrt u_noise_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .value_valid_s0(stage_valid[E_NOISE_ROOT]),
      .value_s0      (32'(noise64_e32)),
      .root_s8       (noise_root_e40)
  );

  assign psi = (modulation_e39 == MOD_BPSK || modulation_e39 == MOD_8PSK) ? PSI_BPSK : PSI_QPSK;
  assign gamma = (modulation_e48 == MOD_BPSK || modulation_e48 == MOD_8PSK)
               ? GAMMA_BPSK : GAMMA_QPSK;

  always_ff @(posedge clk) begin
    if (stage_valid[E_NOISE_ROOT+7]) begin
      reference_psi_e40 <= 31'(reference_e39) * 31'(psi);
    end
    if (stage_valid[E_NOISE_ROOT+8]) begin
      psi_high_e41 <= 47'(reference_psi_e40[30:16]) * 47'(noise_root_e40);
      psi_low_e41  <= 47'(reference_psi_e40[15:0]) * 47'(noise_root_e40);
    end
    if (stage_valid[E_NOISE_ROOT+9]) begin
      noise_product_e42 <= NOISE_PRODUCT'((psi_high_e41 << 16) + psi_low_e41);
    end
  end

  svk_burst_hold #(
      .WIDTH(NOISE_PRODUCT),
      .FIRST(E_GAIN),
      .HOPS (1)
  ) u_hold_noise (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (noise_product_e42),
      .value_out  (noise_product_e46)
  );

  // ==========================================================================
  // E45 to E48: reciprocal of r_pk, A_ref Gamma beside it
  // ==========================================================================
  logic [RECIP_WIDTH-1:0] recip_e49;
  logic [            3:0] recip_shift_e49;
  logic [           30:0] reference_gamma_e49;

  // r_pk is zero only for an all-zero group, whose reciprocal is taken of 1
  svk_carrier_reciprocal u_reciprocal (
      .clk        (clk),
      .step_r0    ((peak_e45 == '0) ? 16'd1 : peak_e45),
      .mantissa_r4(recip_e49),
      .shift_r4   (recip_shift_e49)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[E_SCALE-1]) begin
      reference_gamma_e49 <= 31'(reference_e48) * 31'(gamma);
    end
  end

  // ==========================================================================
  // E49 to E52: G and N_pre
  // ==========================================================================
  logic [GAIN_PRODUCT-1:0]       gain_high_e50;
  logic [GAIN_PRODUCT-1:0]       gain_low_e50;
  logic [             2:0][32:0] noise_part_e50;
  logic [             5:0]       gain_shift_e50;
  logic [             5:0]       noise_shift_e50;
  logic [GAIN_PRODUCT-1:0]       gain_product_e51;
  logic [NOISE_SCALED-1:0]       noise_scaled_e51;
  logic [             5:0]       gain_shift_e51;
  logic [             5:0]       noise_shift_e51;
  logic [GAIN_PRODUCT-1:0]       gain_raw_e52;
  logic [NOISE_SCALED-1:0]       noise_raw_e52;

  always_ff @(posedge clk) begin
    if (stage_valid[E_SCALE]) begin
      gain_high_e50     <= GAIN_PRODUCT'(reference_gamma_e49[30:16]) * GAIN_PRODUCT'(recip_e49);
      gain_low_e50      <= GAIN_PRODUCT'(reference_gamma_e49[15:0]) * GAIN_PRODUCT'(recip_e49);
      noise_part_e50[0] <= 33'(noise_product_e46[15:0]) * 33'(recip_e49);
      noise_part_e50[1] <= 33'(noise_product_e46[31:16]) * 33'(recip_e49);
      noise_part_e50[2] <= 33'(noise_product_e46[NOISE_PRODUCT-1:32]) * 33'(recip_e49);
      gain_shift_e50    <= 6'd27 - 6'(recip_shift_e49) - 6'(half_shift_e46);
      noise_shift_e50   <= 6'd46 - 6'(recip_shift_e49) - 6'(half_shift_e46);
    end
    if (stage_valid[E_SCALE+1]) begin
      gain_product_e51 <= (gain_high_e50 << 16) + gain_low_e50;
      noise_scaled_e51 <= (NOISE_SCALED'(noise_part_e50[2]) << 32)
                        + (NOISE_SCALED'(noise_part_e50[1]) << 16)
                        + NOISE_SCALED'(noise_part_e50[0]);
      gain_shift_e51 <= gain_shift_e50;
      noise_shift_e51 <= noise_shift_e50;
    end
    if (stage_valid[E_SCALE+2]) begin
      gain_raw_e52  <= gain_product_e51 >> gain_shift_e51;
      noise_raw_e52 <= noise_scaled_e51 >> noise_shift_e51;
    end
    if (stage_valid[E_SCALE+3]) begin
      gain_e53  <= (gain_raw_e52 >= GAIN_PRODUCT'(1 << BURST_GAIN_WIDTH))
                 ? '1 : BURST_GAIN_WIDTH'(gain_raw_e52);
      noise_e53 <= (noise_raw_e52 >= NOISE_SCALED'(1 << BURST_NOISE_WIDTH))
                 ? '1 : BURST_NOISE_WIDTH'(noise_raw_e52);
    end
  end

endmodule

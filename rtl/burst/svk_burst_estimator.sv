// ============================================================================
// svk_burst_estimator.sv : burst estimator pipeline
// ============================================================================

module svk_burst_estimator
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  svk_carrier_config_t       [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t        [NUM_CARRIERS-1:0] regs_state,
    input  logic                                         detection_valid,
    input  svk_burst_detection_t                         detection,
    output logic                                         window_read_enable,
    output svk_burst_window_address_t                    window_read_address,
    input  svk_burst_window_t                            window_read_data,
    output logic                                         burst_timing_valid,
    output svk_burst_handoff_item_t                      burst_timing_item,
    output logic                                         burst_regs_status_valid,
    output svk_burst_status_t                            burst_regs_status,
    output logic                      [NUM_CARRIERS-1:0] estimator_busy
);

  function automatic logic [SHIFT_BITS-1:0] rail_room(input logic signed [CORR_WIDTH-1:0] rail);
    logic signed [ARCTAN_INPUT-1:0] wide;
    logic        [  SHIFT_BITS-1:0] room;
    wide = ARCTAN_INPUT'(rail);
    room = '0;
    for (int g = 1; g < ARCTAN_INPUT; g++) begin
      if ((wide <<< g) >>> g == wide) begin
        room = SHIFT_BITS'(g);
      end
    end
    return room;
  endfunction

  // Largest shift that keeps every rail in 21 bits; an all-zero vector gets 0
  function automatic logic [SHIFT_BITS-1:0] group_room(input svk_burst_corr_t [2:0] vectors,
                                                       input int unsigned count);
    logic [SHIFT_BITS-1:0] room;
    logic                  zero;
    room = SHIFT_BITS'(ARCTAN_INPUT - 1);
    zero = 1'b1;
    for (int v = 0; v < 3; v++) begin
      if (v < count) begin
        zero = zero && vectors[v].i == '0 && vectors[v].q == '0;
        if (rail_room(vectors[v].i) < room) room = rail_room(vectors[v].i);
        if (rail_room(vectors[v].q) < room) room = rail_room(vectors[v].q);
      end
    end
    return zero ? '0 : room;
  endfunction

  function automatic svk_burst_vector_t shifted(input svk_burst_corr_t vector,
                                                input logic [SHIFT_BITS-1:0] shift);
    svk_burst_vector_t result;
    result.i = ARCTAN_INPUT'(vector.i) <<< shift;
    result.q = ARCTAN_INPUT'(vector.q) <<< shift;
    return result;
  endfunction

  // ==========================================================================
  // Stage tokens and the context of each detection
  // ==========================================================================
  logic [LATENCY:0] stage_valid;
  svk_burst_context_t context_hop[CONTEXT_HOPS];
  svk_burst_context_t context_e0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[LATENCY:1] <= '0;
    end else begin
      stage_valid[LATENCY:1] <= stage_valid[LATENCY-1:0];
    end
  end

  assign stage_valid[0]           = detection_valid;

  assign context_e0.tag           = detection.tag;
  assign context_e0.on_time       = detection.on_time;
  assign context_e0.count         = detection.count;
  assign context_e0.modulation    = regs_config[detection.tag.carrier].modulation;
  assign context_e0.agc_reference = regs_config[detection.tag.carrier].agc_reference;

  // Hop h is loaded at E(4 h) and read from E(4 h + 1) to E(4 h + 4)
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      context_hop[0] <= context_e0;
    end
    for (int h = 1; h < CONTEXT_HOPS; h++) begin
      if (stage_valid[HOLD_CLOCKS*h]) begin
        context_hop[h] <= context_hop[h-1];
      end
    end
  end

  // ==========================================================================
  // Centre window
  // ==========================================================================
  svk_burst_corr_t                     lag8_e8;
  svk_burst_corr_t                     lag32_e8;
  svk_burst_block_t [      BLOCKS-1:0] blocks_e8;
  logic             [ENERGY_WIDTH-1:0] energy_e8;
  svk_burst_corr_t  [             2:0] group_e8;

  svk_burst_centre u_centre (
      .clk                (clk),
      .stage_valid        (stage_valid),
      .carrier_e0         (detection.tag.carrier),
      .on_time_e0         (detection.on_time),
      .newest_slot_e0     (detection.newest_slot),
      .group_e0           ({detection.after, detection.centre, detection.prior}),
      .window_read_enable (window_read_enable),
      .window_read_address(window_read_address),
      .window_read_data   (window_read_data),
      .lag8_e8            (lag8_e8),
      .lag32_e8           (lag32_e8),
      .blocks_e8          (blocks_e8),
      .energy_e8          (energy_e8),
      .group_e8           (group_e8)
  );

  // ==========================================================================
  // E8: shift search
  // ==========================================================================
  logic              [SHIFT_BITS-1:0] group_shift;
  logic              [SHIFT_BITS-1:0] group_shift_e9;
  svk_burst_vector_t [           2:0] group_vector_e9;
  svk_burst_vector_t                  lag8_vector_e9;
  svk_burst_vector_t                  lag32_vector_e9;

  assign group_shift = group_room(group_e8, 3) & ~SHIFT_BITS'(1);

  always_ff @(posedge clk) begin
    if (stage_valid[E_CENTRE]) begin
      group_shift_e9 <= group_shift;
      for (int v = 0; v < 3; v++) begin
        group_vector_e9[v] <= shifted(group_e8[v], group_shift);
      end
      lag8_vector_e9  <= shifted(lag8_e8, group_room({3{lag8_e8}}, 1));
      lag32_vector_e9 <= shifted(lag32_e8, group_room({3{lag32_e8}}, 1));
    end
  end

  // ==========================================================================
  // E9 to E28: group on three pipelines, then C_8 and C_32
  // ==========================================================================
  svk_burst_vector_t    [2:0] arctan_vector;
  logic                 [2:0] arctan_valid;
  svk_burst_angle_t     [2:0] arctan_angle;
  svk_burst_magnitude_t [2:0] arctan_magnitude;

  assign arctan_valid[0]  = stage_valid[E_GROUP] || stage_valid[E_LAG];
  assign arctan_valid[1]  = stage_valid[E_GROUP] || stage_valid[E_LAG];
  assign arctan_valid[2]  = stage_valid[E_GROUP];
  assign arctan_vector[0] = stage_valid[E_GROUP] ? group_vector_e9[0] : lag8_vector_e9;
  assign arctan_vector[1] = stage_valid[E_GROUP] ? group_vector_e9[2] : lag32_vector_e9;
  assign arctan_vector[2] = group_vector_e9[1];

  for (genvar p = 0; p < 3; p++) begin : g_arctangent
    svk_burst_arctangent u_arctangent (
        .clk            (clk),
        .rst_n          (rst_n),
        .vector_valid_a0(arctan_valid[p]),
        .vector_a0      (arctan_vector[p]),
        .angle_a19      (arctan_angle[p]),
        .magnitude_a19  (arctan_magnitude[p])
    );
  end

  // Pipelines 0 and 1 move on to C_8 and C_32 one clock later, so the
  // magnitudes of the group are taken in E28.
  svk_burst_magnitude_t [2:0] magnitude_e29;
  svk_burst_angle_t           angle_centre_e29;

  always_ff @(posedge clk) begin
    if (stage_valid[E_GROUP_ANGLES]) begin
      magnitude_e29    <= {arctan_magnitude[1], arctan_magnitude[2], arctan_magnitude[0]};
      angle_centre_e29 <= arctan_angle[2];
    end
  end

  // ==========================================================================
  // Timing, frequency, phase, gain and noise
  // ==========================================================================
  logic signed [BURST_OFFSET_WIDTH-1:0] delta_e45;
  logic        [        ROOT_WIDTH-1:0] peak_e45;
  logic        [   BURST_TAU_WIDTH-1:0] tau0_e45;
  logic        [       PHASE_WIDTH-1:0] frequency_e30;
  logic        [       PHASE_WIDTH-1:0] phase_e54;
  logic        [  BURST_GAIN_WIDTH-1:0] gain_e53;
  logic        [ BURST_NOISE_WIDTH-1:0] noise_e53;

  svk_burst_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .stage_valid  (stage_valid),
      .magnitude_e29(magnitude_e29),
      .count_e44    (context_hop[10].count),
      .delta_e45    (delta_e45),
      .peak_e45     (peak_e45),
      .tau0_e45     (tau0_e45)
  );

  svk_burst_gain u_gain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stage_valid         (stage_valid),
      .blocks_e8           (blocks_e8),
      .energy_e8           (energy_e8),
      .group_shift_e9      (group_shift_e9),
      .angle_centre_e29    (angle_centre_e29),
      .magnitude_centre_e29(magnitude_e29[1]),
      .angle_lag8_e29      (arctan_angle[0]),
      .angle_lag32_e29     (arctan_angle[1]),
      .delta_e45           (delta_e45),
      .peak_e45            (peak_e45),
      .modulation_e39      (context_hop[9].modulation),
      .reference_e39       (context_hop[9].agc_reference),
      .modulation_e48      (context_hop[11].modulation),
      .reference_e48       (context_hop[11].agc_reference),
      .modulation_e53      (context_hop[13].modulation),
      .frequency_e30       (frequency_e30),
      .phase_e54           (phase_e54),
      .gain_e53            (gain_e53),
      .noise_e53           (noise_e53)
  );

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  svk_burst_handoff #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_handoff (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stage_valid            (stage_valid),
      .regs_state             (regs_state),
      .carrier_e0             (detection.tag.carrier),
      .power_e0               (detection.power),
      .pair_power_e0          (detection.pair_power),
      .tag_e56                (context_hop[13].tag),
      .on_time_e56            (context_hop[13].on_time),
      .carrier_e57            (context_hop[14].tag.carrier),
      .frequency_e30          (frequency_e30),
      .delta_e45              (delta_e45),
      .tau0_e45               (tau0_e45),
      .gain_e53               (gain_e53),
      .noise_e53              (noise_e53),
      .phase_e54              (phase_e54),
      .burst_timing_valid     (burst_timing_valid),
      .burst_timing_item      (burst_timing_item),
      .burst_regs_status_valid(burst_regs_status_valid),
      .burst_regs_status      (burst_regs_status),
      .estimator_busy         (estimator_busy)
  );

endmodule

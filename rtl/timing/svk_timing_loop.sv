// ============================================================================
// svk_timing_loop.sv : proportional-integral loop filters with integrators
// ============================================================================

module svk_timing_loop
  import svk_pkg::*;
  import svk_timing_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned STAGES       = 3 * PI_PATHS
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The loop reads the gains, the step and the modulation of the set
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic [NUM_CARRIERS-1:0] regs_restart,
    input logic detect_valid,
    input svk_tag_t detect_tag,
    input logic detect_gains,
    input timing_error_t detect_error,
    input logic squash_valid,
    input svk_carrier_t squash_carrier,
    input logic clear_valid,
    input logic [INDEX_BITS-1:0] clear_carrier,
    input logic [NUM_CARRIERS-1:0] carrier_timing_lock,
    input logic carrier_timing_error_valid,
    input svk_timing_error_item_t carrier_timing_error_item,
    output logic [PI_PATHS-1:0] fill_request,
    output logic [PI_PATHS-1:0][INDEX_BITS-1:0] fill_carrier,
    output logic [PI_PATHS-1:0][TIMING_STEP_WIDTH-1:0] fill_step,
    output logic [STAGES-1:0] stage_valid,
    output svk_tag_t [STAGES-1:0] stage_tag
);

  localparam int unsigned STEP_BITS = TIMING_STEP_WIDTH;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic signed [INTEGRATOR_BITS-1:0] integrator_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // P1: path 0 from the detector, path 1 from carrier recovery
  // ==========================================================================
  integrator_t   [             NUM_CARRIERS-1:0] integrator_q;
  logic          [                 PI_PATHS-1:0] pi_valid_p1;
  svk_tag_t      [                 PI_PATHS-1:0] pi_tag_p1;
  timing_error_t [                 PI_PATHS-1:0] pi_error_p1;
  logic          [                 PI_PATHS-1:0] pi_closed_p1;
  logic          [                 PI_PATHS-1:0] pi_gains_p1;
  logic          [                 PI_PATHS-1:0] pi_kept_p1;
  logic          [                 PI_PATHS-1:0] pi_kept_p2;
  logic          [                 PI_PATHS-1:0] pi_valid_p2;
  svk_tag_t      [                 PI_PATHS-1:0] pi_tag_p2;
  logic          [                 PI_PATHS-1:0] pi_closed_p2;
  logic signed   [TIMING_ERR_WIDTH+GAIN_WIDTH:0] pi_proportional_p2  [PI_PATHS];
  logic signed   [TIMING_ERR_WIDTH+GAIN_WIDTH:0] pi_integral_p2      [PI_PATHS];
  logic          [                 PI_PATHS-1:0] pi_valid_p3;
  svk_tag_t      [                 PI_PATHS-1:0] pi_tag_p3;
  logic signed   [                STEP_BITS+1:0] pi_proportional_p3  [PI_PATHS];
  integrator_t   [                 PI_PATHS-1:0] pi_integrator_p3;
  logic          [                 PI_PATHS-1:0] integrator_write_p2;
  integrator_t   [                 PI_PATHS-1:0] integrator_next_p2;
  index_t                                        external_carrier;
  logic                                          external_ok;

  // Errors from carrier recovery are taken for current OQPSK carriers only
  assign external_carrier = carrier_index(carrier_timing_error_item.tag.carrier);
  assign external_ok = carrier_timing_error_valid && !epoch_stale(
      carrier_timing_error_item.tag.epoch, regs_state[external_carrier]
  ) && (regs_config[external_carrier].modulation == MOD_OQPSK);

  // A return to waiting drops the internal errors of its carrier in flight
  always_comb begin
    for (int path = 0; path < PI_PATHS; path++) begin
      pi_kept_p1[path] = pi_valid_p1[path] &&
                         !(squash_valid && (pi_tag_p1[path].carrier == squash_carrier));
      pi_kept_p2[path] = pi_valid_p2[path] &&
                         !(squash_valid && (pi_tag_p2[path].carrier == squash_carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_valid_p1 <= '0;
      pi_valid_p2 <= '0;
      pi_valid_p3 <= '0;
    end else begin
      pi_valid_p1 <= {external_ok, detect_valid};
      pi_valid_p2 <= pi_kept_p1;
      pi_valid_p3 <= pi_kept_p2;
    end
  end

  always_ff @(posedge clk) begin
    pi_tag_p1[PATH_INTERNAL]    <= detect_tag;
    pi_error_p1[PATH_INTERNAL]  <= detect_error;
    pi_closed_p1[PATH_INTERNAL] <= 1'b1;
    pi_gains_p1[PATH_INTERNAL]  <= detect_gains;
    pi_tag_p1[PATH_EXTERNAL]    <= carrier_timing_error_item.tag;
    pi_error_p1[PATH_EXTERNAL]  <= carrier_timing_error_item.error;
    pi_closed_p1[PATH_EXTERNAL] <= carrier_timing_lock[external_carrier];
    pi_gains_p1[PATH_EXTERNAL]  <= 1'b0;
  end

  for (genvar path = 0; path < PI_PATHS; path++) begin : g_path
    logic        [   GAIN_WIDTH-1:0] kp_p1;
    logic        [   GAIN_WIDTH-1:0] ki_p1;
    step_t                           step_nominal_p3;
    logic signed [INTEGRATOR_BITS:0] integrator_sum_p2;
    logic signed [    STEP_BITS+2:0] step_next_p3;
    index_t                          carrier_p2;

    assign kp_p1 = pi_gains_p1[path] ? regs_config[carrier_index(
        pi_tag_p1[path].carrier
    )].burst_timing_kp : regs_config[carrier_index(
        pi_tag_p1[path].carrier
    )].timing_kp;
    assign ki_p1 = pi_gains_p1[path] ? regs_config[carrier_index(
        pi_tag_p1[path].carrier
    )].burst_timing_ki : regs_config[carrier_index(
        pi_tag_p1[path].carrier
    )].timing_ki;
    assign step_nominal_p3 = regs_config[fill_carrier[path]].timing_step;
    assign carrier_p2 = carrier_index(pi_tag_p2[path].carrier);

    // P1: gain products
    always_ff @(posedge clk) begin
      pi_tag_p2[path]          <= pi_tag_p1[path];
      pi_closed_p2[path]       <= pi_closed_p1[path];
      pi_proportional_p2[path] <= $signed({1'b0, kp_p1}) * pi_error_p1[path];
      pi_integral_p2[path]     <= $signed({1'b0, ki_p1}) * pi_error_p1[path];
    end

    // P2: integrator, saturating
    assign integrator_sum_p2 = (INTEGRATOR_BITS + 1)'(integrator_q[carrier_p2]) +
                               (INTEGRATOR_BITS + 1)'(pi_integral_p2[path]);
    // Open loop holds the integrator, so the tracked symbol rate survives a
    // short carrier lock loss and a half-symbol timing move is never started.
    always_comb begin
      if (!pi_closed_p2[path]) begin
        integrator_next_p2[path] = integrator_q[carrier_p2];
      end else if (integrator_sum_p2 > (INTEGRATOR_BITS + 1)'(33'sh0_7fff_ffff)) begin
        integrator_next_p2[path] = 32'sh7fff_ffff;
      end else if (integrator_sum_p2 < -(INTEGRATOR_BITS + 1)'(33'sh0_8000_0000)) begin
        integrator_next_p2[path] = 32'sh8000_0000;
      end else begin
        integrator_next_p2[path] = integrator_sum_p2[INTEGRATOR_BITS-1:0];
      end
    end
    assign integrator_write_p2[path] = pi_kept_p2[path] && !epoch_stale(
        pi_tag_p2[path].epoch, regs_state[carrier_p2]
    );

    always_ff @(posedge clk) begin
      pi_tag_p3[path] <= pi_tag_p2[path];
      pi_integrator_p3[path] <= integrator_next_p2[path];
      pi_proportional_p3[path] <= pi_closed_p2[path] ? (STEP_BITS + 2)'(pi_proportional_p2[path] >>> 8) : '0;
    end

    // P3: step, clamped to the U1.23 range
    assign step_next_p3 = $signed(
        {3'b000, step_nominal_p3}
    ) - (STEP_BITS + 3)'(pi_proportional_p3[path]) -
        (STEP_BITS + 3)'(pi_integrator_p3[path] >>> 12);
    assign fill_carrier[path] = carrier_index(pi_tag_p3[path].carrier);
    assign fill_request[path] = pi_valid_p3[path] && !epoch_stale(
        pi_tag_p3[path].epoch, regs_state[fill_carrier[path]]
    );
    always_comb begin
      if (step_next_p3 < (STEP_BITS + 3)'(1)) begin
        fill_step[path] = step_t'(1);
      end else if (step_next_p3 > $signed((STEP_BITS + 3)'({STEP_BITS{1'b1}}))) begin
        fill_step[path] = '1;
      end else begin
        fill_step[path] = step_next_p3[STEP_BITS-1:0];
      end
    end

    assign stage_valid[3*path+0] = pi_valid_p1[path];
    assign stage_valid[3*path+1] = pi_valid_p2[path];
    assign stage_valid[3*path+2] = pi_valid_p3[path];
    assign stage_tag[3*path+0]   = pi_tag_p1[path];
    assign stage_tag[3*path+1]   = pi_tag_p2[path];
    assign stage_tag[3*path+2]   = pi_tag_p3[path];
  end

  // ==========================================================================
  // Integrators
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
    end else begin
      for (int path = 0; path < PI_PATHS; path++) begin
        if (integrator_write_p2[path]) begin
          integrator_q[carrier_index(pi_tag_p2[path].carrier)] <= integrator_next_p2[path];
        end
      end
      if (clear_valid) begin
        integrator_q[clear_carrier] <= '0;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          integrator_q[carrier] <= '0;
        end
      end
    end
  end

endmodule

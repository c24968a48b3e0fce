// ============================================================================
// svk_regs_mode_check.sv : 8PSK start checks of the shadow set
// ============================================================================

module svk_regs_mode_check
  import svk_pkg::*;
  import svk_regs_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                check_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the two checks are read
    input  svk_carrier_config_t check_set,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                mode_pass
);

  // Both sides are scaled by 24, so every rate term is an integer
  localparam int unsigned TIMER_BITS = 16;
  localparam int unsigned FLIP_BITS = 18;
  localparam int unsigned RESOLVER_BITS = 21;
  localparam int unsigned SIDE_BITS = 34;

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic                            operand_valid_q;
  logic                            operand_8psk_q;
  logic                            operand_frames_q;
  logic           [TIMER_BITS-1:0] operand_timer_q;
  logic           [TIMER_BITS-1:0] operand_map_timeout_q;
  logic           [           3:0] operand_hits_q;
  logic           [           3:0] operand_window_q;
  svk_code_rate_e                  operand_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= check_start;
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      operand_8psk_q        <= (check_set.modulation == MOD_8PSK);
      operand_frames_q      <= (check_set.acq_frames >= ACQ_FRAMES_MIN_8PSK);
      operand_timer_q       <= check_set.carrier_lock_timeout;
      operand_map_timeout_q <= check_set.framer_map_timeout;
      operand_hits_q        <= check_set.framer_hits;
      operand_window_q      <= check_set.resolver_window_log2;
      operand_rate_q        <= check_set.code_rate;
    end
  end

  // ==========================================================================
  // Rate terms
  // ==========================================================================
  logic [              4:0] rate_bits;
  logic [              7:0] rate_period_bits;
  logic [             13:0] rate_timer_scale;
  logic [              1:0] rate_flips;
  logic [    FLIP_BITS-1:0] flip_periods;
  logic [              3:0] hits_used;
  logic [    FLIP_BITS-1:0] map_timeout_wide;
  logic [RESOLVER_BITS-1:0] resolver_bits;

  // 24 R, 24 R L, 768 x 24 R and the flips G - 1 of each rate
  always_comb begin
    unique case (operand_rate_q)
      RATE_1_2: begin
        rate_bits        = 5'd12;
        rate_period_bits = 8'd24;
        rate_timer_scale = 14'd9216;
        rate_flips       = 2'd0;
      end
      RATE_2_3: begin
        rate_bits        = 5'd16;
        rate_period_bits = 8'd48;
        rate_timer_scale = 14'd12288;
        rate_flips       = 2'd1;
      end
      RATE_3_4: begin
        rate_bits        = 5'd18;
        rate_period_bits = 8'd72;
        rate_timer_scale = 14'd13824;
        rate_flips       = 2'd0;
      end
      RATE_5_6: begin
        rate_bits        = 5'd20;
        rate_period_bits = 8'd120;
        rate_timer_scale = 14'd15360;
        rate_flips       = 2'd1;
      end
      default: begin
        rate_bits        = 5'd21;
        rate_period_bits = 8'd168;
        rate_timer_scale = 14'd16128;
        rate_flips       = 2'd3;
      end
    endcase
  end

  assign hits_used = (operand_hits_q == 4'd0) ? 4'd1 : operand_hits_q;

  assign map_timeout_wide = FLIP_BITS'(operand_map_timeout_q);
  assign resolver_bits    = (RESOLVER_BITS'(rate_bits) << (5'(operand_window_q) + 5'd1)) +
                            RESOLVER_BITS'(rate_period_bits);

  always_comb begin
    unique case (rate_flips)
      2'd0:    flip_periods = '0;
      2'd1:    flip_periods = map_timeout_wide;
      default: flip_periods = (map_timeout_wide << 1) + map_timeout_wide;
    endcase
  end

  // ==========================================================================
  // Stage 1: timer side, resolver term, framer periods
  // ==========================================================================
  logic                     stage1_valid_q;
  logic                     stage1_8psk_q;
  logic                     stage1_frames_q;
  logic                     stage1_disabled_q;
  logic [    SIDE_BITS-1:0] stage1_timer_q;
  logic [RESOLVER_BITS-1:0] stage1_resolver_q;
  logic [    FLIP_BITS-1:0] stage1_periods_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      stage1_8psk_q     <= operand_8psk_q;
      stage1_frames_q   <= operand_frames_q;
      stage1_disabled_q <= (operand_timer_q == '0);
      stage1_timer_q    <= SIDE_BITS'(operand_timer_q) * SIDE_BITS'(rate_timer_scale);
      stage1_resolver_q <= resolver_bits;
      stage1_periods_q  <= flip_periods + FLIP_BITS'(hits_used) + FLIP_BITS'(1);
    end
  end

  // ==========================================================================
  // Stage 2: bound F, 24 x 1,632 = 39,168 = 2^15 + 2^12 + 2^11 + 2^8 bits a period
  // ==========================================================================
  logic                 stage2_valid_q;
  logic                 stage2_8psk_q;
  logic                 stage2_frames_q;
  logic                 stage2_disabled_q;
  logic [SIDE_BITS-1:0] stage2_timer_q;
  logic [SIDE_BITS-1:0] stage2_bound_q;
  logic [SIDE_BITS-1:0] period_bits;

  assign period_bits = (SIDE_BITS'(stage1_periods_q) << 15) + (SIDE_BITS'(stage1_periods_q) << 12) +
                       (SIDE_BITS'(stage1_periods_q) << 11) + (SIDE_BITS'(stage1_periods_q) << 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_8psk_q     <= stage1_8psk_q;
      stage2_frames_q   <= stage1_frames_q;
      stage2_disabled_q <= stage1_disabled_q;
      stage2_timer_q    <= stage1_timer_q;
      stage2_bound_q    <= period_bits + SIDE_BITS'(stage1_resolver_q);
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================
  logic mode_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_pass_q <= 1'b0;
    end else if (stage2_valid_q) begin
      mode_pass_q <= !stage2_8psk_q ||
                     (stage2_frames_q && (stage2_disabled_q || (stage2_timer_q >= stage2_bound_q)));
    end
  end

  assign mode_pass = mode_pass_q;

endmodule

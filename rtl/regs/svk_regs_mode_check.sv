// ============================================================================
// svk_regs_mode_check.sv : modulation start checks of the shadow set
// ============================================================================

module svk_regs_mode_check
  import svk_pkg::*;
  import svk_regs_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                check_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the checks are read
    input  svk_carrier_config_t check_set,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                mode_pass
);

  // Both sides are scaled by 24, so every rate term is an integer
  localparam int unsigned TIMER_BITS = 16;
  localparam int unsigned SYMBOL_BITS = 7;
  localparam int unsigned FLIP_BITS = 18;
  localparam int unsigned RESOLVER_BITS = 21;
  localparam int unsigned SIDE_BITS = 34;

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic                             operand_valid_q;
  svk_modulation_e                  operand_modulation_q;
  logic                             operand_burst_q;
  logic                             operand_frames_q;
  logic                             operand_map_short_q;
  logic                             operand_hits_short_q;
  logic            [TIMER_BITS-1:0] operand_timer_q;
  logic            [TIMER_BITS-1:0] operand_map_timeout_q;
  logic            [           3:0] operand_hits_q;
  logic            [           3:0] operand_window_q;
  svk_code_rate_e                   operand_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= check_start;
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      operand_modulation_q  <= check_set.modulation;
      operand_burst_q       <= check_set.burst_mode;
      operand_frames_q      <= (check_set.acq_frames >= ACQ_FRAMES_MIN_8PSK);
      operand_map_short_q   <= (check_set.framer_map_timeout < MAP_TIMEOUT_MIN_TIE);
      operand_hits_short_q  <= (check_set.framer_hits < HITS_MIN_TIE);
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
  logic                     operand_8psk;
  logic                     operand_quadrature;
  logic [              4:0] rate_bits;
  logic [  SYMBOL_BITS-1:0] rate_bits_8psk;
  logic [              7:0] rate_period_bits;
  logic [              1:0] rate_flips_8psk;
  logic                     rate_tie_quadrature;
  logic [              1:0] rate_flips;
  logic                     rate_tie;
  logic                     rate_timed;
  logic [  SYMBOL_BITS-1:0] symbol_bits;
  logic [    FLIP_BITS-1:0] flip_periods;
  logic [              3:0] hits_used;
  logic [    FLIP_BITS-1:0] map_timeout_wide;
  logic [RESOLVER_BITS-1:0] resolver_bits;

  assign operand_8psk = (operand_modulation_q == MOD_8PSK);
  assign operand_quadrature = (operand_modulation_q == MOD_QPSK) ||
                              (operand_modulation_q == MOD_OQPSK);

  // 24 R, 3 x 24 R, 24 R L and the flips G - 1 of each rate
  always_comb begin
    unique case (operand_rate_q)
      RATE_1_2: begin
        rate_bits           = 5'd12;
        rate_bits_8psk      = 7'd36;
        rate_period_bits    = 8'd24;
        rate_flips_8psk     = 2'd0;
        rate_tie_quadrature = 1'b0;
      end
      RATE_2_3: begin
        rate_bits           = 5'd16;
        rate_bits_8psk      = 7'd48;
        rate_period_bits    = 8'd48;
        rate_flips_8psk     = 2'd1;
        rate_tie_quadrature = 1'b0;
      end
      RATE_3_4: begin
        rate_bits           = 5'd18;
        rate_bits_8psk      = 7'd54;
        rate_period_bits    = 8'd72;
        rate_flips_8psk     = 2'd0;
        rate_tie_quadrature = 1'b0;
      end
      RATE_5_6: begin
        rate_bits           = 5'd20;
        rate_bits_8psk      = 7'd60;
        rate_period_bits    = 8'd120;
        rate_flips_8psk     = 2'd1;
        rate_tie_quadrature = 1'b1;
      end
      default: begin
        rate_bits           = 5'd21;
        rate_bits_8psk      = 7'd63;
        rate_period_bits    = 8'd168;
        rate_flips_8psk     = 2'd3;
        rate_tie_quadrature = 1'b0;
      end
    endcase
  end

  // BPSK never flips, so it has no tie and no timer check
  always_comb begin
    unique case (operand_modulation_q)
      MOD_8PSK: begin
        rate_flips  = rate_flips_8psk;
        symbol_bits = rate_bits_8psk;
      end
      MOD_QPSK, MOD_OQPSK: begin
        rate_flips  = {1'b0, rate_tie_quadrature};
        symbol_bits = SYMBOL_BITS'(rate_bits) << 1;
      end
      default: begin
        rate_flips  = 2'd0;
        symbol_bits = SYMBOL_BITS'(rate_bits);
      end
    endcase
  end

  assign rate_tie = (rate_flips != 2'd0);
  assign rate_timed = operand_8psk || (operand_quadrature && rate_tie_quadrature);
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
  logic                     stage1_frames_q;
  logic                     stage1_burst_pass_q;
  logic                     stage1_timed_q;
  logic                     stage1_disabled_q;
  logic                     stage1_map_pass_q;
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

  // TIMEOUT x 24 b R with b bits a symbol, the factor 256 follows as a shift.
  // A burst carrier runs neither the FFT acquisition nor the lock timer, so
  // both of their checks pass for it.
  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      stage1_frames_q     <= !operand_8psk || operand_frames_q || operand_burst_q;
      stage1_burst_pass_q <= !(operand_burst_q && (operand_modulation_q == MOD_OQPSK));
      stage1_timed_q      <= rate_timed && !operand_burst_q;
      stage1_disabled_q   <= (operand_timer_q == '0);
      stage1_map_pass_q   <= !rate_tie || !(operand_map_short_q || operand_hits_short_q);
      stage1_timer_q      <= SIDE_BITS'(operand_timer_q) * SIDE_BITS'(symbol_bits);
      stage1_resolver_q   <= resolver_bits;
      stage1_periods_q    <= flip_periods + FLIP_BITS'(hits_used) + FLIP_BITS'(1);
    end
  end

  // ==========================================================================
  // Stage 2: bound F, 24 x 1,632 = 39,168 = 2^15 + 2^12 + 2^11 + 2^8 bits a period
  // ==========================================================================
  logic                 stage2_valid_q;
  logic                 stage2_frames_q;
  logic                 stage2_burst_pass_q;
  logic                 stage2_timed_q;
  logic                 stage2_disabled_q;
  logic                 stage2_map_pass_q;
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
      stage2_frames_q     <= stage1_frames_q;
      stage2_burst_pass_q <= stage1_burst_pass_q;
      stage2_timed_q      <= stage1_timed_q;
      stage2_disabled_q   <= stage1_disabled_q;
      stage2_map_pass_q   <= stage1_map_pass_q;
      stage2_timer_q      <= stage1_timer_q << 8;
      stage2_bound_q      <= period_bits + SIDE_BITS'(stage1_resolver_q);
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
      mode_pass_q <= stage2_frames_q && stage2_map_pass_q && stage2_burst_pass_q &&
                     (!stage2_timed_q || stage2_disabled_q || (stage2_timer_q >= stage2_bound_q));
    end
  end

  assign mode_pass = mode_pass_q;

endmodule

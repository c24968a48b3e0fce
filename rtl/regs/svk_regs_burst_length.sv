// ============================================================================
// svk_regs_burst_length.sv : burst payload length and fill count at START
// ============================================================================

module svk_regs_burst_length
  import svk_pkg::*;
  import svk_regs_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         check_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only packets, code rate and modulation are read
    input  svk_carrier_config_t                          check_set,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         length_valid,
    output logic                [BURST_SYMBOLS_BITS-1:0] length_symbols,
    output logic                [   BURST_FILL_BITS-1:0] length_fill
);

  localparam int unsigned LOW_BITS = 11;
  localparam int unsigned HIGH_BITS = BURST_RECIPROCAL_BITS - LOW_BITS;
  localparam int unsigned FIRST_PRODUCT_BITS = BURST_STEPS_BITS + BURST_RECIPROCAL_BITS;
  localparam int unsigned SECOND_PRODUCT_BITS = BURST_CODE_BITS + BURST_RECIPROCAL_BITS;

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic                                     operand_valid_q;
  logic            [BURST_PACKETS_BITS-1:0] operand_packets_q;
  svk_code_rate_e                           operand_rate_q;
  svk_modulation_e                          operand_modulation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= check_start;
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      operand_packets_q    <= check_set.burst_packets;
      operand_rate_q       <= check_set.code_rate;
      operand_modulation_q <= check_set.modulation;
    end
  end

  // ==========================================================================
  // Stage 1: code constants and the trellis steps 1632 N + 6
  // ==========================================================================
  logic [                      2:0] period_steps;
  logic [                      3:0] period_bits;
  logic [BURST_RECIPROCAL_BITS-1:0] period_reciprocal;
  logic [                      1:0] symbol_bits;
  logic [BURST_RECIPROCAL_BITS-1:0] symbol_reciprocal;
  logic [     BURST_STEPS_BITS-1:0] packet_steps;

  // P, L and V(P) of each code rate
  always_comb begin
    unique case (operand_rate_q)
      RATE_1_2: begin
        period_steps      = 3'd1;
        period_bits       = 4'd2;
        period_reciprocal = BURST_RECIPROCAL_1;
      end
      RATE_2_3: begin
        period_steps      = 3'd2;
        period_bits       = 4'd3;
        period_reciprocal = BURST_RECIPROCAL_2;
      end
      RATE_3_4: begin
        period_steps      = 3'd3;
        period_bits       = 4'd4;
        period_reciprocal = BURST_RECIPROCAL_3;
      end
      RATE_5_6: begin
        period_steps      = 3'd5;
        period_bits       = 4'd6;
        period_reciprocal = BURST_RECIPROCAL_5;
      end
      default: begin
        period_steps      = 3'd7;
        period_bits       = 4'd8;
        period_reciprocal = BURST_RECIPROCAL_7;
      end
    endcase
  end

  // m and V(m) of each modulation
  always_comb begin
    unique case (operand_modulation_q)
      MOD_BPSK: begin
        symbol_bits       = 2'd1;
        symbol_reciprocal = BURST_RECIPROCAL_1;
      end
      MOD_8PSK: begin
        symbol_bits       = 2'd3;
        symbol_reciprocal = BURST_RECIPROCAL_3;
      end
      default: begin
        symbol_bits       = 2'd2;
        symbol_reciprocal = BURST_RECIPROCAL_2;
      end
    endcase
  end

  // 1632 = 2^10 + 2^9 + 2^6 + 2^5
  assign packet_steps = (BURST_STEPS_BITS'(operand_packets_q) << 10) +
                        (BURST_STEPS_BITS'(operand_packets_q) << 9) +
                        (BURST_STEPS_BITS'(operand_packets_q) << 6) +
                        (BURST_STEPS_BITS'(operand_packets_q) << 5) + BURST_STEPS_BITS'(6);

  logic                             stage1_valid_q;
  logic [     BURST_STEPS_BITS-1:0] stage1_dividend_q;
  logic [BURST_RECIPROCAL_BITS-1:0] stage1_reciprocal_q;
  logic [                      3:0] stage1_period_bits_q;
  logic [                      1:0] stage1_symbol_bits_q;
  logic [BURST_RECIPROCAL_BITS-1:0] stage1_symbol_reciprocal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      stage1_dividend_q <= packet_steps + BURST_STEPS_BITS'(period_steps) - BURST_STEPS_BITS'(1);
      stage1_reciprocal_q <= period_reciprocal;
      stage1_period_bits_q <= period_bits;
      stage1_symbol_bits_q <= symbol_bits;
      stage1_symbol_reciprocal_q <= symbol_reciprocal;
    end
  end

  // ==========================================================================
  // Stage 2: partial products of (x + P - 1) V(P)
  // ==========================================================================
  logic                                  stage2_valid_q;
  logic [ BURST_STEPS_BITS+LOW_BITS-1:0] stage2_low_q;
  logic [BURST_STEPS_BITS+HIGH_BITS-1:0] stage2_high_q;
  logic [                           3:0] stage2_period_bits_q;
  logic [                           1:0] stage2_symbol_bits_q;
  logic [     BURST_RECIPROCAL_BITS-1:0] stage2_symbol_reciprocal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_low_q <= stage1_dividend_q * stage1_reciprocal_q[LOW_BITS-1:0];
      stage2_high_q <= stage1_dividend_q * stage1_reciprocal_q[BURST_RECIPROCAL_BITS-1:LOW_BITS];
      stage2_period_bits_q <= stage1_period_bits_q;
      stage2_symbol_bits_q <= stage1_symbol_bits_q;
      stage2_symbol_reciprocal_q <= stage1_symbol_reciprocal_q;
    end
  end

  // ==========================================================================
  // Stage 3: periods, code bits B = L x periods, and B + m - 1
  // ==========================================================================
  // Only the integer part of each product is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FIRST_PRODUCT_BITS-1:0] first_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   BURST_STEPS_BITS-1:0] periods;
  logic [   BURST_CODE_BITS-1:0] code_bits;

  assign first_product = FIRST_PRODUCT_BITS'(stage2_low_q) +
                         (FIRST_PRODUCT_BITS'(stage2_high_q) << LOW_BITS);
  assign periods = first_product[BURST_QUOTIENT_SHIFT+:BURST_STEPS_BITS];

  always_comb begin
    unique case (stage2_period_bits_q)
      4'd2:    code_bits = BURST_CODE_BITS'(periods) << 1;
      4'd3:    code_bits = (BURST_CODE_BITS'(periods) << 1) + BURST_CODE_BITS'(periods);
      4'd4:    code_bits = BURST_CODE_BITS'(periods) << 2;
      4'd6:    code_bits = (BURST_CODE_BITS'(periods) << 2) + (BURST_CODE_BITS'(periods) << 1);
      default: code_bits = BURST_CODE_BITS'(periods) << 3;
    endcase
  end

  logic                             stage3_valid_q;
  logic [      BURST_CODE_BITS-1:0] stage3_code_bits_q;
  logic [      BURST_CODE_BITS-1:0] stage3_dividend_q;
  logic [                      1:0] stage3_symbol_bits_q;
  logic [BURST_RECIPROCAL_BITS-1:0] stage3_symbol_reciprocal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid_q <= 1'b0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      stage3_code_bits_q <= code_bits;
      stage3_dividend_q <= code_bits + BURST_CODE_BITS'(stage2_symbol_bits_q) - BURST_CODE_BITS'(1);
      stage3_symbol_bits_q <= stage2_symbol_bits_q;
      stage3_symbol_reciprocal_q <= stage2_symbol_reciprocal_q;
    end
  end

  // ==========================================================================
  // Stage 4: partial products of (B + m - 1) V(m)
  // ==========================================================================
  logic                                 stage4_valid_q;
  logic [ BURST_CODE_BITS+LOW_BITS-1:0] stage4_low_q;
  logic [BURST_CODE_BITS+HIGH_BITS-1:0] stage4_high_q;
  logic [          BURST_CODE_BITS-1:0] stage4_code_bits_q;
  logic [                          1:0] stage4_symbol_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage4_valid_q <= 1'b0;
    end else begin
      stage4_valid_q <= stage3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid_q) begin
      stage4_low_q <= stage3_dividend_q * stage3_symbol_reciprocal_q[LOW_BITS-1:0];
      stage4_high_q        <= stage3_dividend_q *
                              stage3_symbol_reciprocal_q[BURST_RECIPROCAL_BITS-1:LOW_BITS];
      stage4_code_bits_q <= stage3_code_bits_q;
      stage4_symbol_bits_q <= stage3_symbol_bits_q;
    end
  end

  // ==========================================================================
  // Stage 5: NS and the fill count NS x m - B
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SECOND_PRODUCT_BITS-1:0] second_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ BURST_SYMBOLS_BITS-1:0] symbols;
  logic [    BURST_CODE_BITS+1:0] symbol_code_bits;
  // NS x m - B is below m, so two bits hold it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    BURST_CODE_BITS+1:0] fill;
  /* verilator lint_on UNUSEDSIGNAL */

  assign second_product = SECOND_PRODUCT_BITS'(stage4_low_q) +
                          (SECOND_PRODUCT_BITS'(stage4_high_q) << LOW_BITS);
  assign symbols = second_product[BURST_QUOTIENT_SHIFT+:BURST_SYMBOLS_BITS];

  always_comb begin
    unique case (stage4_symbol_bits_q)
      2'd1: symbol_code_bits = (BURST_CODE_BITS + 2)'(symbols);
      2'd2: symbol_code_bits = (BURST_CODE_BITS + 2)'(symbols) << 1;
      default:
      symbol_code_bits = ((BURST_CODE_BITS + 2)'(symbols) << 1) + (BURST_CODE_BITS + 2)'(symbols);
    endcase
  end

  assign fill = symbol_code_bits - (BURST_CODE_BITS + 2)'(stage4_code_bits_q);

  logic                          length_valid_q;
  logic [BURST_SYMBOLS_BITS-1:0] length_symbols_q;
  logic [   BURST_FILL_BITS-1:0] length_fill_q;

  // Valid holds until the next check, so the START commit finds the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_valid_q <= 1'b0;
    end else if (check_start) begin
      length_valid_q <= 1'b0;
    end else if (stage4_valid_q) begin
      length_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage4_valid_q) begin
      length_symbols_q <= symbols;
      length_fill_q    <= fill[BURST_FILL_BITS-1:0];
    end
  end

  assign length_valid   = length_valid_q;
  assign length_symbols = length_symbols_q;
  assign length_fill    = length_fill_q;

endmodule

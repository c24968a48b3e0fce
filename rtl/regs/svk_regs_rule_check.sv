// ============================================================================
// svk_regs_rule_check.sv : rate-rule check over all carriers
// ============================================================================

module svk_regs_rule_check
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           check_start,
    input  logic [  INDEX_BITS-1:0]                        check_carrier,
    input  logic [NUM_CARRIERS-1:0]                        carrier_member,
    input  logic [NUM_CARRIERS-1:0][  CIC_RATIO_WIDTH-1:0] shadow_ratio,
    input  logic [NUM_CARRIERS-1:0][                  1:0] shadow_halfbands,
    input  logic [NUM_CARRIERS-1:0][TIMING_STEP_WIDTH-1:0] shadow_step,
    input  logic [NUM_CARRIERS-1:0][  CIC_RATIO_WIDTH-1:0] active_ratio,
    input  logic [NUM_CARRIERS-1:0][                  1:0] active_halfbands,
    input  logic [NUM_CARRIERS-1:0][TIMING_STEP_WIDTH-1:0] active_step,
    input  logic                                           mode_pass,
    output logic                                           check_done,
    output logic                                           check_pass,
    output logic [PRODUCT_BITS-1:0]                        own_rate
);

  localparam int unsigned PARTIAL_BITS = 12;

  // ==========================================================================
  // Issue, one carrier per clock
  // ==========================================================================
  logic                         issue_active_q;
  logic [       INDEX_BITS-1:0] issue_index_q;
  logic [       INDEX_BITS-1:0] issue_carrier_q;
  logic                         issue_last;
  logic                         issue_own;
  logic                         issue_member;

  logic                         stage1_valid_q;
  logic                         stage1_last_q;
  logic                         stage1_own_q;
  logic                         stage1_lane_q;
  logic [  CIC_RATIO_WIDTH-1:0] stage1_ratio_q;
  logic [                  1:0] stage1_halfbands_q;
  logic [TIMING_STEP_WIDTH-1:0] stage1_step_q;

  assign issue_last   = (issue_index_q == INDEX_BITS'(NUM_CARRIERS - 1));
  assign issue_own    = (issue_index_q == issue_carrier_q);
  assign issue_member = issue_own || carrier_member[issue_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q  <= 1'b0;
      issue_index_q   <= '0;
      issue_carrier_q <= '0;
    end else if (check_start) begin
      issue_active_q  <= 1'b1;
      issue_index_q   <= '0;
      issue_carrier_q <= check_carrier;
    end else if (issue_active_q) begin
      issue_active_q <= !issue_last;
      issue_index_q  <= issue_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage1_last_q  <= 1'b0;
      stage1_own_q   <= 1'b0;
    end else begin
      stage1_valid_q <= issue_active_q && issue_member;
      stage1_last_q  <= issue_active_q && issue_last;
      stage1_own_q   <= issue_active_q && issue_own;
    end
  end

  // Own carrier brings its shadow values, the others their active values
  always_ff @(posedge clk) begin
    if (issue_active_q) begin
      stage1_lane_q <= issue_index_q[0];
      if (issue_own) begin
        stage1_ratio_q     <= shadow_ratio[issue_index_q];
        stage1_halfbands_q <= shadow_halfbands[issue_index_q];
        stage1_step_q      <= shadow_step[issue_index_q];
      end else begin
        stage1_ratio_q     <= active_ratio[issue_index_q];
        stage1_halfbands_q <= active_halfbands[issue_index_q];
        stage1_step_q      <= active_step[issue_index_q];
      end
    end
  end

  // ==========================================================================
  // Reciprocal lookup
  // ==========================================================================
  logic [  RECIPROCAL_BITS-1:0] table_reciprocal;
  logic                         stage2_valid_q;
  logic                         stage2_last_q;
  logic                         stage2_own_q;
  logic                         stage2_lane_q;
  logic [  RECIPROCAL_BITS-1:0] stage2_reciprocal_q;
  logic [                  1:0] stage2_halfbands_q;
  logic [TIMING_STEP_WIDTH-1:0] stage2_step_q;

  svk_regs_ratio_table u_ratio_table (
      .ratio     (stage1_ratio_q),
      .reciprocal(table_reciprocal)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
      stage2_last_q  <= 1'b0;
      stage2_own_q   <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
      stage2_last_q  <= stage1_last_q;
      stage2_own_q   <= stage1_own_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_lane_q       <= stage1_lane_q;
      stage2_reciprocal_q <= table_reciprocal;
      stage2_halfbands_q  <= stage1_halfbands_q;
      stage2_step_q       <= stage1_step_q;
    end
  end

  // ==========================================================================
  // Lane and matched-filter sums, partial products
  // ==========================================================================
  logic [                                               1:0] stage2_shift;
  logic [                               DECIMATION_BITS-1:0] stage2_decimation;
  logic [                                 LANE_SUM_BITS-1:0] lane0_sum_q;
  logic [                                 LANE_SUM_BITS-1:0] lane1_sum_q;
  logic [                              MATCHED_SUM_BITS-1:0] matched_sum_q;
  logic                                                      stage3_valid_q;
  logic                                                      stage3_last_q;
  logic                                                      stage3_own_q;
  logic [                TIMING_STEP_WIDTH+PARTIAL_BITS-1:0] stage3_low_q;
  logic [TIMING_STEP_WIDTH+DECIMATION_BITS-PARTIAL_BITS-1:0] stage3_high_q;

  // 1/D at 23 fractional bits is T(R) at 20 bits moved up by 3 - h, no rounding
  assign stage2_shift      = 2'd3 - stage2_halfbands_q;
  assign stage2_decimation = DECIMATION_BITS'(stage2_reciprocal_q) << stage2_shift;

  always_ff @(posedge clk) begin
    if (check_start) begin
      lane0_sum_q   <= '0;
      lane1_sum_q   <= '0;
      matched_sum_q <= '0;
    end else if (stage2_valid_q) begin
      if (stage2_lane_q) begin
        lane1_sum_q <= lane1_sum_q + LANE_SUM_BITS'(stage2_reciprocal_q);
      end else begin
        lane0_sum_q <= lane0_sum_q + LANE_SUM_BITS'(stage2_reciprocal_q);
      end
      matched_sum_q <= matched_sum_q + MATCHED_SUM_BITS'(stage2_decimation);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid_q <= 1'b0;
      stage3_last_q  <= 1'b0;
      stage3_own_q   <= 1'b0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
      stage3_last_q  <= stage2_last_q;
      stage3_own_q   <= stage2_own_q;
    end
  end

  // The 24 x 23 product is split in two halves to fit the clock
  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      stage3_low_q  <= stage2_step_q * stage2_decimation[PARTIAL_BITS-1:0];
      stage3_high_q <= stage2_step_q * stage2_decimation[DECIMATION_BITS-1:PARTIAL_BITS];
    end
  end

  // ==========================================================================
  // Symbol-rate sum
  // ==========================================================================
  logic                     stage4_valid_q;
  logic                     stage4_last_q;
  logic                     stage4_own_q;
  logic [ PRODUCT_BITS-1:0] stage4_product_q;
  logic [RATE_SUM_BITS-1:0] rate_sum_q;
  logic                     stage5_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage4_valid_q <= 1'b0;
      stage4_last_q  <= 1'b0;
      stage4_own_q   <= 1'b0;
      stage5_last_q  <= 1'b0;
    end else begin
      stage4_valid_q <= stage3_valid_q;
      stage4_last_q  <= stage3_last_q;
      stage4_own_q   <= stage3_own_q;
      stage5_last_q  <= stage4_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid_q) begin
      stage4_product_q <= PRODUCT_BITS'(stage3_low_q) + (PRODUCT_BITS'(stage3_high_q) << PARTIAL_BITS);
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      rate_sum_q <= '0;
    end else if (stage4_valid_q) begin
      rate_sum_q <= rate_sum_q + RATE_SUM_BITS'(stage4_product_q);
    end
  end

  // The started carrier's own term is kept for the burst rate of its active set
  logic [PRODUCT_BITS-1:0] own_rate_q;

  always_ff @(posedge clk) begin
    if (stage4_own_q) begin
      own_rate_q <= stage4_product_q;
    end
  end

  assign own_rate = own_rate_q;

  // ==========================================================================
  // Verdict
  // ==========================================================================
  assign check_done = stage5_last_q;
  assign check_pass = (lane0_sum_q <= LANE_LIMIT) && (lane1_sum_q <= LANE_LIMIT) &&
                      (matched_sum_q <= MATCHED_LIMIT) && (rate_sum_q <= RATE_LIMIT) && mode_pass;

endmodule

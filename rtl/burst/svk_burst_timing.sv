// ============================================================================
// svk_burst_timing.sv : parabola fit of the centre, delta, r_pk and tau0
// ============================================================================

module svk_burst_timing
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                 [             LATENCY:0] stage_valid,
    input  svk_burst_magnitude_t [                   2:0] magnitude_e29,
    input  logic                 [  BURST_COUNT_BITS-1:0] count_e44,
    output logic signed          [BURST_OFFSET_WIDTH-1:0] delta_e45,
    output logic                 [        ROOT_WIDTH-1:0] peak_e45,
    output logic                 [   BURST_TAU_WIDTH-1:0] tau0_e45
);

  localparam int unsigned E_ROOTS = E_TIMING + SQRT_LATENCY;
  localparam int unsigned E_RECIP = E_ROOTS + 1;
  localparam int unsigned E_PRODUCTS = E_RECIP + RECIP_LATENCY;
  localparam int unsigned SQUARE_BITS = 2 * (ROOT_WIDTH - 1);
  localparam int unsigned HALF_BITS = SQUARE_BITS / 2;
  localparam int unsigned TERM_WIDTH = SQUARE_BITS + RECIP_WIDTH;

  typedef logic signed [ROOT_WIDTH+RECIP_WIDTH:0] delta_product_t;

  localparam delta_product_t DELTA_HIGH = delta_product_t'(DELTA_LIMIT);
  localparam delta_product_t DELTA_LOW = -DELTA_HIGH;

  typedef logic signed [ROOT_WIDTH+1:0] curvature_t;
  typedef logic signed [ROOT_WIDTH-1:0] difference_t;

  // ==========================================================================
  // E29 to E36: r = isqrt(256 M) of the three magnitudes
  // ==========================================================================
  logic [2:0][ROOT_WIDTH-1:0] root_e37;

  for (genvar v = 0; v < 3; v++) begin : g_root
    svk_burst_sqrt u_sqrt (
        .clk           (clk),
        .rst_n         (rst_n),
        .value_valid_s0(stage_valid[E_TIMING]),
        .value_s0      (32'({magnitude_e29[v], 8'd0})),
        .root_s8       (root_e37[v])
    );
  end

  // ==========================================================================
  // E37: D = 2 r0 - r- - r+ and N = r+ - r-
  // ==========================================================================
  curvature_t                   curvature_e38;
  difference_t                  difference_e38;
  logic        [ROOT_WIDTH-1:0] root_centre_e38;

  always_ff @(posedge clk) begin
    if (stage_valid[E_ROOTS]) begin
      curvature_e38   <= 2 * curvature_t'(root_e37[1]) - curvature_t'(root_e37[0])
                       - curvature_t'(root_e37[2]);
      difference_e38 <= difference_t'(root_e37[2]) - difference_t'(root_e37[0]);
      root_centre_e38 <= root_e37[1];
    end
  end

  // ==========================================================================
  // E38 to E41: reciprocal of D, N^2 beside it
  // ==========================================================================
  logic        [RECIP_WIDTH-1:0] recip_e42;
  logic        [            3:0] recip_shift_e42;
  logic        [SQUARE_BITS-1:0] square_e39;
  logic                          positive_e42;
  difference_t                   difference_e42;
  logic        [ ROOT_WIDTH-1:0] root_centre_e42;

  svk_carrier_reciprocal u_reciprocal (
      .clk        (clk),
      .step_r0    (curvature_e38[ROOT_WIDTH-1:0]),
      .mantissa_r4(recip_e42),
      .shift_r4   (recip_shift_e42)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[E_RECIP]) begin
      square_e39 <= SQUARE_BITS'(32'(difference_e38) * 32'(difference_e38));
    end
    if (stage_valid[E_RECIP+3]) begin
      positive_e42    <= curvature_e38 > 0;
      difference_e42  <= difference_e38;
      root_centre_e42 <= root_centre_e38;
    end
  end

  // ==========================================================================
  // E42: N x1 and N^2 x1 in two halves
  // ==========================================================================
  delta_product_t                             delta_product_e43;
  logic           [HALF_BITS+RECIP_WIDTH-1:0] square_high_e43;
  logic           [HALF_BITS+RECIP_WIDTH-1:0] square_low_e43;
  logic           [                      3:0] recip_shift_e43;
  logic                                       positive_e43;
  logic           [           ROOT_WIDTH-1:0] root_centre_e43;

  always_ff @(posedge clk) begin
    if (stage_valid[E_PRODUCTS]) begin
      delta_product_e43 <= difference_e42 * $signed({1'b0, recip_e42});
      square_high_e43   <= (HALF_BITS + RECIP_WIDTH)'(square_e39[SQUARE_BITS-1-:HALF_BITS])
                         * (HALF_BITS + RECIP_WIDTH)'(recip_e42);
      square_low_e43    <= (HALF_BITS + RECIP_WIDTH)'(square_e39[HALF_BITS-1:0])
                         * (HALF_BITS + RECIP_WIDTH)'(recip_e42);
      recip_shift_e43 <= recip_shift_e42;
      positive_e43 <= positive_e42;
      root_centre_e43 <= root_centre_e42;
    end
  end

  // ==========================================================================
  // E43: scale by 2^z and clamp delta
  // ==========================================================================
  delta_product_t                          delta_scaled;
  logic signed    [BURST_OFFSET_WIDTH-1:0] delta_e44;
  logic           [        TERM_WIDTH-1:0] peak_term;
  logic           [        TERM_WIDTH-1:0] peak_term_e44;
  logic                                    positive_e44;
  logic           [        ROOT_WIDTH-1:0] root_centre_e44;

  assign delta_scaled = -(delta_product_e43 >>> (5'd17 - 5'(recip_shift_e43)));
  assign peak_term    = ((TERM_WIDTH'(square_high_e43) << HALF_BITS) + TERM_WIDTH'(square_low_e43))
                      >> (6'd34 - 6'(recip_shift_e43));

  always_ff @(posedge clk) begin
    if (stage_valid[E_PRODUCTS+1]) begin
      if (delta_scaled > DELTA_HIGH) begin
        delta_e44 <= BURST_OFFSET_WIDTH'(DELTA_HIGH);
      end else if (delta_scaled < DELTA_LOW) begin
        delta_e44 <= BURST_OFFSET_WIDTH'(DELTA_LOW);
      end else begin
        delta_e44 <= BURST_OFFSET_WIDTH'(delta_scaled);
      end
      peak_term_e44   <= peak_term;
      positive_e44    <= positive_e43;
      root_centre_e44 <= root_centre_e43;
    end
  end

  // ==========================================================================
  // E44: r_pk, delta and tau0
  // ==========================================================================
  logic        [          TERM_WIDTH:0] peak_sum;
  logic signed [BURST_OFFSET_WIDTH-1:0] delta_final;

  assign peak_sum    = (TERM_WIDTH + 1)'(peak_term_e44) + (TERM_WIDTH + 1)'(root_centre_e44);
  assign delta_final = positive_e44 ? delta_e44 : '0;

  always_ff @(posedge clk) begin
    if (stage_valid[E_GAIN-1]) begin
      delta_e45 <= delta_final;
      if (!positive_e44) begin
        peak_e45 <= root_centre_e44;
      end else if (peak_sum > (TERM_WIDTH + 1)'(16'hffff)) begin
        peak_e45 <= 16'hffff;
      end else begin
        peak_e45 <= ROOT_WIDTH'(peak_sum);
      end
      tau0_e45 <= {BURST_COUNT_BITS'(count_e44 + 2'd2), 16'd0} - BURST_TAU_WIDTH'(2 * $signed(
          delta_final
      ));
    end
  end

endmodule

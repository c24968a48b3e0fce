// ============================================================================
// svk_timing_farrow.sv : cubic Lagrange interpolator, Farrow form
// ============================================================================

module svk_timing_farrow
  import svk_pkg::*;
  import svk_timing_pkg::*;
(
    input  logic               clk,
    input  svk_symbol_t [ 3:0] window_t2,
    input  logic        [15:0] mu_t2,
    output svk_symbol_t        value_t7
);

  localparam int unsigned COEF_BITS = 22;
  localparam int unsigned TERM_BITS = 23;
  localparam int unsigned SIXTH = 43691;
  localparam int unsigned SIXTH_BITS = 17;
  localparam int unsigned SIXTH_SHIFT = 18;

  typedef logic signed [COEF_BITS-1:0] coef_t;
  typedef logic signed [TERM_BITS-1:0] term_t;

  // ==========================================================================
  // One rail
  // ==========================================================================
  coef_t [1:0] a3_t3;
  coef_t [1:0] b2_t3;
  coef_t [1:0] a1_t3;
  coef_t [1:0] a1_t4;
  coef_t [1:0] x0_t3;
  coef_t [1:0] x0_t4;
  coef_t [1:0] x0_t5;
  coef_t [1:0] x0_t6;
  term_t [1:0] t1_t4;
  term_t [1:0] t2_t5;
  term_t [1:0] u_t6;
  logic [15:0] mu_t3;
  logic [15:0] mu_t4;
  logic [15:0] mu_t5;
  logic signed [SYMBOL_WIDTH-1:0] value_t7_rail[2];

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    coef_t xm1;
    coef_t x0;
    coef_t x1;
    coef_t x2;
    logic signed [COEF_BITS+16:0] product_t3;
    logic signed [TERM_BITS+16:0] product_t4;
    logic signed [TERM_BITS+16:0] product_t5;
    logic signed [TERM_BITS+SIXTH_BITS:0] scaled_t6;
    logic signed [23:0] sum_t6;

    // Window taps, oldest first
    assign xm1 = (rail == 0) ? coef_t'(window_t2[0].i) : coef_t'(window_t2[0].q);
    assign x0  = (rail == 0) ? coef_t'(window_t2[1].i) : coef_t'(window_t2[1].q);
    assign x1  = (rail == 0) ? coef_t'(window_t2[2].i) : coef_t'(window_t2[2].q);
    assign x2  = (rail == 0) ? coef_t'(window_t2[3].i) : coef_t'(window_t2[3].q);

    // Coefficients scaled by six
    always_ff @(posedge clk) begin
      a3_t3[rail] <= coef_t'((x2 - xm1) + coef_t'(3) * (x0 - x1));
      b2_t3[rail] <= coef_t'(coef_t'(3) * (x1 + xm1 - coef_t'(2) * x0));
      a1_t3[rail] <= coef_t'(coef_t'(6) * x1 - coef_t'(3) * x0 - coef_t'(2) * xm1 - x2);
      x0_t3[rail] <= x0;
    end

    // Horner steps
    assign product_t3 = $signed({1'b0, mu_t3}) * a3_t3[rail];
    assign product_t4 = $signed({1'b0, mu_t4}) * t1_t4[rail];
    assign product_t5 = $signed({1'b0, mu_t5}) * t2_t5[rail];

    always_ff @(posedge clk) begin
      t1_t4[rail] <= term_t'(b2_t3[rail]) + term_t'(product_t3 >>> 16);
      a1_t4[rail] <= a1_t3[rail];
      x0_t4[rail] <= x0_t3[rail];
      t2_t5[rail] <= term_t'(a1_t4[rail]) + term_t'(product_t4 >>> 16);
      x0_t5[rail] <= x0_t4[rail];
      u_t6[rail]  <= term_t'(product_t5 >>> 16);
      x0_t6[rail] <= x0_t5[rail];
    end

    // Divide by six, round half up
    assign scaled_t6 = u_t6[rail] * $signed({1'b0, SIXTH_BITS'(SIXTH)});
    assign sum_t6 = 24'(x0_t6[rail]) + 24'((scaled_t6 + (1 <<< (SIXTH_SHIFT - 1))) >>> SIXTH_SHIFT);

    always_ff @(posedge clk) begin
      value_t7_rail[rail] <= saturate_word(35'(sum_t6));
    end
  end

  always_ff @(posedge clk) begin
    mu_t3 <= mu_t2;
    mu_t4 <= mu_t3;
    mu_t5 <= mu_t4;
  end

  assign value_t7.i = value_t7_rail[0];
  assign value_t7.q = value_t7_rail[1];

endmodule

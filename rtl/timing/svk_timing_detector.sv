// ============================================================================
// svk_timing_detector.sv : Gardner timing error detector
// ============================================================================

module svk_timing_detector
  import svk_pkg::*;
  import svk_timing_pkg::*;
#(
    localparam int unsigned STAGES = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       detect_t7,
    input  svk_tag_t                   tag_t7,
    input  logic                       gains_t7,
    input  svk_symbol_t                previous_t7,
    input  svk_symbol_t                mid_t7,
    input  svk_symbol_t                on_time_t7,
    input  logic                       squash_valid,
    input  svk_carrier_t               squash_carrier,
    output logic                       error_valid,
    output svk_tag_t                   error_tag,
    output logic                       error_gains,
    output timing_error_t              error_value,
    output logic          [STAGES-1:0] stage_valid,
    output svk_tag_t      [STAGES-1:0] stage_tag
);

  // ==========================================================================
  // T8 to T10: difference, products, sum
  // ==========================================================================
  logic          [            10:8] detect_valid;
  svk_tag_t      [            10:8] detect_tag;
  logic          [            10:8] detect_gains;
  logic          [            10:7] detect_kept;
  logic signed   [  SYMBOL_WIDTH:0] difference_i_t8;
  logic signed   [  SYMBOL_WIDTH:0] difference_q_t8;
  svk_symbol_t                      mid_t8;
  logic signed   [2*SYMBOL_WIDTH:0] product_i_t9;
  logic signed   [2*SYMBOL_WIDTH:0] product_q_t9;
  timing_error_t                    error_t10;

  // A return to waiting drops the errors of its carrier still in flight
  assign detect_kept[7] = detect_t7 && !(squash_valid && (tag_t7.carrier == squash_carrier));
  for (genvar stage = 8; stage <= 10; stage++) begin : g_kept
    assign detect_kept[stage] = detect_valid[stage] &&
                                !(squash_valid && (detect_tag[stage].carrier == squash_carrier));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_valid <= '0;
    end else begin
      detect_valid <= detect_kept[9:7];
    end
  end

  always_ff @(posedge clk) begin
    detect_tag      <= {detect_tag[9:8], tag_t7};
    detect_gains    <= {detect_gains[9:8], gains_t7};
    difference_i_t8 <= (SYMBOL_WIDTH + 1)'(previous_t7.i) - (SYMBOL_WIDTH + 1)'(on_time_t7.i);
    difference_q_t8 <= (SYMBOL_WIDTH + 1)'(previous_t7.q) - (SYMBOL_WIDTH + 1)'(on_time_t7.q);
    mid_t8          <= mid_t7;
    product_i_t9    <= mid_t8.i * difference_i_t8;
    product_q_t9    <= mid_t8.q * difference_q_t8;
    error_t10       <= saturate_word(35'((35'(product_i_t9) + 35'(product_q_t9)) >>> 15));
  end

  assign error_valid = detect_kept[10];
  assign error_tag   = detect_tag[10];
  assign error_gains = detect_gains[10];
  assign error_value = error_t10;
  assign stage_valid = detect_valid;
  assign stage_tag   = detect_tag;

endmodule

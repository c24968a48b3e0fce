// ============================================================================
// svk_engine_matched_datapath_checker.sv : matched-filter accumulator assertions
// ============================================================================

module svk_engine_matched_datapath_checker
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter  int unsigned SLOTS  = MATCHED_SLOTS,
    localparam int unsigned WINDOW = 2 * SLOTS - 1,
    localparam int unsigned LEVELS = $clog2(SLOTS)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        p1_valid,
    input logic                                        p1_norm,
    input svk_sample_t [   WINDOW-1:0]                 window,
    input logic        [    SLOTS-1:0][COEF_WIDTH-1:0] coef_read_data,
    input logic                                        sum_valid,
    input logic        [ACC_WIDTH-1:0]                 sum_i,
    input logic        [ACC_WIDTH-1:0]                 sum_q,
    input logic                                        norm_valid,
    input logic                                        norm_over
);

  // clocks from the window read to the adder tree output
  localparam int unsigned LATENCY = LEVELS + 2;
  localparam int unsigned WIDE = ACC_WIDTH + 8;

  typedef logic signed [WIDE-1:0] wide_t;

  // --------------------------------------------------------------------------
  // Reference sums of the job in the window stage
  // --------------------------------------------------------------------------
  wide_t norm;
  wide_t exact_i;
  wide_t exact_q;
  logic  norm_within;
  logic  job_checked;

  always_comb begin
    wide_t coef;
    norm    = '0;
    exact_i = '0;
    exact_q = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      coef = wide_t'($signed(coef_read_data[slot]));
      if (slot == SLOTS - 1) begin
        norm    = norm + ((coef < 0) ? -coef : coef);
        exact_i = exact_i + coef * wide_t'(window[slot].i);
        exact_q = exact_q + coef * wide_t'(window[slot].q);
      end else begin
        norm    = norm + 2 * ((coef < 0) ? -coef : coef);
        exact_i = exact_i + coef * (wide_t'(window[slot].i) + wide_t'(window[WINDOW-1-slot].i));
        exact_q = exact_q + coef * (wide_t'(window[slot].q) + wide_t'(window[WINDOW-1-slot].q));
      end
    end
  end

  // Carrier jobs inside the norm limit, as the start check guarantees
  assign norm_within = norm < wide_t'(MATCHED_NORM_LIMIT);
  assign job_checked = p1_valid && !p1_norm && norm_within;

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------
  a_accumulator_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_checked |-> ##LATENCY sum_valid &&
      (wide_t'($signed(
      sum_i
  )) == $past(
      exact_i, LATENCY
  )) && (wide_t'($signed(
      sum_q
  )) == $past(
      exact_q, LATENCY
  )))
  else $error("matched-filter accumulator differs from the exact sum within the norm limit");

  a_norm_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_valid && p1_norm |-> ##LATENCY norm_valid &&
      (wide_t'(sum_i) == $past(
      norm, LATENCY
  )) && (norm_over == $past(
      !norm_within, LATENCY
  )))
  else $error("matched-filter norm measurement differs from the coefficient norm");

  c_job_checked :
  cover property (@(posedge clk) disable iff (!rst_n) job_checked);

  c_norm_over :
  cover property (@(posedge clk) disable iff (!rst_n) norm_valid && norm_over);

endmodule

bind svk_engine_matched_datapath svk_engine_matched_datapath_checker #(
    .SLOTS(SLOTS)
) u_datapath_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .p1_valid      (p1_valid),
    .p1_norm       (p1_tag.norm),
    .window        (window),
    .coef_read_data(coef_read_data),
    .sum_valid     (sum_valid),
    .sum_i         (sum_i),
    .sum_q         (sum_q),
    .norm_valid    (norm_valid),
    .norm_over     (norm_over)
);

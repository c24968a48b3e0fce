// ============================================================================
// svk_rs_chien.sv : Chien search and Forney error values
// ============================================================================

module svk_rs_chien
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,

    input  logic                                berlekamp_chien_valid,
    output logic                                berlekamp_chien_ready,
    input  svk_rs_job_t                         berlekamp_chien_job,
    input  svk_rs_locator_t                     berlekamp_chien_locator,
    input  svk_rs_evaluator_t                   berlekamp_chien_evaluator,
    input  logic              [LENGTH_BITS-1:0] berlekamp_chien_length,

    output logic                                     chien_emit_valid,
    input  logic                                     chien_emit_ready,
    output svk_rs_job_t                              chien_emit_job,
    output logic                                     chien_emit_uncorrectable,
    output logic                    [COUNT_BITS-1:0] chien_emit_count,
    output svk_rs_correction_list_t                  chien_emit_corrections,

    output logic chien_busy
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned LAST_POSITION = CODEWORD_BYTES - 1;
  localparam int unsigned ROOT_BITS = $clog2(LOCATOR_TERMS + 1);

  typedef gf_t [LOCATOR_TERMS-1:0] svk_rs_constants_t;

  function automatic svk_rs_constants_t start_powers();
    svk_rs_constants_t table_values;
    for (int unsigned term = 0; term < LOCATOR_TERMS; term++) begin
      table_values[term] = gf_alpha_power(CHIEN_OFFSET * term);
    end
    return table_values;
  endfunction

  function automatic svk_rs_constants_t step_powers();
    svk_rs_constants_t table_values;
    for (int unsigned term = 0; term < LOCATOR_TERMS; term++) begin
      table_values[term] = gf_alpha_power(term);
    end
    return table_values;
  endfunction

  localparam svk_rs_constants_t START_POWERS = start_powers();
  localparam svk_rs_constants_t STEP_POWERS = step_powers();

  // ==========================================================================
  // Job state
  // ==========================================================================
  typedef enum logic [1:0] {
    CHIEN_IDLE,
    CHIEN_SEARCH,
    CHIEN_DONE
  } svk_rs_chien_state_e;

  svk_rs_chien_state_e                       state;
  svk_rs_job_t                               job;
  logic                    [LENGTH_BITS-1:0] length;
  logic                                      degree_mismatch;
  logic                                      job_killed;
  logic                                      job_start;

  // Search pipeline
  svk_rs_locator_t                           locator_terms_s0;
  svk_rs_evaluator_t                         evaluator_terms_s0;
  svk_rs_position_t                          position_s0;
  logic                                      valid_s0;

  gf_t                                       locator_sum_s1;
  gf_t                                       odd_sum_s1;
  gf_t                                       evaluator_sum_s1;
  svk_rs_position_t                          position_s1;
  logic                                      valid_s1;

  logic                                      root_s2;
  logic                                      odd_zero_s2;
  gf_t                                       odd_low_product_s2;
  gf_t                                       odd_high_product_s2;
  gf_t                                       evaluator_sum_s2;
  svk_rs_position_t                          position_s2;
  logic                                      valid_s2;

  logic                                      root_s3;
  logic                                      odd_zero_s3;
  gf_t                                       odd_inverse_s3;
  gf_t                                       evaluator_sum_s3;
  svk_rs_position_t                          position_s3;
  logic                                      valid_s3;

  logic                    [  ROOT_BITS-1:0] root_count;
  logic                                      repeated_root;
  svk_rs_correction_list_t                   corrections;

  logic                                      last_s3;
  logic                    [LENGTH_BITS-1:0] degree;

  assign job_killed = (state != CHIEN_IDLE) &&
                      regs_restart[job.tag.carrier[CARRIER_INDEX_BITS-1:0]];
  assign job_start  = (state == CHIEN_IDLE) && berlekamp_chien_valid &&
                      !regs_restart[berlekamp_chien_job.tag.carrier[CARRIER_INDEX_BITS-1:0]];
  assign last_s3 = valid_s3 && (position_s3 == POSITION_BITS'(LAST_POSITION));

  // Locator degree
  always_comb begin
    degree = '0;
    for (int term = 1; term < LOCATOR_TERMS; term++) begin
      if (berlekamp_chien_locator[term] != '0) begin
        degree = LENGTH_BITS'(term);
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= CHIEN_IDLE;
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (job_killed) begin
      state    <= CHIEN_IDLE;
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      unique case (state)
        CHIEN_IDLE: begin
          if (job_start) begin
            state    <= CHIEN_SEARCH;
            valid_s0 <= 1'b1;
          end
        end
        CHIEN_SEARCH: begin
          if (valid_s0 && position_s0 == POSITION_BITS'(LAST_POSITION)) begin
            valid_s0 <= 1'b0;
          end
          if (last_s3) begin
            state <= CHIEN_DONE;
          end
        end
        CHIEN_DONE: begin
          if (chien_emit_ready) begin
            state <= CHIEN_IDLE;
          end
        end
        default: state <= CHIEN_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Stage 0: terms, one position per clock from byte 0
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (job_start) begin
      job             <= berlekamp_chien_job;
      length          <= berlekamp_chien_length;
      degree_mismatch <= (degree != berlekamp_chien_length);
      position_s0     <= '0;
      for (int term = 0; term < LOCATOR_TERMS; term++) begin
        locator_terms_s0[term] <= gf_multiply(berlekamp_chien_locator[term], START_POWERS[term]);
      end
      for (int term = 0; term < EVALUATOR_TERMS; term++) begin
        evaluator_terms_s0[term] <=
            gf_multiply(berlekamp_chien_evaluator[term], START_POWERS[term]);
      end
    end else if (valid_s0) begin
      position_s0 <= position_s0 + 1'b1;
      for (int term = 0; term < LOCATOR_TERMS; term++) begin
        locator_terms_s0[term] <= gf_multiply(locator_terms_s0[term], STEP_POWERS[term]);
      end
      for (int term = 0; term < EVALUATOR_TERMS; term++) begin
        evaluator_terms_s0[term] <= gf_multiply(evaluator_terms_s0[term], STEP_POWERS[term]);
      end
    end
  end

  // ==========================================================================
  // Stage 1: sums
  // ==========================================================================
  gf_t locator_sum;
  gf_t odd_sum;
  gf_t evaluator_sum;

  always_comb begin
    locator_sum   = '0;
    odd_sum       = '0;
    evaluator_sum = '0;
    for (int term = 0; term < LOCATOR_TERMS; term++) begin
      locator_sum = locator_sum ^ locator_terms_s0[term];
      if ((term & 1) == 1) begin
        odd_sum = odd_sum ^ locator_terms_s0[term];
      end
    end
    for (int term = 0; term < EVALUATOR_TERMS; term++) begin
      evaluator_sum = evaluator_sum ^ evaluator_terms_s0[term];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      locator_sum_s1   <= locator_sum;
      odd_sum_s1       <= odd_sum;
      evaluator_sum_s1 <= evaluator_sum;
      position_s1      <= position_s0;
    end
  end

  // ==========================================================================
  // Stages 2 and 3: inverse of the odd part as a^254, split over two clocks
  // ==========================================================================
  gf_t [7:1] odd_powers;

  assign odd_powers[1] = gf_square(odd_sum_s1);
  for (genvar power = 2; power <= 7; power++) begin : g_square
    assign odd_powers[power] = gf_square(odd_powers[power-1]);
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      odd_low_product_s2 <= gf_multiply(
          gf_multiply(odd_powers[1], odd_powers[2]), gf_multiply(odd_powers[3], odd_powers[4])
      );
      odd_high_product_s2 <= gf_multiply(gf_multiply(odd_powers[5], odd_powers[6]), odd_powers[7]);
      root_s2 <= (locator_sum_s1 == '0);
      odd_zero_s2 <= (odd_sum_s1 == '0);
      evaluator_sum_s2 <= evaluator_sum_s1;
      position_s2 <= position_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      odd_inverse_s3   <= gf_multiply(odd_low_product_s2, odd_high_product_s2);
      odd_zero_s3      <= odd_zero_s2;
      root_s3          <= root_s2;
      evaluator_sum_s3 <= evaluator_sum_s2;
      position_s3      <= position_s2;
    end
  end

  // ==========================================================================
  // Stage 4: error value and correction list
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (job_start) begin
      root_count    <= '0;
      repeated_root <= 1'b0;
    end else if (valid_s3 && root_s3) begin
      if (root_count < ROOT_BITS'(MAX_ERRORS)) begin
        corrections[root_count[$clog2(MAX_ERRORS)-1:0]] <=
            '{position: position_s3, value: gf_multiply(evaluator_sum_s3, odd_inverse_s3)};
      end
      if (root_count != ROOT_BITS'(LOCATOR_TERMS)) begin
        root_count <= root_count + 1'b1;
      end
      if (odd_zero_s3) begin
        repeated_root <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  assign berlekamp_chien_ready = (state == CHIEN_IDLE);
  assign chien_emit_valid = (state == CHIEN_DONE);
  assign chien_emit_job = job;
  assign chien_emit_uncorrectable = (length > LENGTH_BITS'(MAX_ERRORS)) || degree_mismatch ||
                                    repeated_root ||
                                    (LENGTH_BITS'(root_count) != length);
  assign chien_emit_count = COUNT_BITS'(root_count);
  assign chien_emit_corrections = corrections;
  assign chien_busy = (state != CHIEN_IDLE);

endmodule

// ============================================================================
// svk_rs_berlekamp.sv : inversionless Berlekamp-Massey and error evaluator
// ============================================================================

module svk_rs_berlekamp
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,

    input  logic              queue_berlekamp_valid,
    output logic              queue_berlekamp_ready,
    input  svk_rs_job_t       queue_berlekamp_job,
    input  svk_rs_syndromes_t syndrome_berlekamp_data,

    output logic                                berlekamp_chien_valid,
    input  logic                                berlekamp_chien_ready,
    output svk_rs_job_t                         berlekamp_chien_job,
    output svk_rs_locator_t                     berlekamp_chien_locator,
    output svk_rs_evaluator_t                   berlekamp_chien_evaluator,
    output logic              [LENGTH_BITS-1:0] berlekamp_chien_length
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned STEP_BITS = $clog2(PARITY_BYTES);
  localparam logic signed [LENGTH_BITS:0] BALANCE_ONE = 1;

  typedef enum logic [2:0] {
    BM_IDLE,
    BM_LOAD,
    BM_DISCREPANCY,
    BM_UPDATE,
    BM_EVALUATE,
    BM_DONE
  } svk_rs_berlekamp_state_e;

  svk_rs_berlekamp_state_e                   state;
  svk_rs_job_t                               job;
  logic                    [  STEP_BITS-1:0] step;
  logic signed             [  LENGTH_BITS:0] balance;
  logic                    [LENGTH_BITS-1:0] length;
  gf_t                                       gamma;
  gf_t                                       discrepancy;
  gf_t                                       dot_product;
  svk_rs_locator_t                           locator;
  svk_rs_locator_t                           correction;
  svk_rs_locator_t                           window;
  svk_rs_syndromes_t                         ring;
  svk_rs_evaluator_t                         evaluator;
  logic                                      job_killed;
  logic                                      job_start;
  logic                                      discrepancy_nonzero;
  logic                                      length_grows;

  assign job_killed = (state != BM_IDLE) && regs_restart[job.tag.carrier[CARRIER_INDEX_BITS-1:0]];

  // A job popped in its carrier's restart clock is dropped with the queue purge
  assign job_start = (state == BM_IDLE) && queue_berlekamp_valid &&
      !regs_restart[queue_berlekamp_job.tag.carrier[CARRIER_INDEX_BITS-1:0]];

  // Window times locator
  always_comb begin
    dot_product = '0;
    for (int term = 0; term < LOCATOR_TERMS; term++) begin
      dot_product = dot_product ^ gf_multiply(window[term], locator[term]);
    end
  end

  assign discrepancy_nonzero = (discrepancy != '0);
  assign length_grows        = discrepancy_nonzero && (balance >= 0);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= BM_IDLE;
      step  <= '0;
    end else if (job_killed) begin
      state <= BM_IDLE;
    end else begin
      unique case (state)
        BM_IDLE: begin
          if (job_start) begin
            state <= BM_LOAD;
          end
        end
        BM_LOAD: begin
          state <= BM_DISCREPANCY;
          step  <= '0;
        end
        BM_DISCREPANCY: begin
          state <= BM_UPDATE;
        end
        BM_UPDATE: begin
          step <= step + 1'b1;
          if (step == STEP_BITS'(PARITY_BYTES - 1)) begin
            state <= BM_EVALUATE;
          end else begin
            state <= BM_DISCREPANCY;
          end
        end
        BM_EVALUATE: begin
          step <= step + 1'b1;
          if (step == STEP_BITS'(EVALUATOR_TERMS - 1)) begin
            state <= BM_DONE;
          end
        end
        BM_DONE: begin
          if (berlekamp_chien_ready) begin
            state <= BM_IDLE;
          end
        end
        default: state <= BM_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Data path
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (job_start) begin
      job <= queue_berlekamp_job;
    end

    // Syndrome S0 enters the window first, the ring holds S1 to S15 then S0
    if (state == BM_LOAD) begin
      window     <= '0;
      window[0]  <= syndrome_berlekamp_data[0];
      ring       <= {syndrome_berlekamp_data[0], syndrome_berlekamp_data[PARITY_BYTES-1:1]};
      locator    <= svk_rs_locator_t'(1);
      correction <= svk_rs_locator_t'(1);
      gamma      <= 8'h01;
      balance    <= '0;
      length     <= '0;
    end

    if (state == BM_DISCREPANCY) begin
      discrepancy <= dot_product;
    end

    if (state == BM_UPDATE) begin
      for (int term = 0; term < LOCATOR_TERMS; term++) begin
        locator[term] <= gf_multiply(gamma, locator[term]) ^
            ((term == 0) ? 8'h00 : gf_multiply(discrepancy, correction[term-1]));
      end
      if (length_grows) begin
        correction <= locator;
        gamma      <= discrepancy;
        balance    <= -balance - BALANCE_ONE;
        length     <= LENGTH_BITS'(step) + 1'b1 - length;
      end else begin
        correction <= {correction[LOCATOR_TERMS-2:0], 8'h00};
        balance    <= balance + BALANCE_ONE;
      end
      // The evaluator pass restarts the window at S0, which the ring offers now
      if (step == STEP_BITS'(PARITY_BYTES - 1)) begin
        window    <= '0;
        window[0] <= ring[0];
      end else begin
        window <= {window[LOCATOR_TERMS-2:0], ring[0]};
      end
      ring <= {ring[0], ring[PARITY_BYTES-1:1]};
    end

    if (state == BM_EVALUATE) begin
      evaluator[step[$clog2(EVALUATOR_TERMS)-1:0]] <= dot_product;
      window <= {window[LOCATOR_TERMS-2:0], ring[0]};
      ring <= {ring[0], ring[PARITY_BYTES-1:1]};
    end
  end

  assign queue_berlekamp_ready     = (state == BM_IDLE);
  assign berlekamp_chien_valid     = (state == BM_DONE);
  assign berlekamp_chien_job       = job;
  assign berlekamp_chien_locator   = locator;
  assign berlekamp_chien_evaluator = evaluator;
  assign berlekamp_chien_length    = length;

endmodule

// ============================================================================
// svk_timing_control.sv : interpolator controller and per-carrier step queue
// ============================================================================

module svk_timing_control
  import svk_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    parameter  int unsigned LOOP_DELAY   = 7,
    parameter  int unsigned PI_PATHS     = 2,
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned ETA_BITS     = svk_timing_pkg::ETA_BITS
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic [     NUM_CARRIERS-1:0][TIMING_STEP_WIDTH-1:0] step_nominal,
    input  logic [     NUM_CARRIERS-1:0]                        regs_restart,
    input  logic                                                sample_valid,
    input  logic                                                sample_stale,
    input  logic [       INDEX_BITS-1:0]                        sample_carrier,
    input  logic                                                credit_ok,
    input  logic                                                loop_reset_t0,
    input  logic                                                mid_next_t0,
    input  logic                                                closed_t0,
    input  logic [         ETA_BITS-1:0]                        eta_offset_t0,
    output logic                                                sample_ready,
    output logic                                                issue_t0,
    output logic [                  1:0]                        strobes_t0,
    output logic                                                emits_t0,
    output logic                                                first_on_time_t0,
    output logic [TIMING_STEP_WIDTH-1:0]                        eta_t0,
    output logic                                                eta_overflow_t0,
    input  logic [         PI_PATHS-1:0]                        fill_request,
    input  logic [         PI_PATHS-1:0][       INDEX_BITS-1:0] fill_carrier,
    input  logic [         PI_PATHS-1:0][TIMING_STEP_WIDTH-1:0] fill_step,
    output logic [         PI_PATHS-1:0]                        fill_valid
);

  localparam int unsigned QUEUE_BITS = $clog2(LOOP_DELAY + 1);
  localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_BITS;
  localparam int unsigned STEP_BITS = TIMING_STEP_WIDTH;
  localparam logic [STEP_BITS:0] STEP_ONE = (STEP_BITS + 1)'(1 << (STEP_BITS - 1));

  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic [ETA_BITS-1:0] eta_t;
  typedef logic [QUEUE_BITS-1:0] slot_t;

  // ==========================================================================
  // Per-carrier controller state
  // ==========================================================================
  eta_t        [NUM_CARRIERS-1:0]                  eta_q;
  step_t       [NUM_CARRIERS-1:0]                  step_q;
  logic        [NUM_CARRIERS-1:0]                  step_valid_q;
  logic        [NUM_CARRIERS-1:0]                  on_time_next_q;
  slot_t       [NUM_CARRIERS-1:0]                  sample_index_q;

  // Step queue: one entry per on-time strobe, applied LOOP_DELAY samples later
  slot_t       [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_target_q;
  step_t       [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_step_q;
  logic        [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_ready_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_head_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_fill_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_tail_q;
  logic        [NUM_CARRIERS-1:0][   QUEUE_BITS:0] queue_count_q;

  // ==========================================================================
  // T0: issue and controller recursion
  // ==========================================================================
  logic                                            queue_hit_t0;
  logic                                            queue_wait_t0;
  logic                                            queue_pop_t0;
  logic                                            reserve_t0;
  step_t                                           step_t0;
  eta_t                                            eta_base_t0;
  logic signed [      ETA_BITS:0]                  difference_t0;
  eta_t                                            eta_next_t0;

  // A return to waiting or a burst timing step runs the sample at W_n and
  // drops the queued step changes of the carrier
  assign queue_hit_t0 = (queue_count_q[sample_carrier] != '0) &&
                        (queue_target_q[sample_carrier][queue_head_q[sample_carrier]] ==
                         sample_index_q[sample_carrier]);
  assign queue_wait_t0 = queue_hit_t0 && !loop_reset_t0 &&
                         !queue_ready_q[sample_carrier][queue_head_q[sample_carrier]];
  assign queue_pop_t0 = queue_hit_t0 && !loop_reset_t0;
  assign step_t0 = loop_reset_t0 ? step_nominal[sample_carrier] :
                   queue_hit_t0 ? queue_step_q[sample_carrier][queue_head_q[sample_carrier]] :
                   step_valid_q[sample_carrier] ? step_q[sample_carrier] :
                   step_nominal[sample_carrier];

  // Two strobes in one sample when the step exceeds the remaining interval by a whole sample
  assign {eta_overflow_t0, eta_base_t0} = (ETA_BITS + 1)'(eta_q[sample_carrier]) +
                                          (ETA_BITS + 1)'(eta_offset_t0);
  assign difference_t0 = $signed({1'b0, eta_base_t0}) - $signed((ETA_BITS + 1)'(step_t0));
  always_comb begin
    if (!difference_t0[ETA_BITS]) begin
      strobes_t0  = 2'd0;
      eta_next_t0 = difference_t0[ETA_BITS-1:0];
    end else if (difference_t0 >= -$signed((ETA_BITS + 1)'(STEP_ONE))) begin
      strobes_t0  = 2'd1;
      eta_next_t0 = eta_t'(difference_t0 + $signed((ETA_BITS + 1)'(STEP_ONE)));
    end else begin
      strobes_t0  = 2'd2;
      eta_next_t0 = eta_t'(difference_t0 + $signed((ETA_BITS + 1)'(2 * STEP_ONE)));
    end
  end

  // Interpolants are only formed with eta below W, so the low bits hold it
  assign first_on_time_t0 = on_time_next_q[sample_carrier] && !mid_next_t0;
  assign emits_t0 = (strobes_t0 == 2'd2) || ((strobes_t0 == 2'd1) && first_on_time_t0);
  assign eta_t0 = eta_base_t0[STEP_BITS-1:0];
  assign reserve_t0 = emits_t0 && closed_t0;

  assign issue_t0 = sample_valid && !sample_stale && !queue_wait_t0 && credit_ok;
  assign sample_ready = sample_stale || (!queue_wait_t0 && credit_ok);

  // A loop-filter result lands only in a slot that its strobe reserved
  always_comb begin
    for (int path = 0; path < PI_PATHS; path++) begin
      fill_valid[path] = fill_request[path] &&
                         (queue_fill_q[fill_carrier[path]] != queue_tail_q[fill_carrier[path]]);
    end
  end

  // ==========================================================================
  // Controller and queue flops
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_q          <= '0;
      step_q         <= '0;
      step_valid_q   <= '0;
      on_time_next_q <= '0;
      sample_index_q <= '0;
      queue_target_q <= '0;
      queue_ready_q  <= '0;
      queue_head_q   <= '0;
      queue_fill_q   <= '0;
      queue_tail_q   <= '0;
      queue_count_q  <= '0;
    end else begin
      // Issue
      if (issue_t0) begin
        eta_q[sample_carrier]          <= eta_next_t0;
        step_q[sample_carrier]         <= step_t0;
        step_valid_q[sample_carrier]   <= 1'b1;
        on_time_next_q[sample_carrier] <= first_on_time_t0 ^ (strobes_t0 == 2'd1);
        sample_index_q[sample_carrier] <= sample_index_q[sample_carrier] + 1'b1;
        if (reserve_t0) begin
          queue_target_q[sample_carrier][queue_tail_q[sample_carrier]] <=
              sample_index_q[sample_carrier] + slot_t'(LOOP_DELAY);
          queue_ready_q[sample_carrier][queue_tail_q[sample_carrier]] <= 1'b0;
          queue_tail_q[sample_carrier] <= queue_tail_q[sample_carrier] + 1'b1;
        end
        if (queue_pop_t0) begin
          queue_head_q[sample_carrier] <= queue_head_q[sample_carrier] + 1'b1;
        end
        if (reserve_t0 != queue_pop_t0) begin
          queue_count_q[sample_carrier] <= reserve_t0 ? queue_count_q[sample_carrier] + 1'b1 :
                                                         queue_count_q[sample_carrier] - 1'b1;
        end
      end

      // Fill
      for (int path = 0; path < PI_PATHS; path++) begin
        if (fill_valid[path]) begin
          queue_ready_q[fill_carrier[path]][queue_fill_q[fill_carrier[path]]] <= 1'b1;
          queue_fill_q[fill_carrier[path]] <= queue_fill_q[fill_carrier[path]] + 1'b1;
        end
      end

      // Queued step changes of a burst carrier end with its loop
      if (issue_t0 && loop_reset_t0) begin
        queue_head_q[sample_carrier]  <= '0;
        queue_fill_q[sample_carrier]  <= '0;
        queue_tail_q[sample_carrier]  <= '0;
        queue_count_q[sample_carrier] <= '0;
      end

      // Restart wins over everything
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          eta_q[carrier]          <= '0;
          step_valid_q[carrier]   <= 1'b0;
          on_time_next_q[carrier] <= 1'b0;
          sample_index_q[carrier] <= '0;
          queue_head_q[carrier]   <= '0;
          queue_fill_q[carrier]   <= '0;
          queue_tail_q[carrier]   <= '0;
          queue_count_q[carrier]  <= '0;
        end
      end
    end
  end

  // Queued step values, data path only
  always_ff @(posedge clk) begin
    for (int path = 0; path < PI_PATHS; path++) begin
      if (fill_valid[path]) begin
        queue_step_q[fill_carrier[path]][queue_fill_q[fill_carrier[path]]] <= fill_step[path];
      end
    end
  end

endmodule

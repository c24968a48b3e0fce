// ============================================================================
// svk_engine_norm.sv : coefficient L1-norm measurement sequencer
// ============================================================================

module svk_engine_norm
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic         [NUM_CARRIERS-1:0][1:0] regs_halfband_count,
    input logic                                 regs_engine_norm_valid,
    input svk_carrier_t                         regs_engine_norm_carrier,

    output logic         [           1:0] norm_lane_valid,
    output logic                          norm_urgent,
    output svk_carrier_t                  norm_lane_carrier,
    output logic         [STAGE_BITS-1:0] norm_lane_stage,
    output logic                          norm_matched_valid,
    output svk_carrier_t                  norm_matched_carrier,

    input logic [1:0] lane_norm_ready,
    input logic       matched_norm_ready,
    input logic [1:0] lane_norm_valid,
    input logic [1:0] lane_norm_over,
    input logic       matched_norm_valid,
    input logic       matched_norm_over,

    output logic         engine_regs_norm_valid,
    output svk_carrier_t engine_regs_norm_carrier,
    output logic         engine_regs_norm_error
);

  localparam int unsigned PATIENCE_BITS = $clog2(NORM_PATIENCE + 1);

  typedef enum logic [1:0] {
    NORM_IDLE  = 2'd0,
    NORM_ISSUE = 2'd1,
    NORM_WAIT  = 2'd2
  } norm_state_e;

  norm_state_e                      state;
  logic         [ NUM_CARRIERS-1:0] pending;
  logic         [ NUM_CARRIERS-1:0] request;
  logic         [ NUM_CARRIERS-1:0] start_clear;
  logic                             start;
  svk_carrier_t                     start_carrier;
  svk_carrier_t                     carrier;
  logic         [              1:0] halfbands;
  logic         [              1:0] issued;
  logic                             prefilter_done;
  logic                             matched_done;
  logic         [              2:0] received;
  logic         [              2:0] arriving;
  logic         [              2:0] received_next;
  logic                             error;
  logic                             error_next;
  logic                             last_issue;
  logic                             prefilter_accept;
  logic                             issue_complete;
  logic         [PATIENCE_BITS-1:0] waited;

  // ==========================================================================
  // Requests, one pending bit per carrier
  // ==========================================================================
  always_comb begin
    for (int unsigned carrier_index = 0; carrier_index < NUM_CARRIERS; carrier_index++) begin
      request[carrier_index] = regs_engine_norm_valid &&
                               (32'(regs_engine_norm_carrier) == carrier_index);
    end
  end

  always_comb begin
    start_carrier = '0;
    for (int carrier_index = NUM_CARRIERS - 1; carrier_index >= 0; carrier_index--) begin
      if (pending[carrier_index]) begin
        start_carrier = CARRIER_BITS'(carrier_index);
      end
    end
  end

  assign start = (state == NORM_IDLE) && (|pending);

  always_comb begin
    for (int unsigned carrier_index = 0; carrier_index < NUM_CARRIERS; carrier_index++) begin
      start_clear[carrier_index] = start && (32'(start_carrier) == carrier_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= (pending & ~start_clear) | request;
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================
  // HB1 to HBh and the compensator go to the carrier's lane in order, and the
  // matched-filter job goes alongside. Each waits for a free slot until the
  // measurement turns urgent.
  assign last_issue           = (issued == halfbands);
  assign norm_lane_stage      = last_issue ? STAGE_COMPENSATOR : issued;
  assign norm_lane_carrier    = carrier >> 1;
  assign norm_matched_carrier = carrier;
  assign norm_matched_valid   = (state == NORM_ISSUE) && !matched_done;
  assign norm_urgent          = (waited == PATIENCE_BITS'(NORM_PATIENCE));

  always_comb begin
    norm_lane_valid = '0;
    norm_lane_valid[carrier[0]] = (state == NORM_ISSUE) && !prefilter_done;
  end

  assign prefilter_accept = |lane_norm_ready;
  assign issue_complete   = (prefilter_done || (prefilter_accept && last_issue)) &&
                            (matched_done || matched_norm_ready);
  assign arriving = 3'(lane_norm_valid[0]) + 3'(lane_norm_valid[1]) + 3'(matched_norm_valid);

  // The answer counts the results of its own clock, which saves the clock
  // that the matched-filter issue register adds.
  assign received_next = received + arriving;
  assign error_next = error | (lane_norm_valid[0] & lane_norm_over[0]) |
                      (lane_norm_valid[1] & lane_norm_over[1]) |
                      (matched_norm_valid & matched_norm_over);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state                    <= NORM_IDLE;
      carrier                  <= '0;
      halfbands                <= '0;
      issued                   <= '0;
      prefilter_done           <= 1'b0;
      matched_done             <= 1'b0;
      waited                   <= '0;
      received                 <= '0;
      error                    <= 1'b0;
      engine_regs_norm_valid   <= 1'b0;
      engine_regs_norm_carrier <= '0;
      engine_regs_norm_error   <= 1'b0;
    end else begin
      engine_regs_norm_valid <= 1'b0;
      case (state)
        NORM_IDLE: begin
          if (start) begin
            state          <= NORM_ISSUE;
            carrier        <= start_carrier;
            halfbands      <= regs_halfband_count[start_carrier];
            issued         <= '0;
            prefilter_done <= 1'b0;
            matched_done   <= 1'b0;
            waited         <= '0;
            received       <= '0;
            error          <= 1'b0;
          end
        end
        NORM_ISSUE: begin
          if (!norm_urgent) begin
            waited <= waited + 1'b1;
          end
          if (prefilter_accept) begin
            issued <= issued + 1'b1;
            if (last_issue) begin
              prefilter_done <= 1'b1;
            end
          end
          if (matched_norm_ready) begin
            matched_done <= 1'b1;
          end
          if (issue_complete) begin
            state <= NORM_WAIT;
          end
        end
        NORM_WAIT: begin
          if (received_next == 3'(halfbands) + 3'd2) begin
            state                    <= NORM_IDLE;
            engine_regs_norm_valid   <= 1'b1;
            engine_regs_norm_carrier <= carrier;
            engine_regs_norm_error   <= error_next;
          end
        end
        default: begin
          state <= NORM_IDLE;
        end
      endcase

      // Results
      if (state != NORM_IDLE) begin
        received <= received_next;
        error    <= error_next;
      end
    end
  end

endmodule

// ============================================================================
// svk_engine_prefilter_lane.sv : prefilter job scheduler and stage buffers
// ============================================================================

module svk_engine_prefilter_lane
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned LANE_CARRIERS = 8,
    localparam int unsigned LOCAL_BITS = (LANE_CARRIERS > 1) ? $clog2(LANE_CARRIERS) : 1,
    localparam int unsigned QUEUE_LEVEL_BITS = $clog2(MATCHED_QUEUE_DEPTH + 1)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input svk_carrier_state_t [LANE_CARRIERS-1:0]      regs_state,
    input logic               [LANE_CARRIERS-1:0]      regs_restart,
    input logic               [LANE_CARRIERS-1:0][1:0] regs_halfband_count,

    input  logic                   [LANE_CARRIERS-1:0] input_lane_valid,
    output logic                   [LANE_CARRIERS-1:0] lane_input_ready,
    input  svk_engine_input_item_t [LANE_CARRIERS-1:0] input_lane_item,

    input logic                          coef_write_valid,
    input svk_carrier_t                  coef_write_carrier,
    input logic         [STAGE_BITS-1:0] coef_write_stage,
    input logic         [           2:0] coef_write_slot,
    input logic         [COEF_WIDTH-1:0] coef_write_data,

    input  logic                          norm_lane_valid,
    input  logic                          norm_lane_urgent,
    input  svk_carrier_t                  norm_lane_carrier,
    input  logic         [STAGE_BITS-1:0] norm_lane_stage,
    output logic                          lane_norm_ready,
    output logic                          lane_norm_valid,
    output logic                          lane_norm_over,

    output logic                   lane_matched_valid,
    input  logic                   matched_lane_ready,
    output svk_engine_stage_item_t lane_matched_item,

    output logic         lane_idle_issue_valid,
    output svk_carrier_t lane_idle_issue_carrier,
    output logic         lane_idle_retire_valid,
    output svk_tag_t     lane_idle_retire_tag
);

  localparam int unsigned BUFFERS = PREFILTER_STAGES - 1;
  localparam int unsigned BUFFER_POINTER_BITS = $clog2(BUFFER_DEPTH);
  localparam int unsigned CREDIT_BITS = BUFFER_COUNT_BITS + 1;

  typedef logic [BUFFER_POINTER_BITS-1:0] buffer_pointer_t;
  typedef logic [BUFFER_COUNT_BITS-1:0] buffer_count_t;

  function automatic svk_carrier_t global_carrier(input logic [LOCAL_BITS-1:0] local_carrier);
    return CARRIER_BITS'(32'(local_carrier) * 2 + LANE);
  endfunction

  // Next stage of a job: matched filter after the compensator, compensator
  // after the last halfband
  function automatic logic [STAGE_BITS-1:0] stage_dest(input logic [STAGE_BITS-1:0] stage,
                                                       input logic [1:0] halfband_count);
    if (stage == STAGE_COMPENSATOR) begin
      return DEST_MATCHED;
    end
    if (stage + 1'b1 == halfband_count) begin
      return STAGE_COMPENSATOR;
    end
    return stage + 1'b1;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  svk_sample_t [LANE_CARRIERS-1:0][BUFFERS-1:0][BUFFER_DEPTH-1:0] buffer_data;
  buffer_pointer_t [LANE_CARRIERS-1:0][BUFFERS-1:0] buffer_read;
  buffer_pointer_t [LANE_CARRIERS-1:0][BUFFERS-1:0] buffer_write;
  buffer_count_t [LANE_CARRIERS-1:0][BUFFERS-1:0] buffer_count;
  buffer_count_t [LANE_CARRIERS-1:0][BUFFERS-1:0] inflight;
  logic [QUEUE_LEVEL_BITS-1:0] compensator_inflight;
  logic [QUEUE_LEVEL_BITS-1:0] queue_level;
  logic [LOCAL_BITS-1:0] round_robin;

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  logic [LANE_CARRIERS-1:0][PREFILTER_STAGES-1:0] eligible;
  logic [LANE_CARRIERS-1:0][STAGE_BITS-1:0] carrier_stage;
  logic [LANE_CARRIERS-1:0][STAGE_BITS-1:0] carrier_dest;
  logic [LANE_CARRIERS-1:0] carrier_ready;
  logic [LANE_CARRIERS-1:0] carrier_from_input;
  svk_sample_t [LANE_CARRIERS-1:0] carrier_first;
  svk_sample_t [LANE_CARRIERS-1:0] carrier_second;
  logic matched_credit;

  assign matched_credit = (QUEUE_LEVEL_BITS + 1)'(queue_level) +
                          (QUEUE_LEVEL_BITS + 1)'(compensator_inflight) <
                          (QUEUE_LEVEL_BITS + 1)'(MATCHED_QUEUE_DEPTH);

  always_comb begin
    for (int unsigned carrier = 0; carrier < LANE_CARRIERS; carrier++) begin
      logic                         run;
      logic        [           1:0] halfbands;
      logic        [   BUFFERS-1:0] credit;
      logic        [STAGE_BITS-1:0] dest;
      logic        [STAGE_BITS-1:0] stage;
      int unsigned                  source;

      run       = regs_state[carrier].enable && !regs_restart[carrier];
      halfbands = regs_halfband_count[carrier];

      // Credit: stored plus in-flight results fit the destination buffer
      for (int unsigned step = 0; step < BUFFERS; step++) begin
        dest = stage_dest(STAGE_BITS'(step), halfbands);
        credit[step] = (CREDIT_BITS'(buffer_count[carrier][dest-1'b1]) +
                        CREDIT_BITS'(inflight[carrier][step])) < CREDIT_BITS'(BUFFER_DEPTH);
      end

      eligible[carrier][0] = run && (halfbands != 2'd0) && input_lane_valid[carrier] && credit[0];
      eligible[carrier][1] = run && (halfbands >= 2'd2) &&
                             (buffer_count[carrier][0] >= BUFFER_COUNT_BITS'(2)) && credit[1];
      eligible[carrier][2] = run && (halfbands == 2'd3) &&
                             (buffer_count[carrier][1] >= BUFFER_COUNT_BITS'(2)) && credit[2];
      eligible[carrier][3] = run && matched_credit &&
                             ((halfbands == 2'd0) ? input_lane_valid[carrier] :
                                                    (buffer_count[carrier][2] != '0));

      // Latest stage first drains a carrier's chain
      if (eligible[carrier][3]) begin
        stage = 2'd3;
      end else if (eligible[carrier][2]) begin
        stage = 2'd2;
      end else if (eligible[carrier][1]) begin
        stage = 2'd1;
      end else begin
        stage = 2'd0;
      end

      carrier_stage[carrier] = stage;
      carrier_dest[carrier] = stage_dest(stage, halfbands);
      carrier_ready[carrier] = |eligible[carrier];
      carrier_from_input[carrier] = (stage == 2'd0) || ((stage == STAGE_COMPENSATOR) &&
                                                        (halfbands == 2'd0));

      // New samples of the job, older first
      source = (stage == 2'd0) ? 0 : 32'(stage) - 1;
      if (carrier_from_input[carrier]) begin
        carrier_first[carrier]  = input_lane_item[carrier].first;
        carrier_second[carrier] = input_lane_item[carrier].second;
      end else if (stage == STAGE_COMPENSATOR) begin
        carrier_first[carrier]  = '0;
        carrier_second[carrier] = buffer_data[carrier][source][buffer_read[carrier][source]];
      end else begin
        carrier_first[carrier]  = buffer_data[carrier][source][buffer_read[carrier][source]];
        carrier_second[carrier] = buffer_data[carrier][source][buffer_read[carrier][source]+1'b1];
      end
    end
  end

  // ==========================================================================
  // Round-robin grant
  // ==========================================================================
  logic                  grant_valid;
  logic [LOCAL_BITS-1:0] grant;
  logic                  issue_valid;
  logic                  carrier_issue;

  always_comb begin
    logic found_upper;
    grant_valid = 1'b0;
    grant       = '0;
    found_upper = 1'b0;
    for (int unsigned carrier = 0; carrier < LANE_CARRIERS; carrier++) begin
      if (carrier_ready[carrier] && !grant_valid) begin
        grant_valid = 1'b1;
        grant       = LOCAL_BITS'(carrier);
      end
    end
    for (int unsigned carrier = 0; carrier < LANE_CARRIERS; carrier++) begin
      if (carrier_ready[carrier] && !found_upper && (LOCAL_BITS'(carrier) >= round_robin)) begin
        found_upper = 1'b1;
        grant       = LOCAL_BITS'(carrier);
      end
    end
  end

  // Norm jobs take slots that no carrier claims, or the next slot once urgent
  assign lane_norm_ready = norm_lane_valid && (!grant_valid || norm_lane_urgent);
  assign carrier_issue   = grant_valid && !lane_norm_ready;
  assign issue_valid     = carrier_issue || lane_norm_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin <= '0;
    end else if (carrier_issue) begin
      round_robin <= (32'(grant) == LANE_CARRIERS - 1) ? '0 : grant + 1'b1;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  svk_engine_job_t                  issue_job;
  svk_sample_t                      issue_first;
  svk_sample_t                      issue_second;
  logic            [STAGE_BITS-1:0] grant_stage;

  assign grant_stage = carrier_stage[grant];

  always_comb begin
    if (lane_norm_ready) begin
      issue_job.norm    = 1'b1;
      issue_job.carrier = norm_lane_carrier;
      issue_job.stage   = norm_lane_stage;
      issue_job.dest    = DEST_MATCHED;
      issue_job.epoch   = '0;
    end else begin
      issue_job.norm = 1'b0;
      issue_job.carrier = CARRIER_BITS'(grant);
      issue_job.stage = grant_stage;
      issue_job.dest = carrier_dest[grant];
      issue_job.epoch   = carrier_from_input[grant] ? input_lane_item[grant].epoch :
                                                      regs_state[grant].epoch;
    end
  end

  assign issue_first  = carrier_first[grant];
  assign issue_second = carrier_second[grant];

  always_comb begin
    lane_input_ready = '0;
    lane_input_ready[grant] = carrier_issue && carrier_from_input[grant];
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================
  logic                             retire_valid;
  svk_engine_job_t                  retire_job;
  svk_sample_t                      retire_sample;
  logic                             retire_norm_over;
  logic                             retire_current;
  logic            [LOCAL_BITS-1:0] retire_carrier;

  svk_engine_prefilter_datapath #(
      .LANE_CARRIERS(LANE_CARRIERS)
  ) u_datapath (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_state        (regs_state),
      .regs_restart      (regs_restart),
      .issue_valid       (issue_valid),
      .issue_job         (issue_job),
      .issue_first       (issue_first),
      .issue_second      (issue_second),
      .coef_write_valid  (coef_write_valid),
      .coef_write_carrier(coef_write_carrier),
      .coef_write_stage  (coef_write_stage),
      .coef_write_slot   (coef_write_slot),
      .coef_write_data   (coef_write_data),
      .retire_valid      (retire_valid),
      .retire_job        (retire_job),
      .retire_sample     (retire_sample),
      .retire_norm_over  (retire_norm_over)
  );

  assign retire_carrier = LOCAL_BITS'(retire_job.carrier);
  assign retire_current = regs_state[retire_carrier].enable &&
                          (regs_state[retire_carrier].epoch == retire_job.epoch);

  assign lane_norm_valid = retire_valid && retire_job.norm;
  assign lane_norm_over = retire_norm_over;

  // ==========================================================================
  // Stage buffers and credits
  // ==========================================================================
  logic          buffer_push;
  logic          queue_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy at push, read by the bound checker only
  buffer_count_t push_count;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // credits keep the queue from filling, and the bound checker asserts it
  logic          queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign buffer_push = retire_valid && !retire_job.norm && retire_current &&
                       (retire_job.dest != DEST_MATCHED);
  assign push_count = buffer_count[retire_carrier][retire_job.dest-1'b1];
  assign queue_push  = retire_valid && !retire_job.norm && retire_current &&
                       (retire_job.dest == DEST_MATCHED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_read          <= '0;
      buffer_write         <= '0;
      buffer_count         <= '0;
      inflight             <= '0;
      compensator_inflight <= '0;
    end else begin
      for (int unsigned carrier = 0; carrier < LANE_CARRIERS; carrier++) begin
        for (int unsigned index = 0; index < BUFFERS; index++) begin
          logic       push;
          logic [1:0] pop;
          logic       issue_here;
          logic       retire_here;

          push = buffer_push && (32'(retire_carrier) == carrier) &&
                 (32'(retire_job.dest) == index + 1);
          pop = '0;
          if (carrier_issue && (32'(grant) == carrier) && !carrier_from_input[carrier] &&
              (32'(grant_stage) == index + 1)) begin
            pop = (grant_stage == STAGE_COMPENSATOR) ? 2'd1 : 2'd2;
          end

          if (regs_restart[carrier]) begin
            buffer_read[carrier][index]  <= '0;
            buffer_write[carrier][index] <= '0;
            buffer_count[carrier][index] <= '0;
          end else begin
            if (push) begin
              buffer_write[carrier][index] <= buffer_write[carrier][index] + 1'b1;
            end
            buffer_read[carrier][index] <= buffer_read[carrier][index] + BUFFER_POINTER_BITS'(pop);
            buffer_count[carrier][index] <= buffer_count[carrier][index] + BUFFER_COUNT_BITS'(push) -
                                            BUFFER_COUNT_BITS'(pop);
          end

          // In-flight results per source stage survive a restart and drain
          issue_here = carrier_issue && (32'(grant) == carrier) && (32'(grant_stage) == index);
          retire_here = retire_valid && !retire_job.norm && (32'(retire_carrier) == carrier) &&
                        (32'(retire_job.stage) == index);
          if (issue_here != retire_here) begin
            inflight[carrier][index] <= issue_here ? inflight[carrier][index] + 1'b1 :
                                                     inflight[carrier][index] - 1'b1;
          end
        end
      end

      if ((carrier_issue && (grant_stage == STAGE_COMPENSATOR)) !=
          (retire_valid && !retire_job.norm && (retire_job.stage == STAGE_COMPENSATOR))) begin
        compensator_inflight <= (carrier_issue && (grant_stage == STAGE_COMPENSATOR)) ?
                                compensator_inflight + 1'b1 : compensator_inflight - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_data[retire_carrier][retire_job.dest-1'b1][buffer_write[retire_carrier][retire_job.dest-1'b1]]
          <= retire_sample;
    end
  end

  // ==========================================================================
  // Matched-filter queue
  // ==========================================================================
  svk_engine_stage_item_t queue_item;

  assign queue_item.tag.carrier = global_carrier(retire_carrier);
  assign queue_item.tag.epoch   = retire_job.epoch;
  assign queue_item.sample      = retire_sample;

  svk_fifo #(
      .WIDTH($bits(svk_engine_stage_item_t)),
      .DEPTH(MATCHED_QUEUE_DEPTH)
  ) u_matched_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (queue_item),
      .pop_valid (lane_matched_valid),
      .pop_ready (matched_lane_ready),
      .pop_data  (lane_matched_item),
      .level     (queue_level)
  );

  // ==========================================================================
  // Idle accounting events
  // ==========================================================================
  assign lane_idle_issue_valid = carrier_issue;
  assign lane_idle_issue_carrier = global_carrier(grant);
  assign lane_idle_retire_valid      = retire_valid && !retire_job.norm &&
                                       ((retire_job.dest != DEST_MATCHED) || !retire_current);
  assign lane_idle_retire_tag.carrier = global_carrier(retire_carrier);
  assign lane_idle_retire_tag.epoch = retire_job.epoch;

endmodule

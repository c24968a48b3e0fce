// ============================================================================
// svk_engine_matched_lane.sv : matched-filter issue, credits and output queue
// ============================================================================

module svk_engine_matched_lane
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned OUTPUT_LEVEL_BITS = $clog2(OUTPUT_DEPTH + 1)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0]                 regs_state,
    input logic               [NUM_CARRIERS-1:0]                 regs_restart,
    input svk_output_gain_t   [NUM_CARRIERS-1:0]                 regs_output_gain,

    input  logic                   [1:0] lane_matched_valid,
    output logic                   [1:0] matched_lane_ready,
    input  svk_engine_stage_item_t [1:0] lane_matched_item,

    input logic                               coef_write_valid,
    input svk_carrier_t                       coef_write_carrier,
    input logic         [COEF_INDEX_BITS-1:0] coef_write_slot,
    input logic         [     COEF_WIDTH-1:0] coef_write_data,

    input  logic         norm_matched_valid,
    input  logic         norm_matched_urgent,
    input  svk_carrier_t norm_matched_carrier,
    output logic         matched_norm_ready,
    output logic         matched_norm_valid,
    output logic         matched_norm_over,

    output logic         engine_timing_valid,
    input  logic         engine_timing_ready,
    output svk_mf_item_t engine_timing_item,

    output logic     matched_idle_drop_valid,
    output svk_tag_t matched_idle_drop_tag,
    output logic     matched_idle_retire_valid,
    output svk_tag_t matched_idle_retire_tag,
    output logic     matched_idle_output_valid,
    output svk_tag_t matched_idle_output_tag
);

  function automatic logic tag_current(input svk_carrier_state_t [NUM_CARRIERS-1:0] state,
                                       input svk_tag_t tag);
    return state[CARRIER_INDEX_BITS'(tag.carrier)].enable &&
           (state[CARRIER_INDEX_BITS'(tag.carrier)].epoch == tag.epoch);
  endfunction

  // ==========================================================================
  // Arbitration between the two prefilter lanes
  // ==========================================================================
  logic                   [OUTPUT_LEVEL_BITS-1:0] output_level;
  logic                   [OUTPUT_LEVEL_BITS-1:0] inflight;
  logic                                           output_credit;
  logic                   [                  1:0] head_current;
  logic                   [                  1:0] poppable;
  logic                                           prefer;
  logic                                           pick;
  logic                                           pop_valid;
  logic                                           issue_job;
  logic                                           issue_drop;
  svk_engine_stage_item_t                         pick_item;

  assign output_credit = (OUTPUT_LEVEL_BITS + 1)'(output_level) +
                         (OUTPUT_LEVEL_BITS + 1)'(inflight) <
                         (OUTPUT_LEVEL_BITS + 1)'(OUTPUT_DEPTH);

  // Stale heads are dropped without a credit
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      head_current[lane] = tag_current(regs_state, lane_matched_item[lane].tag);
      poppable[lane]     = lane_matched_valid[lane] && (output_credit || !head_current[lane]);
    end
  end

  assign pick               = poppable[prefer] ? prefer : !prefer;
  // Norm jobs take slots that no queue head claims, or the next slot once urgent
  assign matched_norm_ready = norm_matched_valid && (!(|poppable) || norm_matched_urgent);
  assign pop_valid          = !matched_norm_ready && poppable[pick];
  assign pick_item          = lane_matched_item[pick];
  assign issue_job          = pop_valid && head_current[pick];
  assign issue_drop         = pop_valid && !head_current[pick];

  always_comb begin
    matched_lane_ready       = '0;
    matched_lane_ready[pick] = pop_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer <= 1'b0;
    end else if (pop_valid) begin
      prefer <= !pick;
    end
  end

  assign matched_idle_drop_valid = issue_drop;
  assign matched_idle_drop_tag   = pick_item.tag;

  // ==========================================================================
  // Datapath
  // ==========================================================================
  logic                       datapath_issue_valid;
  svk_tag_t                   datapath_issue_tag;
  logic                       retire_valid;
  svk_tag_t                   retire_tag;
  logic signed [MF_WIDTH-1:0] retire_i;
  logic signed [MF_WIDTH-1:0] retire_q;
  logic                       retire_current;

  assign datapath_issue_valid = matched_norm_ready || issue_job;
  assign datapath_issue_tag.carrier = matched_norm_ready ? norm_matched_carrier : pick_item.tag.carrier;
  assign datapath_issue_tag.epoch = matched_norm_ready ? '0 : pick_item.tag.epoch;

  svk_engine_matched_datapath #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_datapath (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_state        (regs_state),
      .regs_restart      (regs_restart),
      .regs_output_gain  (regs_output_gain),
      .issue_valid       (datapath_issue_valid),
      .issue_norm        (matched_norm_ready),
      .issue_tag         (datapath_issue_tag),
      .issue_sample      (pick_item.sample),
      .coef_write_valid  (coef_write_valid),
      .coef_write_carrier(coef_write_carrier),
      .coef_write_slot   (coef_write_slot),
      .coef_write_data   (coef_write_data),
      .norm_valid        (matched_norm_valid),
      .norm_over         (matched_norm_over),
      .retire_valid      (retire_valid),
      .retire_tag        (retire_tag),
      .retire_i          (retire_i),
      .retire_q          (retire_q)
  );

  assign retire_current = tag_current(regs_state, retire_tag);

  assign matched_idle_retire_valid = retire_valid && !retire_current;
  assign matched_idle_retire_tag = retire_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (issue_job != retire_valid) begin
      inflight <= issue_job ? inflight + 1'b1 : inflight - 1'b1;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  svk_mf_item_t output_push_item;
  /* verilator lint_off UNUSEDSIGNAL */
  // credits keep the queue from filling, and the bound checker asserts it
  logic         output_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         output_head_valid;
  logic         output_pop;
  svk_mf_item_t output_head;
  logic         output_head_current;
  logic         output_presented;
  logic         output_head_drop;
  logic         output_push;

  assign output_push          = retire_valid && retire_current;
  assign output_push_item.tag = retire_tag;
  assign output_push_item.i   = retire_i;
  assign output_push_item.q   = retire_q;

  svk_fifo #(
      .WIDTH($bits(svk_mf_item_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(output_push),
      .push_ready(output_push_ready),
      .push_data (output_push_item),
      .pop_valid (output_head_valid),
      .pop_ready (output_pop),
      .pop_data  (output_head),
      .level     (output_level)
  );

  // A stale head is dropped before it is offered. Once offered, an item stays
  // until accepted, and svk_timing discards it by its epoch. The head is
  // checked against the run state of the previous clock to keep regs_state off
  // a path to engine_timing_valid, so a head can be offered for the first time
  // in the restart clock of its carrier and is then discarded by svk_timing.
  svk_carrier_state_t [NUM_CARRIERS-1:0] output_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_state <= '0;
    end else begin
      output_state <= regs_state;
    end
  end

  assign output_head_current = tag_current(output_state, output_head.tag);
  assign output_head_drop    = output_head_valid && !output_head_current && !output_presented;
  assign engine_timing_valid = output_head_valid && (output_head_current || output_presented);
  assign engine_timing_item  = output_head;
  assign output_pop          = (engine_timing_valid && engine_timing_ready) || output_head_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_presented <= 1'b0;
    end else begin
      output_presented <= engine_timing_valid && !engine_timing_ready;
    end
  end

  assign matched_idle_output_valid = output_pop;
  assign matched_idle_output_tag   = output_head.tag;

endmodule

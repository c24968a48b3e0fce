// ============================================================================
// svk_viterbi_acs.sv : branch metrics, 64-state ACS and best state
// ============================================================================

module svk_viterbi_acs
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH = 4,
    localparam int unsigned STEP_WIDTH = 2 * SOFT_WIDTH + 3,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned METRIC_WIDTH = metric_width(SOFT_WIDTH),
    localparam int unsigned BRANCH_WIDTH = SOFT_WIDTH + 1,
    localparam int unsigned DELTA0 = known_offset(SOFT_WIDTH)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,

    // block issue
    input  logic                                schedule_acs_issue,
    input  logic       [CARRIER_INDEX_BITS-1:0] schedule_acs_carrier,
    input  logic       [        INPUT_BITS-1:0] schedule_acs_input_base,
    input  logic       [         RING_BITS-1:0] schedule_acs_ring_base,
    input  logic                                schedule_acs_metrics_valid,
    input  logic                                schedule_acs_known,
    input  logic       [        BLOCK_BITS-1:0] schedule_acs_last_step,
    input  logic                                schedule_acs_flush,
    output logic                                acs_schedule_busy,
    output logic       [CARRIER_INDEX_BITS-1:0] acs_schedule_carrier,
    output svk_epoch_t                          acs_schedule_epoch,
    output logic                                acs_schedule_cancelled,
    output logic       [        BLOCK_BITS-1:0] acs_schedule_last_step,
    output logic                                acs_schedule_flush,

    // step reads
    output logic                          acs_input_read,
    output logic [CARRIER_INDEX_BITS-1:0] acs_input_carrier,
    output logic [        INPUT_BITS-1:0] acs_input_address,
    input  logic [        STEP_WIDTH-1:0] input_acs_step,

    // decision writes
    output logic                          acs_ring_write,
    output logic [CARRIER_INDEX_BITS-1:0] acs_ring_carrier,
    output logic [         RING_BITS-1:0] acs_ring_slot,
    output logic [              STATES:0] acs_ring_decisions,
    output logic                          acs_ring_last,

    // block end
    output logic                  acs_schedule_done,
    output logic [STATE_BITS-1:0] acs_schedule_best_state
);

  typedef logic [METRIC_WIDTH-1:0] metric_t;
  typedef logic [BRANCH_WIDTH-1:0] branch_t;

  // ==========================================================================
  // Block sequencer
  // ==========================================================================
  logic                                busy;
  logic       [CARRIER_INDEX_BITS-1:0] block_carrier;
  svk_epoch_t                          block_epoch;
  logic       [        INPUT_BITS-1:0] block_input_base;
  logic       [         RING_BITS-1:0] block_ring_base;
  logic                                block_metrics_valid;
  logic                                block_known;
  logic       [        BLOCK_BITS-1:0] block_last_step;
  logic                                block_flush;
  logic                                block_cancelled;
  logic                                read_active;
  logic       [        BLOCK_BITS-1:0] read_index;
  logic                                read_last;
  logic                                block_done;

  assign read_last = (read_index == block_last_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      read_active <= 1'b0;
      read_index  <= '0;
    end else begin
      if (schedule_acs_issue) begin
        busy <= 1'b1;
      end else if (block_done) begin
        busy <= 1'b0;
      end
      if (schedule_acs_issue) begin
        read_active <= 1'b1;
      end else if (read_last) begin
        read_active <= 1'b0;
      end
      if (read_last) begin
        read_index <= '0;
      end else if (read_active) begin
        read_index <= read_index + 1'b1;
      end
    end
  end

  // A restart of the block's carrier cancels the block whatever the epoch
  // reads, because the 2-bit epoch wraps after four restarts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cancelled <= 1'b0;
    end else if (schedule_acs_issue) begin
      block_cancelled <= regs_restart[schedule_acs_carrier];
    end else if (busy && regs_restart[block_carrier]) begin
      block_cancelled <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (schedule_acs_issue) begin
      block_carrier       <= schedule_acs_carrier;
      block_epoch         <= regs_state[schedule_acs_carrier].epoch;
      block_input_base    <= schedule_acs_input_base;
      block_ring_base     <= schedule_acs_ring_base;
      block_metrics_valid <= schedule_acs_metrics_valid;
      block_known         <= schedule_acs_known;
      block_last_step     <= schedule_acs_last_step;
      block_flush         <= schedule_acs_flush;
    end
  end

  assign acs_schedule_busy      = busy;
  assign acs_schedule_carrier   = block_carrier;
  assign acs_schedule_epoch     = block_epoch;
  assign acs_schedule_cancelled = block_cancelled;
  assign acs_schedule_last_step = block_last_step;
  assign acs_schedule_flush     = block_flush;

  // Path metrics are read at issue and held by the RAM until the next issue
  assign acs_input_read         = read_active;
  assign acs_input_carrier      = block_carrier;
  assign acs_input_address      = block_input_base + INPUT_BITS'(read_index);

  // ==========================================================================
  // Branch metrics
  // ==========================================================================
  logic                  step_valid_s1;
  logic                  step_first_s1;
  logic                  step_last_s1;
  logic [ RING_BITS-1:0] step_slot_s1;
  logic                  step_change;
  logic                  step_x_present;
  logic [SOFT_WIDTH-1:0] step_x_value;
  logic                  step_y_present;
  logic [SOFT_WIDTH-1:0] step_y_value;
  logic [SOFT_WIDTH-1:0] x_offset;
  logic [SOFT_WIDTH-1:0] y_offset;
  logic [SOFT_WIDTH-1:0] x_cost         [2];
  logic [SOFT_WIDTH-1:0] y_cost         [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
    end else begin
      step_valid_s1 <= read_active;
    end
  end

  always_ff @(posedge clk) begin
    if (read_active) begin
      step_first_s1 <= (read_index == '0);
      step_last_s1  <= read_last;
      step_slot_s1  <= block_ring_base + RING_BITS'(read_index);
    end
  end

  assign {step_change, step_x_present, step_x_value, step_y_present, step_y_value} = input_acs_step;

  // Offset binary m = v + 2^(S-1). Cost of bit 1 is m, of bit 0 is 2^S - 1 - m, erasure costs 0.
  assign x_offset = {~step_x_value[SOFT_WIDTH-1], step_x_value[SOFT_WIDTH-2:0]};
  assign y_offset = {~step_y_value[SOFT_WIDTH-1], step_y_value[SOFT_WIDTH-2:0]};
  assign x_cost[0] = step_x_present ? ~x_offset : '0;
  assign x_cost[1] = step_x_present ? x_offset : '0;
  assign y_cost[0] = step_y_present ? ~y_offset : '0;
  assign y_cost[1] = step_y_present ? y_offset : '0;

  logic                    step_valid_s2;
  logic                    step_last_s2;
  logic    [RING_BITS-1:0] step_slot_s2;
  logic                    step_change_s2;
  branch_t [          3:0] branch_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s2 <= 1'b0;
      step_last_s2  <= 1'b0;
    end else begin
      step_valid_s2 <= step_valid_s1;
      step_last_s2  <= step_valid_s1 && step_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      step_slot_s2   <= step_slot_s1;
      step_change_s2 <= step_change;
      for (int label = 0; label < 4; label++) begin
        branch_s2[label] <= BRANCH_WIDTH'(x_cost[label[1]]) + BRANCH_WIDTH'(y_cost[label[0]]);
      end
    end
  end

  // ==========================================================================
  // Add-compare-select
  // ==========================================================================
  metric_t [STATES-1:0] metric;
  metric_t [STATES-1:0] metric_next;
  logic    [STATES-1:0] decision;
  logic [STATES*METRIC_WIDTH-1:0] metric_load;
  metric_t [STATES-1:0] metric_known;

  always_comb begin
    metric_known    = {STATES{METRIC_WIDTH'(DELTA0)}};
    metric_known[0] = '0;
  end

  // Survivor from predecessor bit 1 only when it is strictly smaller, compared modulo 2^W
  for (genvar s = 0; s < STATES; s++) begin : g_state
    localparam int unsigned PREDECESSOR = (s * 2) % STATES;
    localparam logic [1:0] LABEL0 = branch_label(STATE_BITS'(s), 1'b0);
    localparam logic [1:0] LABEL1 = branch_label(STATE_BITS'(s), 1'b1);
    metric_t candidate0;
    metric_t candidate1;
    metric_t difference;

    assign candidate0 = metric[PREDECESSOR] + METRIC_WIDTH'(branch_s2[LABEL0]);
    assign candidate1 = metric[PREDECESSOR+1] + METRIC_WIDTH'(branch_s2[LABEL1]);
    assign difference = candidate1 - candidate0;
    assign decision[s] = difference[METRIC_WIDTH-1];
    assign metric_next[s] = decision[s] ? candidate1 : candidate0;
  end

  // The context word is loaded in the clock before the first step, so the
  // RAM output never feeds the add-compare-select path. A burst starts from
  // the known state 0.
  always_ff @(posedge clk) begin
    if (step_valid_s1 && step_first_s1) begin
      if (block_known) begin
        metric <= metric_known;
      end else begin
        metric <= block_metrics_valid ? metric_load : '0;
      end
    end else if (step_valid_s2) begin
      metric <= metric_next;
    end
  end

  // Decision word with the step resolution change on top
  logic                 ring_write_s3;
  logic [RING_BITS-1:0] ring_slot_s3;
  logic [     STATES:0] ring_decisions_s3;
  logic                 final_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_s3 <= 1'b0;
      final_s3      <= 1'b0;
    end else begin
      ring_write_s3 <= step_valid_s2;
      final_s3      <= step_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s2) begin
      ring_slot_s3      <= step_slot_s2;
      ring_decisions_s3 <= {step_change_s2, decision};
    end
  end

  assign acs_ring_write     = ring_write_s3;
  assign acs_ring_carrier   = block_carrier;
  assign acs_ring_slot      = ring_slot_s3;
  assign acs_ring_decisions = ring_decisions_s3;
  assign acs_ring_last      = final_s3;

  // ==========================================================================
  // Path metric context
  // ==========================================================================
  logic metrics_current;

  assign metrics_current = regs_state[block_carrier].enable &&
                           (regs_state[block_carrier].epoch == block_epoch) && !block_cancelled &&
                           !regs_restart[block_carrier];

  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH (STATES * METRIC_WIDTH),
      .BYPASS(1'b0)
  ) u_metrics (
      .clk          (clk),
      .write_enable (final_s3 && metrics_current),
      .write_address(block_carrier),
      .write_data   (metric),
      .read_enable  (schedule_acs_issue),
      .read_address (schedule_acs_carrier),
      .read_data    (metric_load)
  );

  // ==========================================================================
  // Best state, three compare stages
  // ==========================================================================
  function automatic logic metric_less(input metric_t a, input metric_t b);
    metric_t difference;
    difference = a - b;
    return difference[METRIC_WIDTH-1];
  endfunction

  metric_t [          15:0]                 tree_metric_a;
  logic    [          15:0][STATE_BITS-1:0] tree_state_a;
  metric_t [           3:0]                 tree_metric_b;
  logic    [           3:0][STATE_BITS-1:0] tree_state_b;
  logic                                     tree_valid_a;
  logic                                     tree_valid_b;
  logic                                     tree_valid_c;
  logic    [STATE_BITS-1:0]                 best_state;

  // Ties go to the lower state
  always_ff @(posedge clk) begin
    if (final_s3) begin
      for (int group = 0; group < 16; group++) begin
        metric_t                  low_metric;
        logic    [STATE_BITS-1:0] low_state;
        metric_t                  high_metric;
        logic    [STATE_BITS-1:0] high_state;
        low_metric = metric[4*group];
        low_state  = STATE_BITS'(4 * group);
        if (metric_less(metric[4*group+1], low_metric)) begin
          low_metric = metric[4*group+1];
          low_state  = STATE_BITS'(4 * group + 1);
        end
        high_metric = metric[4*group+2];
        high_state  = STATE_BITS'(4 * group + 2);
        if (metric_less(metric[4*group+3], high_metric)) begin
          high_metric = metric[4*group+3];
          high_state  = STATE_BITS'(4 * group + 3);
        end
        if (metric_less(high_metric, low_metric)) begin
          low_metric = high_metric;
          low_state  = high_state;
        end
        tree_metric_a[group] <= low_metric;
        tree_state_a[group]  <= low_state;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_a) begin
      for (int group = 0; group < 4; group++) begin
        metric_t                  low_metric;
        logic    [STATE_BITS-1:0] low_state;
        metric_t                  high_metric;
        logic    [STATE_BITS-1:0] high_state;
        low_metric = tree_metric_a[4*group];
        low_state  = tree_state_a[4*group];
        if (metric_less(tree_metric_a[4*group+1], low_metric)) begin
          low_metric = tree_metric_a[4*group+1];
          low_state  = tree_state_a[4*group+1];
        end
        high_metric = tree_metric_a[4*group+2];
        high_state  = tree_state_a[4*group+2];
        if (metric_less(tree_metric_a[4*group+3], high_metric)) begin
          high_metric = tree_metric_a[4*group+3];
          high_state  = tree_state_a[4*group+3];
        end
        if (metric_less(high_metric, low_metric)) begin
          low_metric = high_metric;
          low_state  = high_state;
        end
        tree_metric_b[group] <= low_metric;
        tree_state_b[group]  <= low_state;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_b) begin
      metric_t                  low_metric;
      logic    [STATE_BITS-1:0] low_state;
      metric_t                  high_metric;
      logic    [STATE_BITS-1:0] high_state;
      low_metric = tree_metric_b[0];
      low_state  = tree_state_b[0];
      if (metric_less(tree_metric_b[1], low_metric)) begin
        low_metric = tree_metric_b[1];
        low_state  = tree_state_b[1];
      end
      high_metric = tree_metric_b[2];
      high_state  = tree_state_b[2];
      if (metric_less(tree_metric_b[3], high_metric)) begin
        high_metric = tree_metric_b[3];
        high_state  = tree_state_b[3];
      end
      if (metric_less(high_metric, low_metric)) begin
        low_state = high_state;
      end
      best_state <= low_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_a <= 1'b0;
      tree_valid_b <= 1'b0;
      tree_valid_c <= 1'b0;
    end else begin
      tree_valid_a <= final_s3;
      tree_valid_b <= tree_valid_a;
      tree_valid_c <= tree_valid_b;
    end
  end

  assign block_done              = tree_valid_c;
  assign acs_schedule_done       = tree_valid_c;
  assign acs_schedule_best_state = best_state;

endmodule

// ============================================================================
// svk_viterbi_input.sv : step assembly and per-carrier input buffers
// ============================================================================

module svk_viterbi_input
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH = 4,
    localparam int unsigned STEP_WIDTH = 2 * SOFT_WIDTH + 3,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned BUFFER_ADDRESS_BITS = $clog2(NUM_CARRIERS * INPUT_STEPS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input  logic               resolver_viterbi_valid,
    output logic               resolver_viterbi_ready,
    input  svk_code_bit_item_t resolver_viterbi_item,

    // block issue
    output logic [      NUM_CARRIERS-1:0] input_schedule_eligible,
    input  logic                          schedule_input_issue,
    input  logic [CARRIER_INDEX_BITS-1:0] schedule_input_carrier,
    output logic [        INPUT_BITS-1:0] input_acs_base,
    output logic [        BLOCK_BITS-1:0] input_acs_last_step,
    output logic                          input_acs_start,
    output logic                          input_acs_flush,

    // block reads
    input  logic                          acs_input_read,
    input  logic [CARRIER_INDEX_BITS-1:0] acs_input_carrier,
    input  logic [        INPUT_BITS-1:0] acs_input_address,
    output logic [        STEP_WIDTH-1:0] input_acs_step,

    output logic [NUM_CARRIERS-1:0] input_regs_idle
);

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  logic           [      NUM_CARRIERS-1:0][      INPUT_BITS-1:0] write_pointer;
  logic           [      NUM_CARRIERS-1:0][      INPUT_BITS-1:0] read_pointer;
  logic           [      NUM_CARRIERS-1:0][INPUT_LEVEL_BITS-1:0] level;
  logic           [      NUM_CARRIERS-1:0]                       held_valid;
  logic           [      NUM_CARRIERS-1:0][      SOFT_WIDTH-1:0] held_value;
  logic           [      NUM_CARRIERS-1:0]                       held_change;
  logic           [      NUM_CARRIERS-1:0]                       held_start;

  // Burst boundaries in the buffer, at most one start and one end a carrier
  logic           [      NUM_CARRIERS-1:0][      BLOCK_BITS-1:0] burst_index;
  logic           [      NUM_CARRIERS-1:0]                       start_pending;
  logic           [      NUM_CARRIERS-1:0][      INPUT_BITS-1:0] start_address;
  logic           [      NUM_CARRIERS-1:0]                       end_pending;
  logic           [      NUM_CARRIERS-1:0][      INPUT_BITS-1:0] flush_address;
  logic           [      NUM_CARRIERS-1:0][      BLOCK_BITS-1:0] flush_last_step;
  logic           [      NUM_CARRIERS-1:0]                       start_ready;
  logic           [      NUM_CARRIERS-1:0]                       burst_carrier;
  logic           [      NUM_CARRIERS-1:0]                       flush_ready;

  // ==========================================================================
  // Item decode
  // ==========================================================================
  logic           [CARRIER_INDEX_BITS-1:0]                       item_carrier;
  logic                                                          item_current;
  logic                                                          item_full;
  logic                                                          item_take;
  logic                                                          item_fire;
  logic                                                          item_hold;
  logic                                                          item_step;
  logic                                                          item_is_x;
  logic                                                          item_in_period;
  logic                                                          item_burst;
  logic           [        SOFT_WIDTH-1:0]                       item_value;
  svk_code_rate_e                                                item_rate;
  logic           [ PUNCTURE_POS_BITS-1:0]                       item_position;

  assign item_carrier = CARRIER_INDEX_BITS'(resolver_viterbi_item.tag.carrier);
  assign item_current   = regs_state[item_carrier].enable &&
                          (resolver_viterbi_item.tag.epoch == regs_state[item_carrier].epoch);
  assign item_full = (level[item_carrier] == INPUT_LEVEL_BITS'(INPUT_STEPS));
  assign item_rate = regs_config[item_carrier].code_rate;
  assign item_position = resolver_viterbi_item.position;
  assign item_value = resolver_viterbi_item.value[SOFT_WIDTH-1:0];
  assign item_burst = burst_carrier[item_carrier];

  // Positions past the period of the rate are dropped
  always_comb begin
    item_in_period = 1'b0;
    item_is_x      = 1'b0;
    unique case (item_rate)
      RATE_1_2: item_in_period = (item_position < 3'd2);
      RATE_2_3: item_in_period = (item_position < 3'd3);
      RATE_3_4: begin
        item_in_period = (item_position < 3'd4);
        item_is_x      = (item_position == 3'd3);
      end
      RATE_5_6: begin
        item_in_period = (item_position < 3'd6);
        item_is_x      = (item_position == 3'd3) || (item_position == 3'd5);
      end
      RATE_7_8: begin
        item_in_period = 1'b1;
        item_is_x      = (item_position == 3'd5) || (item_position == 3'd7);
      end
      default:  item_in_period = 1'b0;
    endcase
  end

  assign resolver_viterbi_ready = !item_current || !item_full;
  assign item_take = resolver_viterbi_valid && resolver_viterbi_ready && item_current &&
                     item_in_period;
  assign item_fire = item_take && !regs_restart[item_carrier];
  assign item_hold = item_take && (item_position == '0);
  assign item_step = item_fire && (item_position != '0);

  // ==========================================================================
  // Step write, one register stage ahead of the buffer
  // ==========================================================================
  logic                                write_valid_s1;
  logic       [CARRIER_INDEX_BITS-1:0] write_carrier_s1;
  svk_epoch_t                          write_epoch_s1;
  logic       [        INPUT_BITS-1:0] write_address_s1;
  logic       [        STEP_WIDTH-1:0] write_step_s1;
  logic       [        STEP_WIDTH-1:0] item_step_word;
  logic                                step_x_present;
  logic       [        SOFT_WIDTH-1:0] step_x_value;
  logic                                step_y_present;
  logic       [        SOFT_WIDTH-1:0] step_y_value;
  logic                                step_change;
  logic                                step_start;
  logic                                step_last;
  logic       [        BLOCK_BITS-1:0] step_index;

  // A held X1 passes its marks to the next item, also when that item discards it
  assign step_change = resolver_viterbi_item.resolution_change ||
                       (held_valid[item_carrier] && held_change[item_carrier]);
  assign step_start = (item_burst && resolver_viterbi_item.burst_start) ||
                      (held_valid[item_carrier] && held_start[item_carrier]);
  assign step_last = item_burst && resolver_viterbi_item.burst_last;

  // Step index within the burst, modulo the block length
  assign step_index = step_start ? '0 : burst_index[item_carrier];

  // Position 1 pairs with the held X1, any other position stands alone
  always_comb begin
    step_x_present = 1'b0;
    step_x_value   = '0;
    step_y_present = 1'b0;
    step_y_value   = '0;
    if (item_position == 3'd1) begin
      step_x_present = held_valid[item_carrier];
      step_x_value   = held_value[item_carrier];
      step_y_present = 1'b1;
      step_y_value   = item_value;
    end else if (item_is_x) begin
      step_x_present = 1'b1;
      step_x_value   = item_value;
    end else begin
      step_y_present = 1'b1;
      step_y_value   = item_value;
    end
  end

  assign item_step_word = {step_change, step_x_present, step_x_value, step_y_present, step_y_value};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
    end else begin
      write_valid_s1 <= item_step;
    end
  end

  always_ff @(posedge clk) begin
    if (item_step) begin
      write_carrier_s1 <= item_carrier;
      write_epoch_s1   <= resolver_viterbi_item.tag.epoch;
      write_address_s1 <= write_pointer[item_carrier];
      write_step_s1    <= item_step_word;
    end
  end

  // ==========================================================================
  // Pointers, levels and the held X1
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] issue_select;

  always_comb begin
    issue_select = '0;
    if (schedule_input_issue) begin
      issue_select[schedule_input_carrier] = 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic                   item_here;
    logic                   step_here;
    logic [LENGTH_BITS-1:0] block_length;

    // Restart wins in these flops, so the item is taken here without the
    // restart term, which keeps the restart inputs off the level adders
    assign item_here = item_take && (item_carrier == CARRIER_INDEX_BITS'(c));
    assign step_here = item_here && (item_position != '0);
    assign burst_carrier[c] = regs_config[c].burst_mode;

    // A burst's blocks are counted from its first step, so its last block
    // starts exactly at a read position
    assign start_ready[c] = start_pending[c] && (read_pointer[c] == start_address[c]);
    assign flush_ready[c] = end_pending[c] && (read_pointer[c] == flush_address[c]);
    assign block_length = flush_ready[c] ? LENGTH_BITS'(flush_last_step[c]) + 1'b1 :
                                           LENGTH_BITS'(BLOCK_STEPS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer[c] <= '0;
        read_pointer[c]  <= '0;
        level[c]         <= '0;
        held_valid[c]    <= 1'b0;
      end else if (regs_restart[c]) begin
        write_pointer[c] <= '0;
        read_pointer[c]  <= '0;
        level[c]         <= '0;
        held_valid[c]    <= 1'b0;
      end else begin
        if (step_here) begin
          write_pointer[c] <= write_pointer[c] + 1'b1;
        end
        if (issue_select[c]) begin
          read_pointer[c] <= read_pointer[c] + INPUT_BITS'(block_length);
        end
        if (step_here || issue_select[c]) begin
          level[c] <= level[c] + INPUT_LEVEL_BITS'(step_here) -
                      (issue_select[c] ? INPUT_LEVEL_BITS'(block_length) : '0);
        end
        if (item_here) begin
          held_valid[c] <= item_hold;
        end
      end
    end

    // Burst boundaries. A new mark wins over the issue that takes the old one.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_index[c]   <= '0;
        start_pending[c] <= 1'b0;
        end_pending[c]   <= 1'b0;
      end else if (regs_restart[c]) begin
        burst_index[c]   <= '0;
        start_pending[c] <= 1'b0;
        end_pending[c]   <= 1'b0;
      end else begin
        if (step_here) begin
          burst_index[c] <= step_index + 1'b1;
        end
        if (step_here && step_start) begin
          start_pending[c] <= 1'b1;
        end else if (issue_select[c] && start_ready[c]) begin
          start_pending[c] <= 1'b0;
        end
        if (step_here && step_last) begin
          end_pending[c] <= 1'b1;
        end else if (issue_select[c] && flush_ready[c]) begin
          end_pending[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (item_here && item_hold) begin
        held_value[c]  <= item_value;
        held_change[c] <= step_change;
        held_start[c]  <= step_start;
      end
      if (step_here && step_start) begin
        start_address[c] <= write_pointer[c];
      end
      if (step_here && step_last) begin
        flush_address[c]   <= write_pointer[c] - INPUT_BITS'(step_index);
        flush_last_step[c] <= step_index;
      end
    end

    assign input_schedule_eligible[c] = regs_state[c].enable && !regs_restart[c] &&
                                        ((level[c] >= INPUT_LEVEL_BITS'(BLOCK_STEPS)) || flush_ready[c]);
    assign input_regs_idle[c] = !(write_valid_s1 && (write_carrier_s1 == CARRIER_INDEX_BITS'(c)) &&
                                  (write_epoch_s1 != regs_state[c].epoch));
  end

  assign input_acs_base = read_pointer[schedule_input_carrier];
  assign input_acs_start = start_ready[schedule_input_carrier];
  assign input_acs_flush = flush_ready[schedule_input_carrier];
  assign input_acs_last_step = flush_ready[schedule_input_carrier] ?
                               flush_last_step[schedule_input_carrier] : BLOCK_BITS'(BLOCK_STEPS - 1);

  // ==========================================================================
  // Buffer memory, carrier-major
  // ==========================================================================
  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS * INPUT_STEPS),
      .WIDTH (STEP_WIDTH),
      .BYPASS(1'b0)
  ) u_buffer (
      .clk          (clk),
      .write_enable (write_valid_s1),
      .write_address(BUFFER_ADDRESS_BITS'({write_carrier_s1, write_address_s1})),
      .write_data   (write_step_s1),
      .read_enable  (acs_input_read),
      .read_address (BUFFER_ADDRESS_BITS'({acs_input_carrier, acs_input_address})),
      .read_data    (input_acs_step)
  );

endmodule

// ============================================================================
// svk_framer_deinterleave.sv : descrambler and shared-SRAM deinterleaver
// ============================================================================

module svk_framer_deinterleave
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,

    input  logic             queue_deinterleave_valid,
    output logic             queue_deinterleave_ready,
    input  svk_framer_byte_t queue_deinterleave_item,

    output logic           deinterleave_output_valid,
    input  logic           deinterleave_output_room,
    output svk_byte_item_t deinterleave_output_item,

    output logic     deinterleave_holding,
    output svk_tag_t deinterleave_holding_tag
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned MEMORY_DEPTH = NUM_CARRIERS * CARRIER_MEMORY;
  localparam int unsigned ADDRESS_BITS = $clog2(MEMORY_DEPTH);
  localparam branch_t LAST_BRANCH = branch_t'(BRANCHES - 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;
  typedef logic [ADDRESS_BITS-1:0] address_t;

  typedef struct packed {
    logic [SCRAMBLER_BITS-1:0] scrambler;
    branch_t                   branch;
    logic [PERIOD_BITS-1:0]    period;
  } svk_framer_lane_t;

  // Branch tables, one entry per branch that owns cells
  function automatic address_t base_of(input branch_t branch);
    address_t base;
    base = '0;
    for (int unsigned index = 0; index < BRANCHES - 1; index++) begin
      if (branch == branch_t'(index)) begin
        base = address_t'(branch_base(index));
      end
    end
    return base;
  endfunction

  function automatic pointer_t last_cell_of(input branch_t branch);
    pointer_t last_cell;
    last_cell = '0;
    for (int unsigned index = 0; index < BRANCHES - 1; index++) begin
      if (branch == branch_t'(index)) begin
        last_cell = pointer_t'(branch_length(index) - 1);
      end
    end
    return last_cell;
  endfunction

  // ==========================================================================
  // Issue: one byte per two clocks, read then write on the single port
  // ==========================================================================
  logic                                                issue;
  logic                                                write_phase;
  svk_framer_byte_t                                    item;
  carrier_index_t                                      carrier;
  logic                                                current;
  svk_framer_lane_t [  NUM_CARRIERS-1:0]               lanes;
  pointer_t         [  NUM_CARRIERS-1:0][BRANCHES-2:0] pointers;
  svk_framer_lane_t                                    lane_now;
  svk_framer_lane_t                                    lane_next;
  branch_t                                             branch;
  branch_t                                             branch_cell;
  pointer_t                                            pointer;
  logic             [SCRAMBLER_BITS+7:0]               scrambled;
  logic             [               7:0]               plain;
  address_t                                            address;
  logic                                                uses_memory;

  assign item = queue_deinterleave_item;
  assign carrier = item.tag.carrier[CARRIER_INDEX_BITS-1:0];
  assign current = regs_state[carrier].enable && (regs_state[carrier].epoch == item.tag.epoch) &&
                   !regs_restart[carrier];

  // Stale bytes leave the queue without a memory access
  assign issue = queue_deinterleave_valid && !write_phase && deinterleave_output_room;
  assign queue_deinterleave_ready = issue;

  always_comb begin
    lane_now  = lanes[carrier];
    lane_next = lane_now;
    if (item.start) begin
      lane_now.branch = '0;
      lane_now.period = '0;
    end
    // A burst has no interleaver, so its bytes all take the bypass branch
    branch = item.burst ? LAST_BRANCH : item.sync ? '0 : lane_now.branch;

    // Descrambler: sync bytes pass in clear, the group start reloads the seed
    scrambled = scrambler_byte(lane_now.scrambler);
    if (item.sync) begin
      plain               = item.data;
      lane_next.scrambler = item.group_start ? SCRAMBLER_SEED : scrambled[SCRAMBLER_BITS+7:8];
    end else begin
      plain               = item.data ^ scrambled[7:0];
      lane_next.scrambler = scrambled[SCRAMBLER_BITS+7:8];
    end

    lane_next.branch = (branch == LAST_BRANCH) ? '0 : branch + 1'b1;
    if (item.start) begin
      lane_next.period = '0;
    end else if (item.sync && lane_now.period != PERIOD_BITS'(FILL_PERIODS)) begin
      lane_next.period = lane_now.period + 1'b1;
    end else begin
      lane_next.period = lane_now.period;
    end

    uses_memory = (branch != LAST_BRANCH);
    branch_cell = uses_memory ? branch : '0;
    pointer     = pointers[carrier][branch_cell];
    address     = address_t'(carrier * CARRIER_MEMORY) + base_of(branch) + address_t'(pointer);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_phase <= 1'b0;
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        lanes[lane].period <= '0;
        lanes[lane].branch <= '0;
      end
    end else begin
      write_phase <= issue && current && uses_memory;
      if (issue && current) begin
        lanes[carrier] <= lane_next;
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          lanes[lane].period <= '0;
          lanes[lane].branch <= '0;
        end
      end
    end
  end

  // Cell pointers must stay inside their branch, so they are control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointers <= '0;
    end else begin
      if (issue && current && uses_memory) begin
        pointers[carrier][branch_cell] <= (pointer == last_cell_of(branch)) ? '0 : pointer + 1'b1;
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          pointers[lane] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Memory and result
  // ==========================================================================
  logic                 valid_d1;
  logic                 memory_d1;
  logic                 deliver_d1;
  logic           [7:0] plain_d1;
  address_t             address_d1;
  svk_byte_item_t       result_d1;
  logic           [7:0] read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else begin
      valid_d1 <= issue && current;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      memory_d1       <= uses_memory;
      deliver_d1      <= item.burst || (lane_next.period == PERIOD_BITS'(FILL_PERIODS));
      plain_d1        <= plain;
      address_d1      <= address;
      result_d1.tag   <= item.tag;
      result_d1.first <= item.sync;
      result_d1.data  <= '0;
    end
  end

  svk_ram_1rw #(
      .DEPTH(MEMORY_DEPTH),
      .WIDTH(8)
  ) u_memory (
      .clk         (clk),
      .enable      ((issue && current && uses_memory) || write_phase),
      .write_enable(write_phase),
      .address     (write_phase ? address_d1 : address),
      .write_data  (plain_d1),
      .read_data   (read_data)
  );

  always_comb begin
    deinterleave_output_item      = result_d1;
    deinterleave_output_item.data = memory_d1 ? read_data : plain_d1;
  end

  assign deinterleave_output_valid = valid_d1 && deliver_d1;
  assign deinterleave_holding      = valid_d1;
  assign deinterleave_holding_tag  = result_d1.tag;

endmodule

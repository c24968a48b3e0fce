// ============================================================================
// svk_carrier_output.sv : carrier output queue and idle report
// ============================================================================

module svk_carrier_output
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned OUTPUT_DEPTH = 9,
    parameter int unsigned STAGES       = 7,
    parameter int unsigned INPUT_SLOTS  = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  svk_carrier_state_t   [NUM_CARRIERS-1:0] regs_state,
    input  logic                 [NUM_CARRIERS-1:0] regs_restart,
    input  logic                 [ INPUT_SLOTS-1:0] input_slot_valid,
    input  svk_tag_t             [ INPUT_SLOTS-1:0] input_slot_tag,
    input  logic                                    accept_valid,
    input  svk_tag_t                                accept_tag,
    input  svk_carrier_control_t [        STAGES:1] control,
    input  logic                 [NUM_CARRIERS-1:0] soft_stale,
    input  logic                                    push_valid,
    input  svk_soft_item_t                          push_item,
    output logic                                    carrier_resolver_valid,
    input  logic                                    carrier_resolver_ready,
    output svk_soft_item_t                          carrier_resolver_item,
    output logic                                    credit_ok,
    output logic                 [NUM_CARRIERS-1:0] carrier_regs_idle
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned LEVEL_BITS = $clog2(OUTPUT_DEPTH + 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // The issue credit keeps the queue from being full at a push, so push_ready
  // is only watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  output_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  output_pop;
  logic [LEVEL_BITS-1:0] output_level;
  logic [LEVEL_BITS-1:0] inflight_items;

  svk_fifo #(
      .WIDTH($bits(svk_soft_item_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(push_valid),
      .push_ready(output_push_ready),
      .push_data (push_item),
      .pop_valid (carrier_resolver_valid),
      .pop_ready (carrier_resolver_ready),
      .pop_data  (carrier_resolver_item),
      .level     (output_level)
  );

  assign output_pop = carrier_resolver_valid && carrier_resolver_ready;

  // Room for the item at issue and every item under way, so a push never
  // meets a full queue
  always_comb begin
    inflight_items = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      inflight_items = inflight_items + LEVEL_BITS'(control[stage].valid);
    end
  end

  assign credit_ok = (output_level + inflight_items) < LEVEL_BITS'(OUTPUT_DEPTH);

  // ==========================================================================
  // Queued and stale counts
  // ==========================================================================
  // Items of a carrier in the queue, and how many of them precede its last
  // restart. The queue keeps order, so the old items leave first.
  logic   [NUM_CARRIERS-1:0][LEVEL_BITS-1:0] queued_items;
  logic   [NUM_CARRIERS-1:0][LEVEL_BITS-1:0] stale_items;
  index_t                                    pop_carrier;
  index_t                                    push_carrier;

  assign pop_carrier  = carrier_index(carrier_resolver_item.tag.carrier);
  assign push_carrier = carrier_index(push_item.tag.carrier);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_queued
    logic push_here;
    logic pop_here;

    assign push_here = push_valid && (push_carrier == index_t'(c));
    assign pop_here  = output_pop && (pop_carrier == index_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_items[c] <= '0;
        stale_items[c]  <= '0;
      end else begin
        if (push_here != pop_here) begin
          queued_items[c] <= push_here ? queued_items[c] + 1'b1 : queued_items[c] - 1'b1;
        end
        if (regs_restart[c]) begin
          stale_items[c] <= queued_items[c] - LEVEL_BITS'(pop_here);
        end else if (pop_here && (stale_items[c] != '0)) begin
          stale_items[c] <= stale_items[c] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Idle report
  // ==========================================================================
  // Idle is registered to keep regs_state and the input item off a path to an
  // output. It counts the symbol accepted in the clock, which is held in the
  // next, and the registers ignore it in the restart clock and the one after.
  localparam int unsigned HELD_ITEMS = STAGES + INPUT_SLOTS + 1;

  logic     [  HELD_ITEMS-1:0] held_valid;
  svk_tag_t [  HELD_ITEMS-1:0] held_tag;
  logic     [NUM_CARRIERS-1:0] idle_next;

  always_comb begin
    held_valid[INPUT_SLOTS-1:0] = input_slot_valid;
    held_tag[INPUT_SLOTS-1:0]   = input_slot_tag;
    held_valid[INPUT_SLOTS]     = accept_valid;
    held_tag[INPUT_SLOTS]       = accept_tag;
    for (int stage = 1; stage <= STAGES; stage++) begin
      held_valid[INPUT_SLOTS+stage] = control[stage].valid;
      held_tag[INPUT_SLOTS+stage]   = control[stage].tag;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      idle_next[c] = (stale_items[c] == '0) && !soft_stale[c];
      for (int item = 0; item < HELD_ITEMS; item++) begin
        if (held_valid[item] && (carrier_index(
                held_tag[item].carrier
            ) == index_t'(c)) && (held_tag[item].epoch != regs_state[c].epoch)) begin
          idle_next[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_regs_idle <= '1;
    end else begin
      carrier_regs_idle <= idle_next;
    end
  end

endmodule

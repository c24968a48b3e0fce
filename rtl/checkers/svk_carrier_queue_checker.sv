// ============================================================================
// svk_carrier_queue_checker.sv : carrier input queue order and issue checks
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_carrier_queue_checker
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    parameter  int unsigned DEPTH              = NUM_CARRIERS + 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0] regs_state,
    input logic                                        push_valid,
    input logic                                        push_ready,
    input svk_carrier_input_t                          push_item,
    input logic               [      NUM_CARRIERS-1:0] carrier_free,
    input logic                                        pop_valid,
    input logic                                        pop_ready,
    input svk_carrier_input_t                          pop_item,
    input logic               [CARRIER_INDEX_BITS-1:0] pop_carrier,
    input logic               [             DEPTH-1:0] slot_valid,
    input svk_carrier_input_t [             DEPTH-1:0] slot_item,
    input logic               [             DEPTH-1:0] entry_write,
    input logic               [             DEPTH-1:0] entry_select
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Arrival order of every entry
  // ==========================================================================
  // The checker stamps each entry with a count of accepted items, so order
  // is judged without the queue's own age and carrier matrices.
  logic               [     31:0]       accepted_count;
  logic               [DEPTH-1:0][31:0] stamp;
  index_t             [DEPTH-1:0]       slot_carrier;
  logic               [DEPTH-1:0]       slot_current;
  logic               [DEPTH-1:0]       slot_first;
  logic               [DEPTH-1:0]       slot_ready;
  logic               [DEPTH-1:0]       selected_oldest;
  logic               [     31:0]       selected_stamp;
  svk_carrier_input_t                   selected_item;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count <= '0;
    end else if (push_valid && push_ready) begin
      accepted_count <= accepted_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_write[entry]) begin
        stamp[entry] <= accepted_count;
      end
    end
  end

  always_comb begin
    selected_stamp = '0;
    selected_item  = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      slot_carrier[entry] = carrier_index(slot_item[entry].symbol.tag.carrier);
      slot_current[entry] = slot_valid[entry] &&
          !is_stale(slot_item[entry].symbol.tag, regs_state[slot_carrier[entry]]);
      if (entry_select[entry]) begin
        selected_stamp = stamp[entry];
        selected_item  = slot_item[entry];
      end
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      slot_first[entry] = slot_valid[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (slot_valid[other] && (slot_carrier[other] == slot_carrier[entry]) &&
            (stamp[other] < stamp[entry])) begin
          slot_first[entry] = 1'b0;
        end
      end
      slot_ready[entry] = slot_first[entry] && carrier_free[slot_carrier[entry]];
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      selected_oldest[entry] = !slot_ready[entry] || (stamp[entry] >= selected_stamp);
    end
  end

  // ==========================================================================
  // Take
  // ==========================================================================
  a_ready_with_room :
  assert property (push_ready == !(&slot_valid));

  a_write_free :
  assert property ((entry_write & slot_valid) == '0);

  a_write_on_push :
  assert property ($onehot0(entry_write) && ((entry_write != '0) == (push_valid && push_ready)));

  a_entry_stored :
  assert property (push_valid && push_ready |=> $countones(slot_valid & ~$past(slot_valid)) == 1);

  // ==========================================================================
  // Issue
  // ==========================================================================
  a_select_one :
  assert property ($onehot0(entry_select) && (pop_valid == (entry_select != '0)));

  a_pop_is_entry :
  assert property (pop_valid |-> $onehot(
      entry_select & slot_valid
  ) && (pop_item == selected_item) && (pop_carrier == carrier_index(
      pop_item.symbol.tag.carrier
  )));

  // A stale entry may be offered, and the carrier discards it
  a_pop_free :
  assert property (pop_valid |-> carrier_free[pop_carrier]);

  // Items of one carrier leave in the order in which they came
  a_pop_in_carrier_order :
  assert property (pop_valid |-> ((entry_select & slot_first) != '0));

  // No older entry that could have left is passed over
  a_pop_oldest_ready :
  assert property (pop_valid |-> (&selected_oldest));

  // Work is never left waiting
  a_pop_when_ready :
  assert property ((slot_ready != '0) |-> pop_valid);

  // A stale entry leaves in the clock in which it is seen
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    a_entry_holds_push :
    assert property (entry_write[entry] |=> slot_valid[entry] && (slot_item[entry] == $past(
        push_item
    )));

    a_stale_leaves :
    assert property (slot_valid[entry] && !slot_current[entry] |=> !slot_valid[entry] || $past(
        entry_write[entry]
    ));

    a_current_stays :
    assert property (slot_current[entry] && !(entry_select[entry] && pop_ready) |=>
                     slot_valid[entry] && $stable(
        slot_item[entry]
    ));
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_pass_waiting :
  cover property (pop_valid && pop_ready && ((slot_current & ~entry_select & ~slot_ready) != '0));

  c_full :
  cover property (&slot_valid);

endmodule

bind svk_carrier_queue svk_carrier_queue_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .DEPTH       (DEPTH)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .regs_state  (regs_state),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_item   (push_item),
    .carrier_free(carrier_free),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_item    (pop_item),
    .pop_carrier (pop_carrier),
    .slot_valid  (slot_valid),
    .slot_item   (slot_item),
    .entry_write (entry_write),
    .entry_select(entry_select)
);

// ============================================================================
// svk_common_checker_input_buffer.sv : svk_input_buffer handshake assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_common_checker_input_buffer #(
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned SLOTS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_item,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_item,
    input logic [SLOTS-1:0] slot_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slot order and ready
  a_slot_order :
  assert property (slot_valid[1] |-> slot_valid[0]);

  a_ready_with_room :
  assert property (push_ready == !slot_valid[1]);

  a_pop_with_head :
  assert property (pop_valid == slot_valid[0]);

  // Head item stays put while it waits
  a_pop_stable :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_item));

  // An unheld stream passes with one clock of latency
  a_pass_through :
  assert property (push_valid && push_ready && !pop_valid |=> pop_valid && (pop_item == $past(
      push_item
  )));

  a_no_gap :
  assert property (pop_valid && pop_ready && push_valid && push_ready |=> pop_valid);

  // The sender holds its item while stalled
  a_push_stable :
  assert property (push_valid && !push_ready |=> push_valid && $stable(push_item));

endmodule

bind svk_input_buffer svk_common_checker_input_buffer #(
    .WIDTH($bits(push_item))
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_item (push_item),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_item  (pop_item),
    .slot_valid(slot_valid)
);

// ============================================================================
// svk_common_checker_input_buffer.sv : svk_input_buffer handshake assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_common_checker_input_buffer #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned SENDER_WIDTH = WIDTH,
    localparam int unsigned SLOTS        = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push_valid,
    input logic                    push_ready,
    input logic [       WIDTH-1:0] push_item,
    input logic [SENDER_WIDTH-1:0] sender_item,
    input logic                    pop_valid,
    input logic                    pop_ready,
    input logic [       WIDTH-1:0] pop_item,
    input logic [       SLOTS-1:0] slot_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sender's part of the entry
  // The entry holds the sender's item in its upper bits. The bits below are
  // the receiver's own fields, which it takes in the accepting clock, so they
  // may change while the sender is stalled.
  logic [SENDER_WIDTH-1:0] push_sender;

  assign push_sender = push_item[WIDTH-1-:SENDER_WIDTH];

  a_sender_in_entry :
  assert property (push_valid |-> push_sender == sender_item);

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
  assert property (push_valid && !push_ready |=> push_valid && $stable(push_sender));

endmodule

// ============================================================================
// svk_input_buffer.sv : two-slot input buffer with registered ready
// ============================================================================

module svk_input_buffer #(
    parameter type item_t = logic,
    localparam int unsigned SLOTS = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  item_t             push_item,
    output logic              pop_valid,
    input  logic              pop_ready,
    output item_t             pop_item,
    output logic  [SLOTS-1:0] slot_valid,
    output item_t [SLOTS-1:0] slot_item
);

  logic  [SLOTS-1:0] valid_q;
  item_t [SLOTS-1:0] item_q;
  logic              push;
  logic              pop;

  // Handshakes
  assign push_ready = !valid_q[1];
  assign push       = push_valid && push_ready;
  assign pop_valid  = valid_q[0];
  assign pop_item   = item_q[0];
  assign pop        = pop_valid && pop_ready;

  // Slot 0 is the head, slot 1 fills only behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= (valid_q[0] && !pop) || valid_q[1] || push;
      valid_q[1] <= (valid_q[1] && !pop) || (push && valid_q[0] && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !valid_q[0]) begin
      item_q[0] <= valid_q[1] ? item_q[1] : push_item;
    end
    if (push) begin
      item_q[1] <= push_item;
    end
  end

  // Slot contents for the idle report
  assign slot_valid = valid_q;
  assign slot_item  = item_q;

endmodule

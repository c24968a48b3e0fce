// ============================================================================
// svk_carrier_input.sv : two-slot input buffer with registered ready
// ============================================================================

module svk_carrier_input
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    localparam int unsigned SLOTS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           timing_carrier_valid,
    output logic                           timing_carrier_ready,
    input  svk_carrier_input_t             input_entry,
    output logic                           symbol_valid,
    input  logic                           symbol_ready,
    output svk_carrier_input_t             symbol_entry,
    output logic               [SLOTS-1:0] slot_valid,
    output svk_tag_t           [SLOTS-1:0] slot_tag
);

  logic               [SLOTS-1:0] valid_q;
  svk_carrier_input_t [SLOTS-1:0] item_q;
  logic                           push;
  logic                           pop;

  // Handshakes
  assign timing_carrier_ready = !valid_q[1];
  assign push                 = timing_carrier_valid && timing_carrier_ready;
  assign symbol_valid         = valid_q[0];
  assign symbol_entry         = item_q[0];
  assign pop                  = symbol_valid && symbol_ready;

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
      item_q[0] <= valid_q[1] ? item_q[1] : input_entry;
    end
    if (push) begin
      item_q[1] <= input_entry;
    end
  end

  // Slot contents for the idle report
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_valid[slot] = valid_q[slot];
      slot_tag[slot]   = item_q[slot].symbol.tag;
    end
  end

endmodule

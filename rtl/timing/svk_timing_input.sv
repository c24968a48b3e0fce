// ============================================================================
// svk_timing_input.sv : two-slot input buffer with registered ready
// ============================================================================

module svk_timing_input
  import svk_pkg::*;
#(
    localparam int unsigned SLOTS = 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     engine_timing_valid,
    output logic                     engine_timing_ready,
    input  svk_mf_item_t             engine_timing_item,
    output logic                     sample_valid,
    input  logic                     sample_ready,
    output svk_mf_item_t             sample_item,
    output logic         [SLOTS-1:0] slot_valid,
    output svk_tag_t     [SLOTS-1:0] slot_tag
);

  logic         [SLOTS-1:0] valid_q;
  svk_mf_item_t [SLOTS-1:0] item_q;
  logic                     push;
  logic                     pop;

  // Handshakes
  assign engine_timing_ready = !valid_q[1];
  assign push                = engine_timing_valid && engine_timing_ready;
  assign sample_valid        = valid_q[0];
  assign sample_item         = item_q[0];
  assign pop                 = sample_valid && sample_ready;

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
      item_q[0] <= valid_q[1] ? item_q[1] : engine_timing_item;
    end
    if (push) begin
      item_q[1] <= engine_timing_item;
    end
  end

  // Slot contents for the idle report
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_valid[slot] = valid_q[slot];
      slot_tag[slot]   = item_q[slot].tag;
    end
  end

endmodule

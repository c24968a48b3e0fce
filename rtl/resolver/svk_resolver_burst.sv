// ============================================================================
// svk_resolver_burst.sv : burst gate and fill drop
// ============================================================================

module svk_resolver_burst
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input logic [CARRIER_INDEX_BITS-1:0] item_carrier,
    input logic                          item_burst_start,
    input logic                          item_burst_end,
    input logic [         SLOT_BITS-1:0] item_slot,
    input logic [         SLOT_BITS-1:0] item_symbol_last_slot,
    input logic                          bit_fire,

    output logic                 burst_accept,
    output logic [SLOT_BITS-1:0] burst_last_slot,
    output logic                 burst_first_bit,
    output logic                 burst_last_bit
);

  logic [NUM_CARRIERS-1:0] in_burst;
  logic                    burst_carrier;
  logic                    burst_open;
  logic                    burst_close;

  assign burst_carrier = regs_config[item_carrier].burst_mode;
  assign burst_open = burst_carrier && item_burst_start;
  assign burst_close = burst_carrier && item_burst_end;

  // Symbols between bursts leave without a code bit
  assign burst_accept = !burst_carrier || burst_open || in_burst[item_carrier];

  // Fill bits of the last symbol are never split off, so the symbol ends on
  // code bit B - 1
  assign burst_last_slot = burst_close ?
      item_symbol_last_slot - SLOT_BITS'(regs_config[item_carrier].burst_fill) :
      item_symbol_last_slot;

  assign burst_first_bit = burst_open && (item_slot == '0);
  assign burst_last_bit = burst_close && (item_slot == burst_last_slot);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic fire_here;

    assign fire_here = bit_fire && (item_carrier == CARRIER_INDEX_BITS'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_burst[c] <= 1'b0;
      end else if (regs_restart[c]) begin
        in_burst[c] <= 1'b0;
      end else if (fire_here && burst_last_bit) begin
        in_burst[c] <= 1'b0;
      end else if (fire_here && burst_first_bit) begin
        in_burst[c] <= 1'b1;
      end
    end
  end

endmodule

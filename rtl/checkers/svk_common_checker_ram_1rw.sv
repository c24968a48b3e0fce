// ============================================================================
// svk_common_checker_ram_1rw.sv : single-port wrapper address assertions
// ============================================================================

module svk_common_checker_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    enable,
    input logic [ADDRESS_BITS-1:0] address
);

  // Addresses past DEPTH alias onto macro padding in the synthesis view
  a_address_in_range :
  assert property (@(posedge clk) enable |-> 32'(address) < DEPTH);

endmodule

bind svk_ram_1rw svk_common_checker_ram_1rw #(
    .DEPTH(DEPTH)
) u_checker (
    .clk    (clk),
    .enable (enable),
    .address(address)
);

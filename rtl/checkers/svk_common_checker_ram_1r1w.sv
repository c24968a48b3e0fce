// ============================================================================
// svk_common_checker_ram_1r1w.sv : 1R1W wrapper address assertions
// ============================================================================

module svk_common_checker_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    write_enable,
    input logic [ADDRESS_BITS-1:0] write_address,
    input logic                    read_enable,
    input logic [ADDRESS_BITS-1:0] read_address
);

  // Addresses past DEPTH alias onto macro padding in the synthesis view
  a_write_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

endmodule

bind svk_ram_1r1w svk_common_checker_ram_1r1w #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);

bind svk_ram_1r1w_mask svk_common_checker_ram_1r1w #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);

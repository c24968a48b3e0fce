// ============================================================================
// svk_asap7_sram_model.sv : single-port ASAP7 macro simulation model
// ============================================================================

module svk_asap7_sram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_BITS = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    ce_in,
    input  logic                    we_in,
    input  logic [ADDRESS_BITS-1:0] addr_in,
    input  logic [       WIDTH-1:0] wd_in,
    output logic [       WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // One access per clock; the read port is registered and keeps its value
  // through write and idle clocks.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule

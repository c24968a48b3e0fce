// ============================================================================
// svk_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module svk_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                    clk,
  input  logic                    enable,
  input  logic                    write_enable,
  input  logic [ADDRESS_BITS-1:0] address,
  input  logic [WIDTH-1:0]        write_data,
  output logic [WIDTH-1:0]        read_data
);

  logic [WIDTH-1:0] memory [DEPTH];

  // Read data holds until the next read
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        memory[address] <= write_data;
      end else begin
        read_data <= memory[address];
      end
    end
  end

endmodule

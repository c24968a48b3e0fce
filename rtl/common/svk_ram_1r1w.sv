// ============================================================================
// svk_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module svk_ram_1r1w #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  parameter bit          BYPASS = 1'b0,
  localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                    clk,

  input  logic                    write_enable,
  input  logic [ADDRESS_BITS-1:0] write_address,
  input  logic [WIDTH-1:0]        write_data,

  input  logic                    read_enable,
  input  logic [ADDRESS_BITS-1:0] read_address,
  output logic [WIDTH-1:0]        read_data
);

  logic [WIDTH-1:0] memory [DEPTH];
  logic [WIDTH-1:0] memory_read_data;
  logic             bypass_hit;
  logic [WIDTH-1:0] bypass_data;

  // Array, contents undefined at start
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
    if (read_enable) begin
      memory_read_data <= memory[read_address];
    end
  end

  // Read-during-write bypass
  always_ff @(posedge clk) begin
    if (read_enable) begin
      bypass_hit  <= BYPASS && write_enable && (write_address == read_address);
      bypass_data <= write_data;
    end
  end

  assign read_data = bypass_hit ? bypass_data : memory_read_data;

endmodule

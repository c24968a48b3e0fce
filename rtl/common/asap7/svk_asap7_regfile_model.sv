// ============================================================================
// svk_asap7_regfile_model.sv : 1R1W ASAP7 macro simulation model
// ============================================================================

module svk_asap7_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDRESS_BITS = $clog2(DEPTH)
) (
    input  logic                    rclk,
    input  logic                    wclk,
    input  logic                    ren_in,
    input  logic                    wen_in,
    input  logic [ADDRESS_BITS-1:0] raddr_in,
    input  logic [ADDRESS_BITS-1:0] waddr_in,
    input  logic [       WIDTH-1:0] wdata_in,
    input  logic [       WIDTH-1:0] wmask_in,
    output logic [       WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Mask bits set to one are written
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read in the clock of a write to the same word returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

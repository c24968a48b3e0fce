// ============================================================================
// svk_engine_input_checker.sv : input FIFO level bound and peak
// ============================================================================

module svk_engine_input_checker
  import svk_engine_pkg::*;
#(
    parameter int unsigned LEVEL_BITS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [LEVEL_BITS-1:0] fifo_level
);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_level) <= INPUT_DEPTH)
  else $error("input FIFO level above its depth");

  // Peak level over every carrier
  always @(posedge clk) begin
    if (rst_n) begin
      svk_engine_checker_pkg::note_fifo_level(32'(fifo_level));
    end
  end

endmodule

bind svk_engine_input svk_engine_input_checker #(
    .LEVEL_BITS(LEVEL_BITS)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_level(fifo_level)
);

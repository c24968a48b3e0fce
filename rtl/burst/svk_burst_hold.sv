// ============================================================================
// svk_burst_hold.sv : value carried in four-clock hops
// ============================================================================

// Hop h loads when the detection is FIRST + 4 h clocks old. Detections are at
// least four clocks apart, so a hop holds its value for four clocks before the
// next detection reaches it.
module svk_burst_hold
  import svk_burst_estimator_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned FIRST = 0,
    parameter int unsigned HOPS  = 1
) (
    input  logic             clk,
    input  logic [LATENCY:0] stage_valid,
    input  logic [WIDTH-1:0] value_in,
    output logic [WIDTH-1:0] value_out
);

  logic [WIDTH-1:0] hop[HOPS];

  always_ff @(posedge clk) begin
    if (stage_valid[FIRST]) begin
      hop[0] <= value_in;
    end
    for (int h = 1; h < HOPS; h++) begin
      if (stage_valid[FIRST+HOLD_CLOCKS*h]) begin
        hop[h] <= hop[h-1];
      end
    end
  end

  assign value_out = hop[HOPS-1];

endmodule

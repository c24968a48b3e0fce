// ============================================================================
// svk_carrier_parity.sv : preload parity of every carrier and symbol
// ============================================================================

module svk_carrier_parity
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_STAGES = 9,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  svk_carrier_state_t   [      NUM_CARRIERS-1:0] regs_state,
    input  logic                 [      NUM_CARRIERS-1:0] regs_restart,
    // Only the tags of C6 and C7 and the preload flag of C6 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  svk_carrier_control_t [         SOFT_STAGES:1] control,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [CARRIER_INDEX_BITS-1:0] carrier_c0,
    input  logic                                          preload_c0,
    output logic                                          symbol_parity_c7,
    output logic                 [      NUM_CARRIERS-1:0] carrier_acq_request_parity
);

  localparam int unsigned PARITY_STAGES = 7;

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A symbol carries the parity of the preloads of its carrier up to and
  // including its own, so that a request it raises after a later preload has
  // ended the job can be recognized and ignored by the acquisition engine.
  logic [NUM_CARRIERS-1:0] preload_parity_q;
  logic [ PARITY_STAGES:1] symbol_parity;
  logic                    preload_applied_c6;

  assign preload_applied_c6 = control[6].valid && control[6].preload && !is_stale(
      control[6].tag, regs_state[carrier_index(control[6].tag.carrier)]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_parity_q <= '0;
    end else begin
      if (preload_applied_c6) begin
        preload_parity_q[carrier_index(control[6].tag.carrier)] <=
            !preload_parity_q[carrier_index(control[6].tag.carrier)];
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          preload_parity_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    symbol_parity[1] <= preload_parity_q[carrier_c0] ^ preload_c0;
    for (int stage = 2; stage <= PARITY_STAGES; stage++) begin
      symbol_parity[stage] <= symbol_parity[stage-1];
    end
  end

  // The request of the symbol now at C7 was registered from C6
  always_comb begin
    carrier_acq_request_parity = '0;
    carrier_acq_request_parity[carrier_index(control[7].tag.carrier)] =
        symbol_parity[PARITY_STAGES];
  end

  assign symbol_parity_c7 = symbol_parity[PARITY_STAGES];

endmodule

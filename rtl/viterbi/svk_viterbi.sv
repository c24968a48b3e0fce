// ============================================================================
// svk_viterbi.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_viterbi
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned SOFT_WIDTH = 4
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                   resolver_viterbi_valid,
  output logic                                   resolver_viterbi_ready,
  input  svk_code_bit_item_t                     resolver_viterbi_item,
  output logic                                   viterbi_framer_valid,
  input  logic                                   viterbi_framer_ready,
  output svk_bit_item_t                          viterbi_framer_item,
  output logic                [NUM_CARRIERS-1:0] viterbi_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign resolver_viterbi_ready = '0;
  assign viterbi_framer_valid = '0;
  assign viterbi_framer_item = '0;
  assign viterbi_regs_idle = '1;

endmodule

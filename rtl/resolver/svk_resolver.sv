// ============================================================================
// svk_resolver.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_resolver
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned SOFT_WIDTH = 4
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0]      regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0]      regs_state,
  input  logic                [NUM_CARRIERS-1:0]      regs_restart,
  input  logic                                        carrier_resolver_valid,
  output logic                                        carrier_resolver_ready,
  input  svk_soft_item_t                              carrier_resolver_item,
  input  logic                [NUM_CARRIERS-1:0]      framer_resolver_flip,
  output logic                                        resolver_viterbi_valid,
  input  logic                                        resolver_viterbi_ready,
  output svk_code_bit_item_t                          resolver_viterbi_item,
  output logic                [NUM_CARRIERS-1:0]      resolver_acq_request,
  output logic                [NUM_CARRIERS-1:0]      resolver_regs_lock,
  output logic                [NUM_CARRIERS-1:0][4:0] resolver_regs_hypothesis,
  output logic                [NUM_CARRIERS-1:0]      resolver_regs_slip,
  output logic                [NUM_CARRIERS-1:0]      resolver_regs_timeout,
  output logic                [NUM_CARRIERS-1:0]      resolver_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign carrier_resolver_ready = '0;
  assign resolver_viterbi_valid = '0;
  assign resolver_viterbi_item = '0;
  assign resolver_acq_request = '0;
  assign resolver_regs_lock = '0;
  assign resolver_regs_hypothesis = '0;
  assign resolver_regs_slip = '0;
  assign resolver_regs_timeout = '0;
  assign resolver_regs_idle = '1;

endmodule

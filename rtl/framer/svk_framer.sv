// ============================================================================
// svk_framer.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_framer
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                   viterbi_framer_valid,
  output logic                                   viterbi_framer_ready,
  input  svk_bit_item_t                          viterbi_framer_item,
  output logic                [NUM_CARRIERS-1:0] framer_resolver_flip,
  output logic                                   framer_rs_valid,
  input  logic                                   framer_rs_ready,
  output svk_byte_item_t                         framer_rs_item,
  output logic                [NUM_CARRIERS-1:0] framer_regs_lock,
  output logic                [NUM_CARRIERS-1:0] framer_regs_sync_loss,
  output logic                [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
  output logic                [NUM_CARRIERS-1:0] framer_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign viterbi_framer_ready = '0;
  assign framer_resolver_flip = '0;
  assign framer_rs_valid = '0;
  assign framer_rs_item = '0;
  assign framer_regs_lock = '0;
  assign framer_regs_sync_loss = '0;
  assign framer_regs_polarity_slip = '0;
  assign framer_regs_idle = '1;

endmodule

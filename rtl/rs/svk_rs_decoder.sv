// ============================================================================
// svk_rs_decoder.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_rs_decoder
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                   framer_rs_valid,
  output logic                                   framer_rs_ready,
  input  svk_byte_item_t                         framer_rs_item,
  output logic                                   rs_output_valid,
  output svk_packet_byte_t                       rs_output_item,
  output logic                                   rs_regs_corrected_valid,
  output svk_count_event_t                       rs_regs_corrected,
  output logic                [NUM_CARRIERS-1:0] rs_regs_uncorrectable,
  output logic                [NUM_CARRIERS-1:0] rs_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign framer_rs_ready = '0;
  assign rs_output_valid = '0;
  assign rs_output_item = '0;
  assign rs_regs_corrected_valid = '0;
  assign rs_regs_corrected = '0;
  assign rs_regs_uncorrectable = '0;
  assign rs_regs_idle = '1;

endmodule

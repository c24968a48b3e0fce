// ============================================================================
// svk_acq.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_acq
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                [NUM_CARRIERS-1:0] acq_request,
  input  logic                                   timing_acq_valid,
  input  svk_interp_item_t                       timing_acq_item,
  output logic                                   acq_carrier_valid,
  output svk_preload_item_t                      acq_carrier_item,
  output logic                                   acq_regs_result_valid,
  output svk_acq_result_t                        acq_regs_result,
  output logic                                   acq_regs_busy,
  output svk_carrier_t                           acq_regs_carrier,
  output logic                [NUM_CARRIERS-1:0] acq_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign acq_carrier_valid = '0;
  assign acq_carrier_item = '0;
  assign acq_regs_result_valid = '0;
  assign acq_regs_result = '0;
  assign acq_regs_busy = '0;
  assign acq_regs_carrier = '0;
  assign acq_regs_idle = '1;

endmodule

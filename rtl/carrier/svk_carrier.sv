// ============================================================================
// svk_carrier.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_carrier
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned SOFT_WIDTH = 4
) (
  input  logic                                             clk,
  input  logic                                             rst_n,
  input  svk_carrier_config_t     [NUM_CARRIERS-1:0]       regs_config,
  input  svk_carrier_state_t      [NUM_CARRIERS-1:0]       regs_state,
  input  logic                    [NUM_CARRIERS-1:0]       regs_restart,
  input  logic                                             timing_carrier_valid,
  output logic                                             timing_carrier_ready,
  input  svk_interp_item_t                                 timing_carrier_item,
  input  logic                                             acq_carrier_valid,
  input  svk_preload_item_t                                acq_carrier_item,
  output logic                                             carrier_timing_error_valid,
  output svk_timing_error_item_t                           carrier_timing_error_item,
  output logic                                             carrier_resolver_valid,
  input  logic                                             carrier_resolver_ready,
  output svk_soft_item_t                                   carrier_resolver_item,
  output logic                    [NUM_CARRIERS-1:0]       carrier_acq_request,
  output logic                    [NUM_CARRIERS-1:0]       carrier_regs_lock,
  output logic                    [NUM_CARRIERS-1:0]       carrier_regs_lock_lost,
  output logic                    [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
  output logic                    [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
  output logic                    [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
  output logic                    [NUM_CARRIERS-1:0]       carrier_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign timing_carrier_ready = '0;
  assign carrier_timing_error_valid = '0;
  assign carrier_timing_error_item = '0;
  assign carrier_resolver_valid = '0;
  assign carrier_resolver_item = '0;
  assign carrier_acq_request = '0;
  assign carrier_regs_lock = '0;
  assign carrier_regs_lock_lost = '0;
  assign carrier_regs_mer_error = '0;
  assign carrier_regs_mer_signal = '0;
  assign carrier_regs_noise = '0;
  assign carrier_regs_idle = '1;

endmodule

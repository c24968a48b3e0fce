// ============================================================================
// svk_timing.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_timing
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  svk_carrier_config_t    [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t     [NUM_CARRIERS-1:0] regs_state,
  input  logic                   [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                      engine_timing_valid,
  output logic                                      engine_timing_ready,
  input  svk_mf_item_t                              engine_timing_item,
  input  logic                   [NUM_CARRIERS-1:0] carrier_timing_lock,
  input  logic                                      carrier_timing_error_valid,
  input  svk_timing_error_item_t                    carrier_timing_error_item,
  output logic                                      timing_carrier_valid,
  input  logic                                      timing_carrier_ready,
  output svk_interp_item_t                          timing_carrier_item,
  output logic                   [NUM_CARRIERS-1:0] timing_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign engine_timing_ready = '0;
  assign timing_carrier_valid = '0;
  assign timing_carrier_item = '0;
  assign timing_regs_idle = '1;

endmodule

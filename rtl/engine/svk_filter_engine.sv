// ============================================================================
// svk_filter_engine.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_filter_engine
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                [NUM_CARRIERS-1:0] tuner_engine_valid,
  input  svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample,
  input  logic                                   regs_engine_coef_valid,
  input  svk_coef_address_t                      regs_engine_coef_address,
  input  logic                [COEF_WIDTH-1:0]   regs_engine_coef_data,
  input  logic                                   regs_engine_norm_valid,
  input  svk_carrier_t                           regs_engine_norm_carrier,
  output logic                                   engine_regs_norm_valid,
  output svk_carrier_t                           engine_regs_norm_carrier,
  output logic                                   engine_regs_norm_error,
  output logic                [NUM_CARRIERS-1:0] engine_regs_overrun,
  output logic                                   engine_timing_valid,
  input  logic                                   engine_timing_ready,
  output svk_mf_item_t                           engine_timing_item,
  output logic                [NUM_CARRIERS-1:0] engine_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign engine_regs_norm_valid = '0;
  assign engine_regs_norm_carrier = '0;
  assign engine_regs_norm_error = '0;
  assign engine_regs_overrun = '0;
  assign engine_timing_valid = '0;
  assign engine_timing_item = '0;
  assign engine_regs_idle = '1;

endmodule

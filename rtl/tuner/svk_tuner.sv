// ============================================================================
// svk_tuner.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_tuner
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned INPUT_WIDTH = 14
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                   adc_valid,
  input  logic signed         [INPUT_WIDTH-1:0]  adc_i,
  input  logic signed         [INPUT_WIDTH-1:0]  adc_q,
  output logic                [NUM_CARRIERS-1:0] tuner_engine_valid,
  output svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample
);

  // Skeleton until the unit is built: outputs idle.
  assign tuner_engine_valid = '0;
  assign tuner_engine_sample = '0;

endmodule

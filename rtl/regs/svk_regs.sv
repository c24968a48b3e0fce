// ============================================================================
// svk_regs.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_regs
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          apb_psel,
  input  logic                                          apb_penable,
  input  logic                                          apb_pwrite,
  input  logic                 [15:0]                   apb_paddr,
  input  logic                 [31:0]                   apb_pwdata,
  input  logic                 [3:0]                    apb_pstrb,
  input  logic                 [2:0]                    apb_pprot,
  output logic                 [31:0]                   apb_prdata,
  output logic                                          apb_pready,
  output logic                                          apb_pslverr,
  output svk_carrier_config_t  [NUM_CARRIERS-1:0]       regs_config,
  output svk_carrier_state_t   [NUM_CARRIERS-1:0]       regs_state,
  output logic                 [NUM_CARRIERS-1:0]       regs_restart,
  output logic                 [NUM_CARRIERS-1:0]       regs_acq_request,
  output logic                                          regs_engine_coef_valid,
  output svk_coef_address_t                             regs_engine_coef_address,
  output logic                 [COEF_WIDTH-1:0]         regs_engine_coef_data,
  output logic                                          regs_engine_norm_valid,
  output svk_carrier_t                                  regs_engine_norm_carrier,
  input  logic                                          engine_regs_norm_valid,
  input  svk_carrier_t                                  engine_regs_norm_carrier,
  input  logic                                          engine_regs_norm_error,
  input  logic                 [NUM_CARRIERS-1:0]       engine_regs_overrun,
  input  logic                                          acq_regs_result_valid,
  input  svk_acq_result_t                               acq_regs_result,
  input  logic                                          acq_regs_busy,
  input  svk_carrier_t                                  acq_regs_carrier,
  input  logic                 [NUM_CARRIERS-1:0]       carrier_regs_lock,
  input  logic                 [NUM_CARRIERS-1:0]       carrier_regs_lock_lost,
  input  logic                 [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
  input  logic                 [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
  input  logic                 [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
  input  logic                 [NUM_CARRIERS-1:0]       resolver_regs_lock,
  input  logic                 [NUM_CARRIERS-1:0][4:0]  resolver_regs_hypothesis,
  input  logic                 [NUM_CARRIERS-1:0]       resolver_regs_slip,
  input  logic                 [NUM_CARRIERS-1:0]       resolver_regs_timeout,
  input  logic                 [NUM_CARRIERS-1:0]       framer_regs_lock,
  input  logic                 [NUM_CARRIERS-1:0]       framer_regs_sync_loss,
  input  logic                 [NUM_CARRIERS-1:0]       framer_regs_polarity_slip,
  input  logic                                          rs_regs_corrected_valid,
  input  svk_count_event_t                              rs_regs_corrected,
  input  logic                 [NUM_CARRIERS-1:0]       rs_regs_uncorrectable,
  input  logic                 [NUM_CARRIERS-1:0]       output_regs_delivered,
  input  logic                 [NUM_CARRIERS-1:0]       output_regs_dropped,
  input  logic                 [NUM_CARRIERS-1:0]       units_regs_idle,
  output logic                                          irq
);

  // Skeleton until the unit is built: outputs idle.
  assign apb_prdata = '0;
  assign apb_pready = '0;
  assign apb_pslverr = '0;
  assign regs_config = '0;
  assign regs_state = '0;
  assign regs_restart = '0;
  assign regs_acq_request = '0;
  assign regs_engine_coef_valid = '0;
  assign regs_engine_coef_address = '0;
  assign regs_engine_coef_data = '0;
  assign regs_engine_norm_valid = '0;
  assign regs_engine_norm_carrier = '0;
  assign irq = '0;

endmodule

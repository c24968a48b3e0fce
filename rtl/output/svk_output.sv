// ============================================================================
// svk_output.sv : interface skeleton, body not built yet
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module svk_output
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
  input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
  input  logic                [NUM_CARRIERS-1:0] regs_restart,
  input  logic                                   rs_output_valid,
  input  svk_packet_byte_t                       rs_output_item,
  output logic                                   axis_tvalid,
  input  logic                                   axis_tready,
  output logic                [7:0]              axis_tdata,
  output logic                                   axis_tlast,
  output logic                [CARRIER_BITS-1:0] axis_tid,
  output logic                                   axis_tuser,
  input  logic                [NUM_CARRIERS-1:0] axis_carrier_ready,
  output logic                [NUM_CARRIERS-1:0] output_regs_delivered,
  output logic                [NUM_CARRIERS-1:0] output_regs_dropped,
  output logic                [NUM_CARRIERS-1:0] output_regs_idle
);

  // Skeleton until the unit is built: outputs idle.
  assign axis_tvalid = '0;
  assign axis_tdata = '0;
  assign axis_tlast = '0;
  assign axis_tid = '0;
  assign axis_tuser = '0;
  assign output_regs_delivered = '0;
  assign output_regs_dropped = '0;
  assign output_regs_idle = '1;

endmodule

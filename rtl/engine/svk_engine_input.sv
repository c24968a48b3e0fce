// ============================================================================
// svk_engine_input.sv : per-carrier input pairing and FIFO
// ============================================================================

module svk_engine_input
  import svk_pkg::*;
  import svk_engine_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  svk_carrier_state_t           regs_state,
    input  logic                         regs_restart,
    input  logic                   [1:0] regs_halfband_count,
    input  logic                         tuner_input_valid,
    input  svk_sample_t                  tuner_input_sample,
    output logic                         input_lane_valid,
    input  logic                         lane_input_ready,
    output svk_engine_input_item_t       input_lane_item,
    output logic                         input_regs_overrun
);

  localparam int unsigned LEVEL_BITS = $clog2(INPUT_DEPTH + 1);

  logic                                    sample_accept;
  logic                                    pair_mode;
  logic                                    item_complete;
  logic                                    fifo_push_ready;
  logic                                    hold_valid;
  svk_sample_t                             hold_sample;
  svk_engine_input_item_t                  push_item;
  /* verilator lint_off UNUSEDSIGNAL */
  // the FIFO level has no use on the input side
  logic                   [LEVEL_BITS-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pairing
  // With halfbands enabled one FIFO entry holds the two samples of one HB1
  // job. The first sample of a pair waits in the hold register.
  assign sample_accept    = tuner_input_valid & regs_state.enable & ~regs_restart;
  assign pair_mode        = (regs_halfband_count != 2'd0);
  assign item_complete    = sample_accept & (~pair_mode | hold_valid);

  assign push_item.epoch  = regs_state.epoch;
  assign push_item.first  = hold_sample;
  assign push_item.second = tuner_input_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (regs_restart) begin
      hold_valid <= 1'b0;
    end else if (sample_accept && pair_mode && !hold_valid) begin
      hold_valid <= 1'b1;
    end else if (item_complete && fifo_push_ready) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_accept && pair_mode && !hold_valid) begin
      hold_sample <= tuner_input_sample;
    end
  end

  // FIFO
  svk_fifo #(
      .WIDTH($bits(svk_engine_input_item_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (regs_restart),
      .push_valid(item_complete),
      .push_ready(fifo_push_ready),
      .push_data (push_item),
      .pop_valid (input_lane_valid),
      .pop_ready (lane_input_ready),
      .pop_data  (input_lane_item),
      .level     (fifo_level)
  );

  // Overrun
  // A sample that completes an entry while the FIFO is full is dropped, and a
  // held first sample stays held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_regs_overrun <= 1'b0;
    end else begin
      input_regs_overrun <= item_complete & ~fifo_push_ready;
    end
  end

endmodule

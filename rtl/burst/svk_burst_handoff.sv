// ============================================================================
// svk_burst_handoff.sv : metric, hand-off item, status and busy flags
// ============================================================================

module svk_burst_handoff
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                    [             LATENCY:0] stage_valid,
    input  svk_carrier_state_t      [      NUM_CARRIERS-1:0] regs_state,
    input  svk_carrier_t                                     carrier_e0,
    input  logic                    [  PEAK_POWER_WIDTH-1:0] power_e0,
    input  logic                    [  PAIR_POWER_WIDTH-1:0] pair_power_e0,
    input  svk_tag_t                                         tag_e56,
    input  logic                                             on_time_e56,
    input  svk_carrier_t                                     carrier_e57,
    input  logic                    [       PHASE_WIDTH-1:0] frequency_e30,
    input  logic signed             [BURST_OFFSET_WIDTH-1:0] delta_e45,
    input  logic                    [   BURST_TAU_WIDTH-1:0] tau0_e45,
    input  logic                    [  BURST_GAIN_WIDTH-1:0] gain_e53,
    input  logic                    [ BURST_NOISE_WIDTH-1:0] noise_e53,
    input  logic                    [       PHASE_WIDTH-1:0] phase_e54,
    output logic                                             burst_timing_valid,
    output svk_burst_handoff_item_t                          burst_timing_item,
    output logic                                             burst_regs_status_valid,
    output svk_burst_status_t                                burst_regs_status,
    output logic                    [      NUM_CARRIERS-1:0] estimator_busy
);

  localparam int unsigned ZERO_BITS = 6;
  localparam int unsigned PIECE_BITS = 13;
  localparam int unsigned PIECE_WIDTH = PIECE_BITS + RECIP_WIDTH;
  localparam int unsigned METRIC_WIDTH = PEAK_POWER_WIDTH + RECIP_WIDTH;
  localparam int unsigned BUSY_BITS = 4;

  function automatic logic [15:0] mantissa(input logic [PAIR_POWER_WIDTH-1:0] value,
                                           input logic [ZERO_BITS-1:0] zeros);
    return 16'((value << zeros) >> (PAIR_POWER_WIDTH - 16));
  endfunction

  function automatic logic [ZERO_BITS-1:0] leading_zeros(input logic [PAIR_POWER_WIDTH-1:0] value);
    logic [ZERO_BITS-1:0] zeros;
    zeros = ZERO_BITS'(PAIR_POWER_WIDTH);
    for (int b = 0; b < PAIR_POWER_WIDTH; b++) begin
      if (value[b]) begin
        zeros = ZERO_BITS'(PAIR_POWER_WIDTH - 1 - b);
      end
    end
    return zeros;
  endfunction

  // ==========================================================================
  // E0 to E7: BURST_METRIC = P / Sp in U8.8
  // ==========================================================================
  logic [         ZERO_BITS-1:0]                  pair_zeros;
  logic [                  15:0]                  pair_mantissa_e1;
  logic [         ZERO_BITS-1:0]                  pair_zeros_e1;
  logic [         ZERO_BITS-1:0]                  pair_zeros_e5;
  logic [  PEAK_POWER_WIDTH-1:0]                  power_e1;
  logic [  PEAK_POWER_WIDTH-1:0]                  power_e5;
  logic [       RECIP_WIDTH-1:0]                  pair_recip_e5;
  logic [                   3:0]                  unused_shift_e5;
  logic [                   2:0][PIECE_WIDTH-1:0] metric_piece_e6;
  logic [         ZERO_BITS-1:0]                  pair_zeros_e6;
  logic [      METRIC_WIDTH-1:0]                  metric_product_e7;
  logic [         ZERO_BITS-1:0]                  pair_zeros_e7;
  logic [      METRIC_WIDTH-1:0]                  metric_scaled;
  logic [BURST_METRIC_WIDTH-1:0]                  metric_e8;

  assign pair_zeros = leading_zeros(pair_power_e0);

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      pair_mantissa_e1 <= mantissa(pair_power_e0, pair_zeros);
      pair_zeros_e1    <= pair_zeros;
      power_e1         <= power_e0;
    end
    if (stage_valid[4]) begin
      pair_zeros_e5 <= pair_zeros_e1;
      power_e5      <= power_e1;
    end
  end

  // A zero Sp gives a zero mantissa, which the Newton-Raphson step turns into
  // a zero reciprocal, so the metric is then 0.
  svk_carrier_reciprocal u_reciprocal (
      .clk        (clk),
      .step_r0    (pair_mantissa_e1),
      .mantissa_r4(pair_recip_e5),
      .shift_r4   (unused_shift_e5)
  );

  assign metric_scaled = metric_product_e7 >> (ZERO_BITS'(PEAK_POWER_WIDTH) - pair_zeros_e7);

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      for (int piece = 0; piece < 3; piece++) begin
        metric_piece_e6[piece] <= PIECE_WIDTH'(power_e5[PIECE_BITS*piece+:PIECE_BITS])
                                * PIECE_WIDTH'(pair_recip_e5);
      end
      pair_zeros_e6 <= pair_zeros_e5;
    end
    if (stage_valid[6]) begin
      metric_product_e7 <= (METRIC_WIDTH'(metric_piece_e6[2]) << (2 * PIECE_BITS))
                         + (METRIC_WIDTH'(metric_piece_e6[1]) << PIECE_BITS)
                         + METRIC_WIDTH'(metric_piece_e6[0]);
      pair_zeros_e7 <= pair_zeros_e6;
    end
    if (stage_valid[7]) begin
      metric_e8 <= (metric_scaled > METRIC_WIDTH'(16'hffff)) ? 16'hffff
                                                             : BURST_METRIC_WIDTH'(metric_scaled);
    end
  end

  // ==========================================================================
  // Results held to the hand-off
  // ==========================================================================
  logic        [BURST_METRIC_WIDTH-1:0] metric_e53;
  logic        [       PHASE_WIDTH-1:0] frequency_e55;
  logic signed [BURST_OFFSET_WIDTH-1:0] delta_e54;
  logic        [   BURST_TAU_WIDTH-1:0] tau0_e54;

  svk_burst_hold #(
      .WIDTH(BURST_METRIC_WIDTH),
      .FIRST(E_CENTRE),
      .HOPS (12)
  ) u_hold_metric (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (metric_e8),
      .value_out  (metric_e53)
  );

  svk_burst_hold #(
      .WIDTH(PHASE_WIDTH),
      .FIRST(E_TIMING + 1),
      .HOPS (7)
  ) u_hold_frequency (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   (frequency_e30),
      .value_out  (frequency_e55)
  );

  svk_burst_hold #(
      .WIDTH(BURST_OFFSET_WIDTH + BURST_TAU_WIDTH),
      .FIRST(E_GAIN),
      .HOPS (3)
  ) u_hold_timing (
      .clk        (clk),
      .stage_valid(stage_valid),
      .value_in   ({delta_e45, tau0_e45}),
      .value_out  ({delta_e54, tau0_e54})
  );

  // ==========================================================================
  // E55: item and status words
  // ==========================================================================
  svk_burst_handoff_item_t item_e56;
  svk_burst_status_t       status_e56;

  always_ff @(posedge clk) begin
    if (stage_valid[E_HANDOFF]) begin
      item_e56.tag               <= tag_e56;
      item_e56.tau0              <= tau0_e54;
      item_e56.preload.frequency <= frequency_e55;
      item_e56.preload.phase     <= phase_e54;
      item_e56.preload.gain      <= gain_e53;
      item_e56.preload.noise     <= noise_e53;
      status_e56.carrier         <= tag_e56.carrier;
      status_e56.metric          <= metric_e53;
      status_e56.frequency       <= frequency_e55;
      status_e56.offset          <= delta_e54;
      status_e56.on_time         <= on_time_e56;
    end
  end

  // ==========================================================================
  // E56: epoch check, item out
  // ==========================================================================
  logic current_e56;

  assign current_e56 = regs_state[tag_e56.carrier].epoch == tag_e56.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_timing_valid      <= 1'b0;
      burst_regs_status_valid <= 1'b0;
    end else begin
      burst_timing_valid      <= stage_valid[LATENCY-1] && current_e56;
      burst_regs_status_valid <= stage_valid[LATENCY-1] && current_e56;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[LATENCY-1]) begin
      burst_timing_item <= item_e56;
      burst_regs_status <= status_e56;
    end
  end

  // ==========================================================================
  // Busy flags, from entry to the clock in which the item is out
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][BUSY_BITS-1:0] busy_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (stage_valid[0] && carrier_e0 == svk_carrier_t'(c)
            && !(stage_valid[LATENCY] && carrier_e57 == svk_carrier_t'(c))) begin
          busy_count[c] <= busy_count[c] + 1'b1;
        end else if (!(stage_valid[0] && carrier_e0 == svk_carrier_t'(c))
                     && stage_valid[LATENCY] && carrier_e57 == svk_carrier_t'(c)) begin
          busy_count[c] <= busy_count[c] - 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_busy
    assign estimator_busy[c] = |busy_count[c];
  end

endmodule

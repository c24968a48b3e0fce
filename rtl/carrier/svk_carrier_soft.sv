// ============================================================================
// svk_carrier_soft.sv : soft quantizer and noise-driven step
// ============================================================================

module svk_carrier_soft
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  svk_carrier_state_t [  NUM_CARRIERS-1:0] regs_state,
    input  logic               [  NUM_CARRIERS-1:0] regs_restart,
    input  svk_carrier_t                            carrier_c5,
    input  logic signed        [  SYMBOL_WIDTH-1:0] decision_i_c5,
    input  logic signed        [  SYMBOL_WIDTH-1:0] decision_q_c5,
    input  logic                                    bpsk_c6,
    output logic signed        [MAX_SOFT_WIDTH-1:0] soft_i_c6,
    output logic signed        [MAX_SOFT_WIDTH-1:0] soft_q_c6,
    input  logic                                    window_end_c6,
    input  svk_tag_t                                tag_c6,
    input  logic               [              15:0] noise_c6,
    output logic               [  NUM_CARRIERS-1:0] stale_pending
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned PRODUCT_BITS = SYMBOL_WIDTH + 18;
  localparam int unsigned SCALE_LATENCY = 4;
  localparam logic [16:0] MANTISSA_INITIAL = 17'd65536;
  localparam logic [3:0] SHIFT_INITIAL = 4'd3;
  localparam int signed SOFT_MAX = (1 <<< (SOFT_WIDTH - 1)) - 1;
  localparam int signed SOFT_MIN = -(1 <<< (SOFT_WIDTH - 1));

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [MAX_SOFT_WIDTH-1:0] quantize(input product_t product,
                                                                input logic [3:0] shift);
    product_t level;
    level = product >>> (5'd31 - {1'b0, shift});
    if (level > product_t'(SOFT_MAX)) begin
      return MAX_SOFT_WIDTH'(SOFT_MAX);
    end
    if (level < product_t'(SOFT_MIN)) begin
      return MAX_SOFT_WIDTH'(SOFT_MIN);
    end
    return level[MAX_SOFT_WIDTH-1:0];
  endfunction

  // ==========================================================================
  // Scale per carrier
  // ==========================================================================
  logic     [NUM_CARRIERS-1:0][16:0] mantissa_q;
  logic     [NUM_CARRIERS-1:0][ 3:0] shift_q;
  logic     [ SCALE_LATENCY:1]       pending_valid;
  svk_tag_t [ SCALE_LATENCY:1]       pending_tag;
  logic     [            15:0]       step_c6;
  logic     [            16:0]       mantissa_r4;
  logic     [             3:0]       shift_r4;
  logic                              scale_write;
  index_t                            scale_carrier;

  // ==========================================================================
  // C5 and C6: value times reciprocal step
  // ==========================================================================
  product_t                          product_i_c6;
  product_t                          product_q_c6;
  logic     [             3:0]       shift_c6;

  always_ff @(posedge clk) begin
    product_i_c6 <= product_t'($signed(
        {1'b0, mantissa_q[carrier_index(carrier_c5)]}
    )) * product_t'(decision_i_c5);
    product_q_c6 <= product_t'($signed(
        {1'b0, mantissa_q[carrier_index(carrier_c5)]}
    )) * product_t'(decision_q_c5);
    shift_c6 <= shift_q[carrier_index(carrier_c5)];
  end

  assign soft_i_c6 = quantize(product_i_c6, shift_c6);
  assign soft_q_c6 = bpsk_c6 ? '0 : quantize(product_q_c6, shift_c6);

  // ==========================================================================
  // New step after each MER window
  // ==========================================================================
  // The new scale lands four clocks after retire, before the next symbol of
  // the carrier reaches C5, so it applies from the symbol after the window.
  assign step_c6   = ((noise_c6 >> 1) == '0) ? 16'd1 : (noise_c6 >> 1);

  svk_carrier_reciprocal u_reciprocal (
      .clk        (clk),
      .step_r0    (step_c6),
      .mantissa_r4(mantissa_r4),
      .shift_r4   (shift_r4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[SCALE_LATENCY-1:1], window_end_c6};
    end
  end

  always_ff @(posedge clk) begin
    pending_tag <= {pending_tag[SCALE_LATENCY-1:1], tag_c6};
  end

  assign scale_carrier = carrier_index(pending_tag[SCALE_LATENCY].carrier);
  assign scale_write   = pending_valid[SCALE_LATENCY] &&
                         regs_state[scale_carrier].enable &&
                         (regs_state[scale_carrier].epoch == pending_tag[SCALE_LATENCY].epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_q <= {NUM_CARRIERS{MANTISSA_INITIAL}};
      shift_q    <= {NUM_CARRIERS{SHIFT_INITIAL}};
    end else begin
      if (scale_write) begin
        mantissa_q[scale_carrier] <= mantissa_r4;
        shift_q[scale_carrier]    <= shift_r4;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          mantissa_q[c] <= MANTISSA_INITIAL;
          shift_q[c]    <= SHIFT_INITIAL;
        end
      end
    end
  end

  // Scale updates still owed to a carrier's previous epoch
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      stale_pending[c] = 1'b0;
      for (int stage = 1; stage <= SCALE_LATENCY; stage++) begin
        if (pending_valid[stage] && (carrier_index(
                pending_tag[stage].carrier
            ) == index_t'(c)) && (pending_tag[stage].epoch != regs_state[c].epoch)) begin
          stale_pending[c] = 1'b1;
        end
      end
    end
  end

endmodule

// ============================================================================
// svk_timing_output.sv : output queue with per-carrier stale counts
// ============================================================================

module svk_timing_output
  import svk_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    parameter  int unsigned DEPTH        = 8,
    localparam int unsigned LEVEL_BITS   = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                push_valid,
    output logic                                push_ready,
    input  svk_interp_item_t                    push_item,
    output logic                                timing_carrier_valid,
    input  logic                                timing_carrier_ready,
    output svk_interp_item_t                    timing_carrier_item,
    output logic             [  LEVEL_BITS-1:0] level,
    output logic             [NUM_CARRIERS-1:0] stale_held
);

  typedef logic [INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Queue
  // ==========================================================================
  svk_fifo #(
      .WIDTH($bits(svk_interp_item_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_item),
      .pop_valid (timing_carrier_valid),
      .pop_ready (timing_carrier_ready),
      .pop_data  (timing_carrier_item),
      .level     (level)
  );

  // ==========================================================================
  // Items per carrier, and how many of them precede its last restart
  // ==========================================================================
  // The queue is in order, so the items of a carrier that were queued before
  // its restart always leave ahead of those queued after it.
  logic [NUM_CARRIERS-1:0][LEVEL_BITS-1:0] count_q;
  logic [NUM_CARRIERS-1:0][LEVEL_BITS-1:0] stale_q;
  logic [NUM_CARRIERS-1:0]                 carrier_push;
  logic [NUM_CARRIERS-1:0]                 carrier_pop;
  logic                                    push_fire;
  logic                                    pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = timing_carrier_valid && timing_carrier_ready;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_push[carrier] = push_fire &&
          (carrier_index(push_item.tag.carrier) == index_t'(carrier));
      carrier_pop[carrier] = pop_fire &&
          (carrier_index(timing_carrier_item.tag.carrier) == index_t'(carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      stale_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (carrier_push[carrier] != carrier_pop[carrier]) begin
          count_q[carrier] <= carrier_push[carrier] ? count_q[carrier] + 1'b1 :
                                                      count_q[carrier] - 1'b1;
        end
        if (regs_restart[carrier]) begin
          stale_q[carrier] <= count_q[carrier] - LEVEL_BITS'(carrier_pop[carrier]);
        end else if (carrier_pop[carrier] && (stale_q[carrier] != '0)) begin
          stale_q[carrier] <= stale_q[carrier] - 1'b1;
        end
      end
    end
  end

  // In the restart clock every queued item of the carrier is already stale
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      stale_held[carrier] = (stale_q[carrier] != '0) ||
                            (regs_restart[carrier] && (count_q[carrier] != '0));
    end
  end

endmodule

// ============================================================================
// svk_timing_burst.sv : burst state, hand-off register and timing step
// ============================================================================

module svk_timing_burst
  import svk_pkg::*;
  import svk_timing_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the burst fields of the set are read here
    input  svk_carrier_config_t     [NUM_CARRIERS-1:0] regs_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  svk_carrier_state_t      [NUM_CARRIERS-1:0] regs_state,
    input  logic                    [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                       burst_timing_valid,
    input  svk_burst_handoff_item_t                    burst_timing_item,
    input  logic                    [NUM_CARRIERS-1:0] carrier_timing_abandon,
    input  logic                    [  INDEX_BITS-1:0] accept_carrier,
    output timing_marks_t                              accept_marks,
    input  logic                    [  INDEX_BITS-1:0] sample_carrier,
    input  timing_marks_t                              sample_marks,
    input  logic                                       issue_t0,
    input  logic                    [             1:0] strobes_t0,
    input  logic                                       emits_t0,
    output logic                                       step_t0,
    output logic                                       leave_t0,
    output logic                    [    ETA_BITS-1:0] eta_offset_t0,
    output timing_burst_t                              burst_t0,
    output logic                                       send_t0,
    output logic                                       closed_t0,
    output logic                                       gains_t0,
    input  logic                    [  INDEX_BITS-1:0] preload_carrier,
    output svk_burst_preload_t                         preload,
    output logic                    [NUM_CARRIERS-1:0] timing_burst_rearm,
    output svk_burst_state_e        [NUM_CARRIERS-1:0] timing_regs_burst_state,
    output logic                    [NUM_CARRIERS-1:0] handoff_taken,
    output logic                    [NUM_CARRIERS-1:0] handoff_pending,
    output logic                    [NUM_CARRIERS-1:0] abandon_pending
);

  localparam int unsigned SYMBOL_BITS = BURST_SYMBOLS_BITS;
  localparam int unsigned TAU_BITS = BURST_TAU_WIDTH;
  localparam int unsigned COUNT_BITS = BURST_COUNT_BITS;
  localparam int unsigned HALF_BITS = TAU_BITS - COUNT_BITS;
  localparam int unsigned SYMBOL_SHIFT = 17;
  localparam logic signed [TAU_BITS-1:0] FIRST_TAIL_POSITION =
      TAU_BITS'(BURST_FIRST_TAIL << SYMBOL_SHIFT);
  localparam logic [SYMBOL_BITS-1:0] LAST_TAIL = SYMBOL_BITS'(BURST_TAIL_SYMBOLS - 1);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [SYMBOL_BITS-1:0] symbol_t;
  typedef logic [TAU_BITS-1:0] tau_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  svk_burst_state_e   [NUM_CARRIERS-1:0] state_q;
  count_t             [NUM_CARRIERS-1:0] count_q;
  symbol_t            [NUM_CARRIERS-1:0] symbol_q;
  logic               [NUM_CARRIERS-1:0] first_q;
  logic               [NUM_CARRIERS-1:0] finish_q;
  logic               [NUM_CARRIERS-1:0] handoff_pending_q;
  logic               [NUM_CARRIERS-1:0] handoff_mark_q;
  logic               [NUM_CARRIERS-1:0] abandon_pending_q;
  logic               [NUM_CARRIERS-1:0] abandon_mark_q;
  logic               [NUM_CARRIERS-1:0] rearm_q;

  // Hand-off register, with 2^16 - tau0 in place of tau0
  tau_t               [NUM_CARRIERS-1:0] handoff_offset_q;
  svk_burst_preload_t [NUM_CARRIERS-1:0] handoff_preload_q;

  // ==========================================================================
  // Event marks of an accepted sample
  // ==========================================================================
  // A mark that differs from its carrier's flop means the sample came in
  // before the latest event, so only samples accepted after it take the event.
  assign accept_marks.handoff = handoff_mark_q[accept_carrier];
  assign accept_marks.abandon = abandon_mark_q[accept_carrier];

  // ==========================================================================
  // Hand-off and abandon intake
  // ==========================================================================
  index_t handoff_carrier;
  logic   handoff_current;
  logic   handoff_free;
  logic   handoff_take;

  assign handoff_carrier = carrier_index(burst_timing_item.tag.carrier);
  assign handoff_current = !epoch_stale(burst_timing_item.tag.epoch, regs_state[handoff_carrier]);
  assign handoff_free = regs_config[handoff_carrier].burst_mode &&
                        (state_q[handoff_carrier] == BURST_WAITING) &&
                        !handoff_pending_q[handoff_carrier];
  assign handoff_take = burst_timing_valid && handoff_current && handoff_free;

  always_comb begin
    handoff_taken = '0;
    handoff_taken[handoff_carrier] = handoff_take;
  end

  // ==========================================================================
  // T0: events of the issuing sample
  // ==========================================================================
  logic                                burst_mode_t0;
  logic                                abandon_hit_t0;
  svk_burst_state_e                    state_t0;
  symbol_t                             symbol_t0;
  logic                                first_t0;
  count_t                              offset_high_t0;
  count_t                              a_high_t0;
  logic             [   HALF_BITS-1:0] a_low_t0;
  tau_t                                a_t0;
  logic                                late_t0;
  tau_t                                delta_t0;
  logic             [SYMBOL_SHIFT-1:0] remainder_t0;
  logic             [             6:0] first_symbol_t0;
  logic                                waiting_t0;
  logic                                last_t0;

  assign burst_mode_t0 = regs_config[sample_carrier].burst_mode;
  assign abandon_hit_t0 = abandon_pending_q[sample_carrier] &&
                          (sample_marks.abandon == abandon_mark_q[sample_carrier]);
  assign leave_t0 = burst_mode_t0 && (finish_q[sample_carrier] ||
                    (abandon_hit_t0 && (state_q[sample_carrier] != BURST_WAITING)));
  assign step_t0 = burst_mode_t0 && handoff_pending_q[sample_carrier] &&
                   (sample_marks.handoff == handoff_mark_q[sample_carrier]);

  // a = ((nu + 1) mod 256) 2^16 - tau0, whose low half does not depend on nu
  assign offset_high_t0 = handoff_offset_q[sample_carrier][TAU_BITS-1:HALF_BITS];
  assign a_high_t0 = count_q[sample_carrier] + offset_high_t0;
  assign a_low_t0 = handoff_offset_q[sample_carrier][HALF_BITS-1:0];
  assign a_t0 = {a_high_t0, a_low_t0};
  assign late_t0 = $signed(a_t0) > FIRST_TAIL_POSITION;

  // t1 = max(15, ceil(a / 2^17)) and Delta = t1 2^17 - a
  assign remainder_t0 = -a_t0[SYMBOL_SHIFT-1:0];

  always_comb begin
    if (late_t0) begin
      delta_t0        = tau_t'(remainder_t0);
      first_symbol_t0 = 7'(a_t0[TAU_BITS-1:SYMBOL_SHIFT]) + 7'(a_t0[SYMBOL_SHIFT-1:0] != '0);
    end else begin
      delta_t0        = tau_t'(FIRST_TAIL_POSITION - a_t0);
      first_symbol_t0 = 7'(BURST_FIRST_TAIL);
    end
  end

  assign eta_offset_t0 = step_t0 ? ETA_BITS'({delta_t0, 7'd0}) : '0;

  // State, position and first flag after the events of this sample
  always_comb begin
    state_t0  = leave_t0 ? BURST_WAITING : state_q[sample_carrier];
    symbol_t0 = symbol_q[sample_carrier];
    first_t0  = first_q[sample_carrier] && !leave_t0;
    if (step_t0) begin
      first_t0 = 1'b1;
      if (first_symbol_t0 < 7'(BURST_TAIL_SYMBOLS)) begin
        state_t0  = BURST_TAIL;
        symbol_t0 = symbol_t'(first_symbol_t0);
      end else begin
        state_t0  = BURST_PAYLOAD;
        symbol_t0 = symbol_t'(first_symbol_t0) - symbol_t'(BURST_TAIL_SYMBOLS);
      end
    end
  end

  assign waiting_t0 = !burst_mode_t0 || (state_t0 == BURST_WAITING);
  assign last_t0 = (state_t0 == BURST_PAYLOAD) &&
                   (symbol_t0 == regs_config[sample_carrier].burst_symbols - 1'b1);

  // Loop settings of the sample
  assign send_t0 = burst_mode_t0 && (state_t0 == BURST_WAITING);
  assign closed_t0 = !send_t0;
  assign gains_t0  = burst_mode_t0 && ((state_t0 == BURST_TAIL) ||
                     (symbol_t0 < regs_config[sample_carrier].burst_gear));

  // Count of the first interpolant and position of the item of the sample
  always_comb begin
    burst_t0       = '0;
    burst_t0.count = count_q[sample_carrier];
    if (!waiting_t0) begin
      burst_t0.kind  = (state_t0 == BURST_TAIL) ? POSITION_TAIL : POSITION_PAYLOAD;
      burst_t0.index = symbol_t0;
      burst_t0.first = first_t0;
      burst_t0.last  = last_t0;
    end
  end

  // ==========================================================================
  // Per-carrier flops
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= {NUM_CARRIERS{BURST_WAITING}};
      count_q           <= '0;
      symbol_q          <= '0;
      first_q           <= '0;
      finish_q          <= '0;
      handoff_pending_q <= '0;
      handoff_mark_q    <= '0;
      abandon_pending_q <= '0;
      abandon_mark_q    <= '0;
      rearm_q           <= '0;
    end else begin
      rearm_q <= '0;

      // Intake
      if (handoff_take) begin
        handoff_pending_q[handoff_carrier] <= 1'b1;
        handoff_mark_q[handoff_carrier]    <= !handoff_mark_q[handoff_carrier];
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (carrier_timing_abandon[carrier] && regs_config[carrier].burst_mode &&
            !abandon_pending_q[carrier]) begin
          abandon_pending_q[carrier] <= 1'b1;
          abandon_mark_q[carrier]    <= !abandon_mark_q[carrier];
        end
      end

      // Issue
      if (issue_t0) begin
        count_q[sample_carrier]  <= count_q[sample_carrier] + count_t'(strobes_t0);
        state_q[sample_carrier]  <= state_t0;
        symbol_q[sample_carrier] <= symbol_t0;
        first_q[sample_carrier]  <= first_t0;
        finish_q[sample_carrier] <= 1'b0;
        if (step_t0) begin
          handoff_pending_q[sample_carrier] <= 1'b0;
        end
        if (abandon_hit_t0) begin
          abandon_pending_q[sample_carrier] <= 1'b0;
        end
        if (emits_t0 && !waiting_t0) begin
          first_q[sample_carrier]  <= 1'b0;
          finish_q[sample_carrier] <= last_t0;
          if ((state_t0 == BURST_TAIL) && (symbol_t0 == LAST_TAIL)) begin
            state_q[sample_carrier]  <= BURST_PAYLOAD;
            symbol_q[sample_carrier] <= '0;
          end else begin
            symbol_q[sample_carrier] <= symbol_t0 + 1'b1;
          end
        end
        rearm_q[sample_carrier] <= leave_t0 && !regs_restart[sample_carrier];
      end

      // Restart wins over everything
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          state_q[carrier]           <= BURST_WAITING;
          count_q[carrier]           <= '0;
          symbol_q[carrier]          <= '0;
          first_q[carrier]           <= 1'b0;
          finish_q[carrier]          <= 1'b0;
          handoff_pending_q[carrier] <= 1'b0;
          abandon_pending_q[carrier] <= 1'b0;
        end
      end
    end
  end

  // Hand-off words, data path only
  always_ff @(posedge clk) begin
    if (handoff_take) begin
      handoff_offset_q[handoff_carrier]  <= tau_t'(1 << HALF_BITS) - burst_timing_item.tau0;
      handoff_preload_q[handoff_carrier] <= burst_timing_item.preload;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign preload                 = handoff_preload_q[preload_carrier];
  assign timing_burst_rearm      = rearm_q;
  assign timing_regs_burst_state = state_q;
  assign handoff_pending         = handoff_pending_q;
  assign abandon_pending         = abandon_pending_q;

endmodule

// ============================================================================
// svk_carrier_burst.sv : burst positions, context preloads and confirmation
// ============================================================================

module svk_carrier_burst
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_STAGES = 9,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  svk_carrier_config_t  [      NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t   [      NUM_CARRIERS-1:0] regs_state,
    input  logic                 [      NUM_CARRIERS-1:0] regs_restart,
    input  logic                 [CARRIER_INDEX_BITS-1:0] carrier_c0,
    input  svk_burst_position_t                           position_c0,
    input  logic                                          pop_c0,
    input  logic                                          issue_c0,
    output logic                                          drop_c0,
    // Only the tags of a few stages and the preload flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  svk_carrier_control_t [         SOFT_STAGES:1] control,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [       PHASE_WIDTH-1:0] preload_frequency_c1,
    input  svk_carrier_front_t                            front_read_c1,
    output svk_carrier_front_t                            front_c1,
    input  svk_carrier_back_t                             back_read_c3,
    output svk_carrier_back_t                             back_c3,
    input  rail_t                                         decision_i_c4,
    input  rail_t                                         decision_q_c4,
    input  wide_rail_t                                    magnitude_i_c4,
    input  wide_rail_t                                    magnitude_q_c4,
    input  logic                 [     MISMATCH_BITS-1:0] mismatches_c6,
    output logic                 [     MISMATCH_BITS-1:0] mismatches_next_c6,
    output svk_carrier_burst_t   [         SOFT_STAGES:1] burst,
    output logic                 [ BURST_NOISE_WIDTH-1:0] noise_c7,
    output logic                 [      NUM_CARRIERS-1:0] burst_lock,
    output logic                 [      NUM_CARRIERS-1:0] carrier_timing_abandon,
    output logic                 [      NUM_CARRIERS-1:0] carrier_regs_burst_abandoned,
    output logic                 [      NUM_CARRIERS-1:0] carrier_regs_burst_confirmed
);

  localparam int unsigned NOISE_STAGES = 7;
  localparam int unsigned TAIL_INDEX_BITS = $clog2(BURST_TAIL_SYMBOLS);
  localparam logic [BURST_TAIL_SYMBOLS-1:0] TAIL_NEGATIVE =
      BURST_SIGN_NEGATIVE[BURST_PREAMBLE-1:BURST_UW_SYMBOLS];

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // C0: position of the head symbol
  // ==========================================================================
  logic                                     burst_mode_c0;
  logic                                     opening_c0;
  logic                                     late_c0;
  logic               [TAIL_INDEX_BITS-1:0] tail_index_c0;
  svk_carrier_burst_t                       burst_c0;
  logic               [   NUM_CARRIERS-1:0] running_q;

  assign burst_mode_c0 = regs_config[carrier_c0].burst_mode;
  assign tail_index_c0 = position_c0.index[TAIL_INDEX_BITS-1:0];
  assign opening_c0    = position_c0.first && (position_c0.kind == POSITION_TAIL) &&
                         (position_c0.index == BURST_SYMBOLS_BITS'(BURST_FIRST_TAIL));

  // Untagged symbols and the rest of an abandoned burst leave without issue
  assign drop_c0 = burst_mode_c0 && ((position_c0.kind == POSITION_NONE) ||
                                     (position_c0.first && !opening_c0) ||
                                     (!position_c0.first && !running_q[carrier_c0]));

  // A first symbol after tail 15 means the timing step landed late
  assign late_c0 = pop_c0 && drop_c0 && position_c0.first && (position_c0.kind != POSITION_NONE);

  always_comb begin
    burst_c0 = '0;
    burst_c0.item = burst_mode_c0;
    burst_c0.tail = position_c0.kind == POSITION_TAIL;
    burst_c0.first = position_c0.first;
    burst_c0.last = position_c0.last;
    burst_c0.start = (position_c0.kind == POSITION_PAYLOAD) && (position_c0.index == '0);
    burst_c0.negative = burst_c0.tail && TAIL_NEGATIVE[tail_index_c0];
    burst_c0.counted = burst_c0.tail && position_c0.index[TAIL_INDEX_BITS-1];
    burst_c0.final_tail = burst_c0.tail && (tail_index_c0 == '1);
    burst_c0.burst_gains = burst_c0.tail || (position_c0.index < regs_config[carrier_c0].burst_gear);
  end

  // ==========================================================================
  // Position pipeline
  // ==========================================================================
  logic [NOISE_STAGES:1][BURST_NOISE_WIDTH-1:0] noise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst <= '0;
    end else begin
      burst[1] <= (issue_c0 && burst_mode_c0) ? burst_c0 : '0;
      for (int stage = 2; stage <= SOFT_STAGES; stage++) begin
        burst[stage] <= burst[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_c0) begin
      noise[1] <= position_c0.preload.noise;
    end
    for (int stage = 2; stage <= NOISE_STAGES; stage++) begin
      noise[stage] <= noise[stage-1];
    end
  end

  assign noise_c7 = noise[NOISE_STAGES];

  // ==========================================================================
  // C1: front context preloads
  // ==========================================================================
  // The phase of unique-word symbol 63 is advanced to tail symbol 15 at issue,
  // so that C1 only selects between the stored and the preloaded word.
  svk_carrier_front_t opening_front_c1;

  always_ff @(posedge clk) begin
    if (issue_c0) begin
      opening_front_c1.phase <= position_c0.preload.phase +
          (position_c0.preload.frequency << PRELOAD_PHASE_SHIFT);
      opening_front_c1.frequency <= position_c0.preload.frequency;
      opening_front_c1.gain <= position_c0.preload.gain;
    end
  end

  always_comb begin
    front_c1 = front_read_c1;
    if (control[1].preload) begin
      front_c1.frequency = preload_frequency_c1;
    end
    if (burst[1].first) begin
      front_c1 = opening_front_c1;
    end
  end

  // ==========================================================================
  // C3: back context preloads
  // ==========================================================================
  always_comb begin
    back_c3 = back_read_c3;
    if (control[3].preload) begin
      back_c3.lock_sum    = '0;
      back_c3.lock_count  = '0;
      back_c3.timer_count = '0;
      back_c3.turn_score  = '0;
    end
    if (burst[3].first) begin
      back_c3.mismatches = '0;
    end
    if (burst[3].start) begin
      back_c3.error_sum  = '0;
      back_c3.signal_sum = '0;
      back_c3.noise_sum  = '0;
      back_c3.mer_count  = '0;
    end
  end

  // ==========================================================================
  // C4: hard decision against the known tail point
  // ==========================================================================
  svk_modulation_e modulation_c4;
  logic            mismatch_c4;
  logic            mismatch_c5;
  logic            mismatch_c6;

  assign modulation_c4 = regs_config[carrier_index(control[4].tag.carrier)].modulation;

  // The 8PSK decision matches only on the point nearer the I axis
  assign mismatch_c4 = (decision_i_c4[SYMBOL_WIDTH-1] != burst[4].negative) ||
                       ((modulation_c4 != MOD_BPSK) &&
                        (decision_q_c4[SYMBOL_WIDTH-1] != burst[4].negative)) ||
                       ((modulation_c4 == MOD_8PSK) && (magnitude_q_c4 > magnitude_i_c4));

  always_ff @(posedge clk) begin
    mismatch_c5 <= mismatch_c4;
    mismatch_c6 <= mismatch_c5;
  end

  // ==========================================================================
  // C6: mismatch count, confirmation and abandon
  // ==========================================================================
  index_t carrier_c6;
  logic   current_c6;
  logic   decided_c6;
  logic   rejected_c6;

  assign carrier_c6 = carrier_index(control[6].tag.carrier);
  assign current_c6 = control[6].valid && !is_stale(
      control[6].tag, regs_state[carrier_c6]
  ) && burst[6].item;
  assign mismatches_next_c6 = mismatches_c6 + MISMATCH_BITS'(burst[6].counted && mismatch_c6);
  assign decided_c6 = current_c6 && burst[6].final_tail;
  assign rejected_c6 = mismatches_next_c6 > regs_config[carrier_c6].burst_confirm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q                    <= '0;
      burst_lock                   <= '0;
      carrier_timing_abandon       <= '0;
      carrier_regs_burst_confirmed <= '0;
    end else begin
      carrier_timing_abandon       <= '0;
      carrier_regs_burst_confirmed <= '0;
      if (late_c0) begin
        running_q[carrier_c0]              <= 1'b0;
        burst_lock[carrier_c0]             <= 1'b0;
        carrier_timing_abandon[carrier_c0] <= 1'b1;
      end
      if (current_c6 && burst[6].first) begin
        running_q[carrier_c6]  <= 1'b1;
        burst_lock[carrier_c6] <= 1'b0;
      end
      if (decided_c6) begin
        running_q[carrier_c6]                    <= !rejected_c6;
        burst_lock[carrier_c6]                   <= !rejected_c6;
        carrier_timing_abandon[carrier_c6]       <= rejected_c6;
        carrier_regs_burst_confirmed[carrier_c6] <= !rejected_c6;
      end
      if (current_c6 && burst[6].last) begin
        running_q[carrier_c6]  <= 1'b0;
        burst_lock[carrier_c6] <= 1'b0;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          running_q[c]                    <= 1'b0;
          burst_lock[c]                   <= 1'b0;
          carrier_timing_abandon[c]       <= 1'b0;
          carrier_regs_burst_confirmed[c] <= 1'b0;
        end
      end
    end
  end

  assign carrier_regs_burst_abandoned = carrier_timing_abandon;

endmodule

// ============================================================================
// svk_carrier_turn.sv : quarter-turn score of a locked OQPSK carrier
// ============================================================================

module svk_carrier_turn
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_STAGES = 9,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                 [                  15:0] reference_c6,
    input  logic                                          decide_c6,
    input  logic                                          oqpsk_c6,
    input  logic                 [CARRIER_INDEX_BITS-1:0] carrier_c6,
    input  logic                 [      NUM_CARRIERS-1:0] carrier_regs_lock,
    // Only the preload flag of C6 is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  svk_carrier_control_t [         SOFT_STAGES:1] control,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [   TURN_SCORE_BITS-1:0] stored_score_c6,
    input  logic signed          [      SYMBOL_WIDTH+2:0] turn_difference_c6,
    output logic                                          turn_hold_c6,
    output logic                                          quarter_turn_c6,
    output logic                 [       PHASE_WIDTH-1:0] turn_offset_c6,
    output logic                 [   TURN_SCORE_BITS-1:0] turn_score_next_c6
);

  // A 90 degree step leaves OQPSK at an unstable point of the loop at fixed
  // timing, from which the timing loop would move half a symbol and slip a code
  // bit. The loop is turned by a quarter cycle instead, once the turned decision
  // point has scored better for long enough, and the timing error is held
  // meanwhile.
  typedef logic signed [TURN_SCORE_BITS+1:0] score_sum_t;
  score_sum_t                       turn_score_sum_c6;
  logic       [TURN_SCORE_BITS-1:0] turn_limit_c6;
  logic       [TURN_SCORE_BITS-1:0] turn_hold_level_c6;
  logic       [TURN_SCORE_BITS-1:0] turn_score_c6;

  assign turn_limit_c6 = TURN_SCORE_BITS'(reference_c6) << TURN_LIMIT_SHIFT;
  assign turn_hold_level_c6 = TURN_SCORE_BITS'(reference_c6) << TURN_HOLD_SHIFT;
  assign turn_score_sum_c6  = score_sum_t'({1'b0, stored_score_c6}) + score_sum_t'(turn_difference_c6);

  // Score clamped to the range 0 to the turn limit
  always_comb begin
    if (turn_score_sum_c6 < 0) begin
      turn_score_c6 = '0;
    end else if (turn_score_sum_c6 >= score_sum_t'({1'b0, turn_limit_c6})) begin
      turn_score_c6 = turn_limit_c6;
    end else begin
      turn_score_c6 = turn_score_sum_c6[TURN_SCORE_BITS-1:0];
    end
  end

  // The timing error is held on a locked carrier only, because no turn can
  // follow before lock. A score pinned at the limit in pull-in would otherwise
  // freeze a timing loop that closed on decoding, at the quarter-off point.
  assign turn_hold_c6    = decide_c6 && oqpsk_c6 && carrier_regs_lock[carrier_c6] &&
                           (turn_score_c6 > turn_hold_level_c6);
  assign quarter_turn_c6 = decide_c6 && oqpsk_c6 && carrier_regs_lock[carrier_c6] && !control[6].preload &&
                           (turn_score_c6 == turn_limit_c6);

  // A quarter turn needs lock, so the loop is closed whenever it applies
  assign turn_offset_c6 = quarter_turn_c6 ? QUARTER_TURN : '0;

  always_comb begin
    if (!decide_c6 || !oqpsk_c6 || quarter_turn_c6) begin
      turn_score_next_c6 = '0;
    end else begin
      turn_score_next_c6 = turn_score_c6;
    end
  end

endmodule

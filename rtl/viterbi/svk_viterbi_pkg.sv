// ============================================================================
// svk_viterbi_pkg.sv : Viterbi decoder constants and types
// ============================================================================

package svk_viterbi_pkg;

  // --------------------------------------------------------------------------
  // Trellis and block plan
  // --------------------------------------------------------------------------
  localparam int unsigned STATES = 64;
  localparam int unsigned STATE_BITS = 6;
  localparam logic [6:0] GENERATOR_X = 7'o171;
  localparam logic [6:0] GENERATOR_Y = 7'o133;

  localparam int unsigned BLOCK_STEPS = 128;
  localparam int unsigned TRACEBACK_STEPS = 96;
  localparam int unsigned RING_STEPS = 256;
  localparam int unsigned RING_BITS = 8;
  localparam int unsigned FIRST_RELEASE = RING_STEPS - TRACEBACK_STEPS;
  localparam int unsigned LATER_RELEASE = BLOCK_STEPS;
  localparam int unsigned TRACE_BITS = 9;
  localparam int unsigned BLOCK_BITS = 7;
  localparam int unsigned LENGTH_BITS = BLOCK_BITS + 1;

  // Ring words and release words hold two steps, even step in the low half
  localparam int unsigned PAIR_STEPS = 2;
  localparam int unsigned RING_WORDS = RING_STEPS / PAIR_STEPS;
  localparam int unsigned RING_WORD_BITS = RING_BITS - 1;
  localparam int unsigned TRACE_WORD_BITS = TRACE_BITS - 1;

  // Input buffer, steps per carrier
  localparam int unsigned INPUT_STEPS = 1024;
  localparam int unsigned INPUT_BITS = 10;
  localparam int unsigned INPUT_LEVEL_BITS = 11;

  // Release banks
  localparam int unsigned RELEASE_BANKS = 2;
  localparam int unsigned RELEASE_INDEX_BITS = 8;
  localparam int unsigned RELEASE_WORD_BITS = RELEASE_INDEX_BITS - 1;

  // --------------------------------------------------------------------------
  // Path metric width per soft width
  // --------------------------------------------------------------------------
  function automatic int unsigned metric_width(input int unsigned soft_width);
    return (soft_width > 4) ? 10 : 9;
  endfunction

  // Every state but 0 starts a burst at Delta0 = 2^(S+1)
  function automatic int unsigned known_offset(input int unsigned soft_width);
    return 1 << (soft_width + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Encoder outputs on the branch into next_state from predecessor bit b
  // --------------------------------------------------------------------------
  function automatic logic [1:0] branch_label(input logic [STATE_BITS-1:0] next_state,
                                              input logic b);
    logic [6:0] window;
    window = {next_state, b};
    return {^(window & GENERATOR_X), ^(window & GENERATOR_Y)};
  endfunction

endpackage

// ============================================================================
// svk_framer_pkg.sv : framer constants and types
// ============================================================================

package svk_framer_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Framing constants
  // --------------------------------------------------------------------------
  localparam int unsigned CODEWORD_BITS = 8 * CODEWORD_BYTES;
  localparam int unsigned BIT_COUNT_BITS = $clog2(CODEWORD_BITS);
  localparam int unsigned BRANCHES = 12;
  localparam int unsigned CELL_BYTES = 17;
  localparam int unsigned BRANCH_BITS = $clog2(BRANCHES);
  localparam int unsigned POINTER_BITS = $clog2((BRANCHES - 1) * CELL_BYTES);
  localparam int unsigned CARRIER_MEMORY = CELL_BYTES * BRANCHES * (BRANCHES - 1) / 2;
  localparam int unsigned FILL_PERIODS = BRANCHES - 1;
  localparam int unsigned PERIOD_BITS = $clog2(FILL_PERIODS + 1);
  localparam int unsigned SCRAMBLER_BITS = 15;
  localparam logic [SCRAMBLER_BITS-1:0] SCRAMBLER_SEED = 15'b000_0000_1010_1001;
  localparam int unsigned TIMEOUT_BITS = 16;
  localparam logic [1:0] CONFIRM_SCORES = 2'd2;
  localparam int unsigned HUNT_DEPTH = 32;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum logic {
    SYNC_HUNT = 1'b0,
    SYNC_LOCK = 1'b1
  } svk_framer_sync_state_e;

  // Sync candidate, from its first sync byte to lock or its first miss
  typedef struct packed {
    logic [3:0] hit_count;
    logic       invert;
    logic       polarity_known;
    logic       previous_inverted;
    logic       group_known;
    logic       group_confirmed;
    logic [2:0] group_slot;
    logic       resolution_pending;
  } svk_framer_candidate_t;

  typedef struct packed {
    logic [BIT_COUNT_BITS-1:0] position;
    svk_framer_candidate_t     candidate;
  } svk_framer_hunt_entry_t;

  // Second locked position beside a lock that is not confirmed
  typedef struct packed {
    logic                      valid;
    logic [BIT_COUNT_BITS-1:0] bit_count;
    logic [1:0]                confirm_count;
    svk_framer_candidate_t     candidate;
  } svk_framer_standby_t;

  typedef struct packed {
    svk_framer_sync_state_e        state;
    logic [7:0]                    window;
    logic [BIT_COUNT_BITS-1:0]     bit_count;
    logic [BIT_COUNT_BITS-1:0]     search_count;
    logic [3:0]                    miss_count;
    logic                          proven;
    svk_framer_candidate_t         candidate;
    svk_framer_standby_t           standby;
    logic                          delivering;
    logic [BIT_COUNT_BITS-1:0]     mark_age;
    logic [BIT_COUNT_BITS-1:0]     hunt_bits;
    logic [TIMEOUT_BITS-1:0]       hunt_units;
    logic [BIT_COUNT_BITS-1:0]     score_age;
    logic                          flip_pending;
    logic [1:0]                    confirm_count;
    logic [BURST_PACKETS_BITS-1:0] burst_codeword;
  } svk_framer_sync_context_t;

  // Byte of the interleaved stream, polarity corrected, still scrambled
  typedef struct packed {
    svk_tag_t   tag;
    logic [7:0] data;
    logic       sync;
    logic       group_start;
    logic       start;
    logic       burst;
  } svk_framer_byte_t;

  typedef logic [BRANCH_BITS-1:0] branch_t;
  typedef logic [POINTER_BITS-1:0] pointer_t;

  // Cells of branch j hold 17 (11 - j) bytes, branch 11 has none
  function automatic int unsigned branch_length(input int unsigned branch);
    return CELL_BYTES * (BRANCHES - 1 - branch);
  endfunction

  function automatic int unsigned branch_base(input int unsigned branch);
    int unsigned base;
    base = 0;
    for (int unsigned previous = 0; previous < branch; previous++) begin
      base = base + branch_length(previous);
    end
    return base;
  endfunction

  // Eight scrambler steps, the first output bit on the MSB
  function automatic logic [SCRAMBLER_BITS+7:0] scrambler_byte(
      input logic [SCRAMBLER_BITS-1:0] state);
    logic [SCRAMBLER_BITS-1:0] register_bits;
    logic [               7:0] sequence_bits;
    logic                      output_bit;
    register_bits = state;
    for (int step = 7; step >= 0; step--) begin
      output_bit          = register_bits[13] ^ register_bits[14];
      sequence_bits[step] = output_bit;
      register_bits       = {register_bits[13:0], output_bit};
    end
    return {register_bits, sequence_bits};
  endfunction

endpackage

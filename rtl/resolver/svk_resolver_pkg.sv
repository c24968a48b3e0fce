// ============================================================================
// svk_resolver_pkg.sv : resolver check equations and pipeline types
// ============================================================================

package svk_resolver_pkg;
  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Hypothesis space
  // --------------------------------------------------------------------------
  localparam int unsigned MAPS = 16;
  localparam int unsigned MAP_BITS = 4;
  localparam int unsigned QPSK_MAPS = 4;
  localparam int unsigned PHASES = 8;
  localparam int unsigned PHASE_BITS = 3;
  localparam int unsigned COUNT_BITS = 15;
  localparam int unsigned BIT_COUNT_BITS = 15;
  localparam int unsigned TIMEOUT_BITS = 16;
  localparam int unsigned SLOT_BITS = 2;

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  localparam int unsigned SYMBOL_FIFO_DEPTH = 32;
  localparam int unsigned SYMBOL_LEVEL_BITS = $clog2(SYMBOL_FIFO_DEPTH + 1);

  // QPSK and OQPSK maps; 8PSK uses all sixteen map values as symmetries
  localparam logic [MAP_BITS-1:0] MAP_IDENTITY = 4'd0;
  localparam logic [MAP_BITS-1:0] MAP_ROTATE = 4'd1;
  localparam logic [MAP_BITS-1:0] MAP_SWAP = 4'd2;
  localparam logic [MAP_BITS-1:0] MAP_SWAP_ROTATE = 4'd3;

  typedef logic [MAP_BITS-1:0] svk_resolver_map_t;

  typedef struct packed {
    svk_resolver_map_t     map;
    logic [PHASE_BITS-1:0] phase;
  } svk_hypothesis_t;

  // --------------------------------------------------------------------------
  // 8PSK symmetries
  // --------------------------------------------------------------------------
  // Map bits: 3 conjugation, 2:1 quarter turns undone, 0 reads T45. An odd
  // quarter turn (map bit 1) swaps c0 and c1, and each symmetry inverts a
  // fixed subset of (c0, c1, c2).
  localparam int unsigned SLOTS_PER_TRIPLE = 3;

  function automatic logic [SLOTS_PER_TRIPLE-1:0] symmetry_inversion(
      input logic conjugate, input logic [1:0] quarter_turns);
    logic [SLOTS_PER_TRIPLE-1:0] inversion;
    unique case (quarter_turns)
      2'd0:    inversion = 3'b000;
      2'd1:    inversion = 3'b101;
      2'd2:    inversion = 3'b011;
      default: inversion = 3'b110;
    endcase
    inversion[0] = inversion[0] ^ conjugate;
    return inversion;
  endfunction

  // --------------------------------------------------------------------------
  // Check equations, one per puncturing period, ending on position 1.
  // Bit i taps the code bit i places before the current one.
  // --------------------------------------------------------------------------
  localparam int unsigned CHECK_SPAN = 50;
  localparam int unsigned CHECK_END = 1;

  localparam logic [CHECK_SPAN-1:0] CHECK_1_2 = 50'h00000000038f7;
  localparam logic [CHECK_SPAN-1:0] CHECK_2_3 = 50'h00000000f15a7;
  localparam logic [CHECK_SPAN-1:0] CHECK_3_4 = 50'h0000003f5b29f;
  localparam logic [CHECK_SPAN-1:0] CHECK_5_6 = 50'h0003d5c9fc07f;
  localparam logic [CHECK_SPAN-1:0] CHECK_7_8 = 50'h3efa8f1f5a07f;

  function automatic logic [CHECK_SPAN-1:0] check_mask(input svk_code_rate_e rate);
    unique case (rate)
      RATE_1_2: return CHECK_1_2;
      RATE_2_3: return CHECK_2_3;
      RATE_3_4: return CHECK_3_4;
      RATE_5_6: return CHECK_5_6;
      RATE_7_8: return CHECK_7_8;
      default:  return '0;
    endcase
  endfunction

  // Parity of the taps on every other bit. Inverting one rail of a QPSK
  // stream flips the syndrome by this constant, for either alignment,
  // because every check has even weight.
  function automatic logic check_rail_parity(input svk_code_rate_e rate);
    return ^(check_mask(rate) &{25{2'b01}});
  endfunction

  // Taps whose distance from the current bit is 0, 1 or 2 modulo 3. An
  // inversion of one symbol slot adds the parity of the taps on that slot.
  localparam logic [CHECK_SPAN-1:0] TAPS_RESIDUE_0 = {2'b01, {16{3'b001}}};
  localparam logic [CHECK_SPAN-1:0] TAPS_RESIDUE_1 = {2'b10, {16{3'b010}}};
  localparam logic [CHECK_SPAN-1:0] TAPS_RESIDUE_2 = {2'b00, {16{3'b100}}};

  function automatic logic [SLOTS_PER_TRIPLE-1:0] check_residue_parity(input svk_code_rate_e rate);
    return {
      ^(check_mask(rate) & TAPS_RESIDUE_2),
      ^(check_mask(rate) & TAPS_RESIDUE_1),
      ^(check_mask(rate) & TAPS_RESIDUE_0)
    };
  endfunction

  // --------------------------------------------------------------------------
  // 8PSK ties, one octal digit per phase from phase 7 down to phase 0. Bit 0
  // ties map XOR 4, bit 1 map XOR 8 and bit 2 map XOR 12. Checked against
  // the encoder and the check taps by the resolver tie test.
  // --------------------------------------------------------------------------
  localparam int unsigned TIE_BITS = 3;

  localparam logic [PHASES*TIE_BITS-1:0] TIES_1_2 = 24'o00000000;
  localparam logic [PHASES*TIE_BITS-1:0] TIES_2_3 = 24'o00000241;
  localparam logic [PHASES*TIE_BITS-1:0] TIES_3_4 = 24'o00000000;
  localparam logic [PHASES*TIE_BITS-1:0] TIES_5_6 = 24'o00124124;
  localparam logic [PHASES*TIE_BITS-1:0] TIES_7_8 = 24'o77777777;

  function automatic logic [TIE_BITS-1:0] tie_mask(input svk_code_rate_e rate,
                                                   input logic [PHASE_BITS-1:0] phase);
    logic [PHASES*TIE_BITS-1:0] table_bits;
    unique case (rate)
      RATE_1_2: table_bits = TIES_1_2;
      RATE_2_3: table_bits = TIES_2_3;
      RATE_3_4: table_bits = TIES_3_4;
      RATE_5_6: table_bits = TIES_5_6;
      RATE_7_8: table_bits = TIES_7_8;
      default:  table_bits = '0;
    endcase
    return table_bits[phase*TIE_BITS+:TIE_BITS];
  endfunction

  localparam int unsigned LENGTH_BITS = 4;

  function automatic logic [LENGTH_BITS-1:0] period_length(input svk_code_rate_e rate);
    unique case (rate)
      RATE_1_2: return 4'd2;
      RATE_2_3: return 4'd3;
      RATE_3_4: return 4'd4;
      RATE_5_6: return 4'd6;
      RATE_7_8: return 4'd8;
      default:  return 4'd2;
    endcase
  endfunction

  localparam int unsigned MIN_WINDOW_LOG2 = 3;

  // --------------------------------------------------------------------------
  // Code bit in flight
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                        valid;
    svk_carrier_t                carrier;
    svk_epoch_t                  epoch;
    logic [PHASE_BITS-1:0]       phase;
    logic [MAPS-1:0]             syndrome;
    logic [SLOT_BITS-1:0]        slot;
    svk_modulation_e             modulation;
    logic                        phase_allowed;
    logic                        counted;
    logic                        sweep;
    logic                        sweep_first;
    logic                        sweep_last;
    logic                        decide;
    logic                        symbol_first;
    logic                        second;
    logic                        carrier_lock;
    logic                        quarter_turn;
    logic                        preload_parity;
    logic [PHASE_BITS-1:0]       position_base;
    svk_soft_t [SOFT_VALUES-1:0] soft_values;
    logic                        burst_first;
    logic                        burst_last;
  } svk_resolver_bit_t;

endpackage

// ============================================================================
// svk_resolver_pkg.sv : resolver check equations and pipeline types
// ============================================================================

package svk_resolver_pkg;
  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Hypothesis space
  // --------------------------------------------------------------------------
  localparam int unsigned MAPS = 4;
  localparam int unsigned MAP_BITS = 2;
  localparam int unsigned PHASES = 8;
  localparam int unsigned PHASE_BITS = 3;
  localparam int unsigned COUNT_BITS = 15;
  localparam int unsigned BIT_COUNT_BITS = 15;
  localparam int unsigned TIMEOUT_BITS = 16;

  typedef enum logic [MAP_BITS-1:0] {
    MAP_IDENTITY    = 2'd0,
    MAP_ROTATE      = 2'd1,
    MAP_SWAP        = 2'd2,
    MAP_SWAP_ROTATE = 2'd3
  } svk_resolver_map_e;

  typedef struct packed {
    svk_resolver_map_e     map;
    logic [PHASE_BITS-1:0] phase;
  } svk_hypothesis_t;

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
    logic                             valid;
    svk_carrier_t                     carrier;
    svk_epoch_t                       epoch;
    logic [PHASE_BITS-1:0]            phase;
    logic [MAPS-1:0]                  syndrome;
    logic                             counted;
    logic                             sweep;
    logic                             sweep_first;
    logic                             sweep_last;
    logic                             decide;
    logic                             symbol_first;
    logic                             second;
    logic                             carrier_lock;
    logic                             quarter_turn;
    logic                             preload_parity;
    logic [PHASE_BITS-1:0]            position_base;
    logic signed [MAX_SOFT_WIDTH-1:0] soft_i;
    logic signed [MAX_SOFT_WIDTH-1:0] soft_q;
  } svk_resolver_bit_t;

endpackage

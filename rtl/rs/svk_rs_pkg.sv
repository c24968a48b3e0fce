// ============================================================================
// svk_rs_pkg.sv : GF(256) arithmetic and RS decoder types
// ============================================================================

package svk_rs_pkg;

  import svk_pkg::*;

  // --------------------------------------------------------------------------
  // Code parameters
  // --------------------------------------------------------------------------
  localparam int unsigned PARITY_BYTES = CODEWORD_BYTES - PACKET_BYTES;
  localparam int unsigned MAX_ERRORS = PARITY_BYTES / 2;
  localparam int unsigned LOCATOR_TERMS = MAX_ERRORS + 1;
  localparam int unsigned EVALUATOR_TERMS = MAX_ERRORS;
  localparam int unsigned FIELD_ORDER = 255;
  localparam int unsigned POSITION_BITS = 8;
  localparam int unsigned LENGTH_BITS = 5;
  localparam int unsigned COUNT_BITS = 4;
  localparam int unsigned HALVES = 2;

  // Chien starts at byte 0, the coefficient of x^203, so x = alpha^(255 - 203)
  localparam int unsigned CHIEN_OFFSET = FIELD_ORDER - (CODEWORD_BYTES - 1);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef logic [7:0] gf_t;
  typedef gf_t [PARITY_BYTES-1:0] svk_rs_syndromes_t;
  typedef gf_t [LOCATOR_TERMS-1:0] svk_rs_locator_t;
  typedef gf_t [EVALUATOR_TERMS-1:0] svk_rs_evaluator_t;
  typedef logic [POSITION_BITS-1:0] svk_rs_position_t;

  typedef struct packed {
    svk_tag_t tag;
    logic     half;
  } svk_rs_job_t;

  typedef struct packed {
    svk_rs_position_t position;
    gf_t              value;
  } svk_rs_correction_t;

  typedef svk_rs_correction_t [MAX_ERRORS-1:0] svk_rs_correction_list_t;

  // --------------------------------------------------------------------------
  // Field arithmetic, polynomial 0x11D
  // --------------------------------------------------------------------------
  function automatic gf_t gf_multiply(input gf_t a, input gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (b[bit_index]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  // Squaring is linear: spread the bits to even powers, then reduce
  function automatic gf_t gf_square(input gf_t a);
    logic [14:0] spread;
    spread = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      spread[2*bit_index] = a[bit_index];
    end
    for (int power = 14; power >= 8; power--) begin
      if (spread[power]) begin
        spread[power-:9] = spread[power-:9] ^ 9'h11D;
      end
    end
    return spread[7:0];
  endfunction

  // Constant powers of alpha, elaboration only
  function automatic gf_t gf_alpha_power(input int unsigned exponent);
    gf_t         value;
    int unsigned reduced;
    reduced = exponent;
    while (reduced >= FIELD_ORDER) begin
      reduced = reduced - FIELD_ORDER;
    end
    value = 8'h01;
    for (int unsigned step = 0; step < reduced; step++) begin
      value = gf_multiply(value, 8'h02);
    end
    return value;
  endfunction

endpackage

// ============================================================================
// svk_carrier_rotator.sv : derotation by the carrier NCO phase
// ============================================================================

module svk_carrier_rotator
  import svk_pkg::*;
(
    input  logic              clk,
    input  logic        [9:0] phase_index_c1,
    input  svk_symbol_t       point_c1,
    output svk_symbol_t       point_c3
);

  localparam int unsigned TABLE_BITS = 10;
  localparam int unsigned TRIG_BITS = 16;
  localparam int unsigned PRODUCT_BITS = SYMBOL_WIDTH + TRIG_BITS + 1;
  localparam int unsigned TRIG_SHIFT = 14;

  typedef logic signed [TRIG_BITS-1:0] trig_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;

  function automatic logic signed [SYMBOL_WIDTH-1:0] round_saturate(input product_t value);
    product_t rounded;
    rounded = (value + product_t'(1 <<< (TRIG_SHIFT - 1))) >>> TRIG_SHIFT;
    if (rounded > product_t'(32767)) begin
      return 16'sh7fff;
    end
    if (rounded < -product_t'(32768)) begin
      return 16'sh8000;
    end
    return rounded[SYMBOL_WIDTH-1:0];
  endfunction

  // ==========================================================================
  // C1: table lookup
  // ==========================================================================
  logic        [TABLE_BITS-1:0] index_c1;
  logic        [           1:0] quadrant_c1;
  logic        [           7:0] offset_c1;
  logic        [          14:0] sine_c1;
  logic        [          14:0] cosine_c1;
  trig_t                        cos_c1;
  trig_t                        sin_c1;
  trig_t                        cos_c2;
  trig_t                        sin_c2;
  svk_symbol_t                  point_c2;

  assign index_c1    = phase_index_c1;
  assign quadrant_c1 = index_c1[TABLE_BITS-1-:2];
  assign offset_c1 = index_c1[7:0];

  svk_carrier_sine u_sine (
      .address(offset_c1),
      .sine   (sine_c1)
  );

  svk_carrier_sine u_cosine (
      .address(~offset_c1),
      .sine   (cosine_c1)
  );

  always_comb begin
    unique case (quadrant_c1)
      2'd0: begin
        cos_c1 = trig_t'(cosine_c1);
        sin_c1 = trig_t'(sine_c1);
      end
      2'd1: begin
        cos_c1 = -trig_t'(sine_c1);
        sin_c1 = trig_t'(cosine_c1);
      end
      2'd2: begin
        cos_c1 = -trig_t'(cosine_c1);
        sin_c1 = -trig_t'(sine_c1);
      end
      default: begin
        cos_c1 = trig_t'(sine_c1);
        sin_c1 = -trig_t'(cosine_c1);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    cos_c2   <= cos_c1;
    sin_c2   <= sin_c1;
    point_c2 <= point_c1;
  end

  // ==========================================================================
  // C2: complex multiply by exp(-j phase)
  // ==========================================================================
  product_t real_c3;
  product_t imag_c3;

  always_ff @(posedge clk) begin
    real_c3 <= product_t'(point_c2.i) * product_t'(cos_c2) + product_t'(point_c2.q) * product_t'(sin_c2);
    imag_c3 <= product_t'(point_c2.q) * product_t'(cos_c2) - product_t'(point_c2.i) * product_t'(sin_c2);
  end

  assign point_c3.i = round_saturate(real_c3);
  assign point_c3.q = round_saturate(imag_c3);

endmodule

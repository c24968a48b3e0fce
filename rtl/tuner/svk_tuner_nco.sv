// ============================================================================
// svk_tuner_nco.sv : phase accumulator and sine/cosine generator
// ============================================================================

module svk_tuner_nco
  import svk_pkg::*;
  import svk_tuner_tables_pkg::*;
#(
    parameter int unsigned NCO_WIDTH = 18
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          valid_s1,
    input  logic        [PHASE_WIDTH-1:0] nco_word,
    output logic                          valid_s7,
    output logic signed [  NCO_WIDTH-1:0] sine_s7,
    output logic signed [  NCO_WIDTH-1:0] cosine_s7
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned TABLE_WIDTH = TABLE_FRACTION_BITS;
  localparam int unsigned OFFSET_WIDTH = 16;
  localparam int unsigned DELTA_WIDTH = 15;
  localparam int unsigned SLOPE_WIDTH = 16;
  localparam int unsigned FIRST_WIDTH = DELTA_WIDTH + SLOPE_WIDTH + 1;
  localparam int unsigned FIRST_TERM_WIDTH = 16;
  localparam int unsigned COARSE_DELTA_WIDTH = 12;
  localparam int unsigned HALF_SQUARE_WIDTH = 9;
  localparam int unsigned CURVE_WIDTH = 10;
  localparam int unsigned SECOND_WIDTH = HALF_SQUARE_WIDTH + CURVE_WIDTH;
  localparam int unsigned CURVE_SHIFT = 11;
  localparam int unsigned SECOND_TERM_WIDTH = SECOND_WIDTH - CURVE_SHIFT;
  localparam int unsigned HALF_SQUARE_SHIFT = 13;
  localparam int unsigned FINE_WIDTH = TABLE_WIDTH + 2;
  localparam int unsigned ROUND_SHIFT = TABLE_WIDTH - (NCO_WIDTH - 1);
  localparam int unsigned QUADRANT_LSB = PHASE_WIDTH - 2;
  localparam int unsigned INDEX_LSB = QUADRANT_LSB - TABLE_INDEX_BITS;

  // round(2 pi 2^13), so that delta is the table offset in units of 2^-20 rad
  localparam logic signed [17:0] RADIAN_CONSTANT = 18'sd51472;
  localparam logic signed [NCO_WIDTH:0] NCO_LIMIT = (NCO_WIDTH + 1)'((1 << (NCO_WIDTH - 1)) - 1);
  localparam logic signed [NCO_WIDTH-1:0] NCO_MAX = NCO_WIDTH'((1 << (NCO_WIDTH - 1)) - 1);
  localparam logic signed [NCO_WIDTH-1:0] NCO_MIN = -NCO_MAX;

  // Rounding points
  localparam int unsigned RADIAN_SHIFT = 17;
  localparam int unsigned FIRST_SHIFT = 15;
  localparam int unsigned SCALED_WIDTH = OFFSET_WIDTH + 18;
  localparam logic signed [SCALED_WIDTH-1:0] RADIAN_HALF = SCALED_WIDTH'(1 << (RADIAN_SHIFT - 1));
  localparam logic signed [FIRST_WIDTH-1:0] FIRST_HALF = FIRST_WIDTH'(1 << (FIRST_SHIFT - 1));
  localparam logic signed [FINE_WIDTH-1:0] FINE_HALF = FINE_WIDTH'(1 << (ROUND_SHIFT - 1));

  typedef logic [1:0] quadrant_t;

  // ==========================================================================
  // Pipeline valids
  // ==========================================================================
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 & ~clear;
      valid_s3 <= valid_s2 & ~clear;
      valid_s4 <= valid_s3 & ~clear;
      valid_s5 <= valid_s4 & ~clear;
      valid_s6 <= valid_s5 & ~clear;
      valid_s7 <= valid_s6 & ~clear;
    end
  end

  // ==========================================================================
  // s1: phase accumulator
  // ==========================================================================
  logic [PHASE_WIDTH-1:0] phase_accumulator;
  logic [PHASE_WIDTH-1:0] phase_s2;

  always_ff @(posedge clk) begin
    if (clear) begin
      phase_accumulator <= '0;
    end else if (valid_s1) begin
      phase_accumulator <= phase_accumulator + nco_word;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      phase_s2 <= phase_accumulator;
    end
  end

  // ==========================================================================
  // s2: table lookup and offset in radians
  // ==========================================================================
  svk_tuner_table_entry_t                    table_entry_s2;
  logic signed            [OFFSET_WIDTH-1:0] offset_s2;
  logic signed            [SCALED_WIDTH-1:0] offset_scaled_s2;
  logic signed            [ DELTA_WIDTH-1:0] delta_s2;

  quadrant_t                                 quadrant_s3;
  logic                   [ TABLE_WIDTH-1:0] sine_s3;
  logic                   [ TABLE_WIDTH-1:0] cosine_s3;
  logic signed            [ DELTA_WIDTH-1:0] delta_s3;

  assign table_entry_s2   = sine_cosine(phase_s2[INDEX_LSB+:TABLE_INDEX_BITS]);
  // Offset from the cell centre, truncated to 16 bits
  assign offset_s2        = {~phase_s2[INDEX_LSB-1], phase_s2[INDEX_LSB-2-:OFFSET_WIDTH-1]};
  assign offset_scaled_s2 = offset_s2 * RADIAN_CONSTANT;
  assign delta_s2         = DELTA_WIDTH'((offset_scaled_s2 + RADIAN_HALF) >>> RADIAN_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      quadrant_s3 <= phase_s2[QUADRANT_LSB+:2];
      sine_s3     <= table_entry_s2.sine;
      cosine_s3   <= table_entry_s2.cosine;
      delta_s3    <= delta_s2;
    end
  end

  // ==========================================================================
  // s3: first-order products and offset square
  // ==========================================================================
  logic signed [           SLOPE_WIDTH:0] sine_slope_s3;
  logic signed [           SLOPE_WIDTH:0] cosine_slope_s3;
  logic signed [  COARSE_DELTA_WIDTH-1:0] coarse_delta_s3;
  logic signed [2*COARSE_DELTA_WIDTH-1:0] square_s3;

  quadrant_t                              quadrant_s4;
  logic        [         TABLE_WIDTH-1:0] sine_s4;
  logic        [         TABLE_WIDTH-1:0] cosine_s4;
  logic signed [         FIRST_WIDTH-1:0] first_sine_product_s4;
  logic signed [         FIRST_WIDTH-1:0] first_cosine_product_s4;
  logic        [   HALF_SQUARE_WIDTH-1:0] half_square_s4;

  assign sine_slope_s3   = {1'b0, sine_s3[TABLE_WIDTH-1-:SLOPE_WIDTH]};
  assign cosine_slope_s3 = {1'b0, cosine_s3[TABLE_WIDTH-1-:SLOPE_WIDTH]};
  assign coarse_delta_s3 = delta_s3[DELTA_WIDTH-1-:COARSE_DELTA_WIDTH];
  assign square_s3       = coarse_delta_s3 * coarse_delta_s3;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      quadrant_s4             <= quadrant_s3;
      sine_s4                 <= sine_s3;
      cosine_s4               <= cosine_s3;
      first_sine_product_s4   <= FIRST_WIDTH'(delta_s3 * cosine_slope_s3);
      first_cosine_product_s4 <= FIRST_WIDTH'(delta_s3 * sine_slope_s3);
      half_square_s4          <= HALF_SQUARE_WIDTH'(square_s3 >>> HALF_SQUARE_SHIFT);
    end
  end

  // ==========================================================================
  // s4: first-order terms and second-order products
  // ==========================================================================
  logic signed [ FIRST_TERM_WIDTH-1:0] first_sine_s4;
  logic signed [ FIRST_TERM_WIDTH-1:0] first_cosine_s4;
  logic        [     SECOND_WIDTH-1:0] second_sine_product_s4;
  logic        [     SECOND_WIDTH-1:0] second_cosine_product_s4;

  quadrant_t                           quadrant_s5;
  logic        [      TABLE_WIDTH-1:0] sine_s5;
  logic        [      TABLE_WIDTH-1:0] cosine_s5;
  logic signed [ FIRST_TERM_WIDTH-1:0] first_sine_s5;
  logic signed [ FIRST_TERM_WIDTH-1:0] first_cosine_s5;
  logic        [SECOND_TERM_WIDTH-1:0] second_sine_s5;
  logic        [SECOND_TERM_WIDTH-1:0] second_cosine_s5;

  assign first_sine_s4 = FIRST_TERM_WIDTH'((first_sine_product_s4 + FIRST_HALF) >>> FIRST_SHIFT);
  assign first_cosine_s4 =
      FIRST_TERM_WIDTH'((first_cosine_product_s4 + FIRST_HALF) >>> FIRST_SHIFT);
  assign second_sine_product_s4 = half_square_s4 * sine_s4[TABLE_WIDTH-1-:CURVE_WIDTH];
  assign second_cosine_product_s4 = half_square_s4 * cosine_s4[TABLE_WIDTH-1-:CURVE_WIDTH];

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      quadrant_s5      <= quadrant_s4;
      sine_s5          <= sine_s4;
      cosine_s5        <= cosine_s4;
      first_sine_s5    <= first_sine_s4;
      first_cosine_s5  <= first_cosine_s4;
      second_sine_s5   <= SECOND_TERM_WIDTH'(second_sine_product_s4 >> CURVE_SHIFT);
      second_cosine_s5 <= SECOND_TERM_WIDTH'(second_cosine_product_s4 >> CURVE_SHIFT);
    end
  end

  // ==========================================================================
  // s5: Taylor sum
  // ==========================================================================
  logic signed [FINE_WIDTH-1:0] base_sine_s5;
  logic signed [FINE_WIDTH-1:0] base_cosine_s5;
  logic signed [FINE_WIDTH-1:0] curve_sine_s5;
  logic signed [FINE_WIDTH-1:0] curve_cosine_s5;
  logic signed [FINE_WIDTH-1:0] fine_sine_s5;
  logic signed [FINE_WIDTH-1:0] fine_cosine_s5;

  quadrant_t                    quadrant_s6;
  logic signed [FINE_WIDTH-1:0] fine_sine_s6;
  logic signed [FINE_WIDTH-1:0] fine_cosine_s6;

  assign base_sine_s5    = FINE_WIDTH'(sine_s5);
  assign base_cosine_s5  = FINE_WIDTH'(cosine_s5);
  assign curve_sine_s5   = FINE_WIDTH'(second_sine_s5);
  assign curve_cosine_s5 = FINE_WIDTH'(second_cosine_s5);
  assign fine_sine_s5    = base_sine_s5 + FINE_WIDTH'(first_sine_s5) - curve_sine_s5;
  assign fine_cosine_s5  = base_cosine_s5 - FINE_WIDTH'(first_cosine_s5) - curve_cosine_s5;

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      quadrant_s6    <= quadrant_s5;
      fine_sine_s6   <= fine_sine_s5;
      fine_cosine_s6 <= fine_cosine_s5;
    end
  end

  // ==========================================================================
  // s6: round, saturate and unfold the quadrant
  // ==========================================================================
  logic signed [  NCO_WIDTH:0] wide_sine_s6;
  logic signed [  NCO_WIDTH:0] wide_cosine_s6;
  logic signed [NCO_WIDTH-1:0] limit_sine_s6;
  logic signed [NCO_WIDTH-1:0] limit_cosine_s6;

  assign wide_sine_s6   = (NCO_WIDTH + 1)'((fine_sine_s6 + FINE_HALF) >>> ROUND_SHIFT);
  assign wide_cosine_s6 = (NCO_WIDTH + 1)'((fine_cosine_s6 + FINE_HALF) >>> ROUND_SHIFT);

  always_comb begin
    limit_sine_s6 = wide_sine_s6[NCO_WIDTH-1:0];
    if (wide_sine_s6 > NCO_LIMIT) begin
      limit_sine_s6 = NCO_MAX;
    end else if (wide_sine_s6 < -NCO_LIMIT) begin
      limit_sine_s6 = NCO_MIN;
    end

    limit_cosine_s6 = wide_cosine_s6[NCO_WIDTH-1:0];
    if (wide_cosine_s6 > NCO_LIMIT) begin
      limit_cosine_s6 = NCO_MAX;
    end else if (wide_cosine_s6 < -NCO_LIMIT) begin
      limit_cosine_s6 = NCO_MIN;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      unique case (quadrant_s6)
        2'd0: begin
          sine_s7   <= limit_sine_s6;
          cosine_s7 <= limit_cosine_s6;
        end
        2'd1: begin
          sine_s7   <= limit_cosine_s6;
          cosine_s7 <= -limit_sine_s6;
        end
        2'd2: begin
          sine_s7   <= -limit_sine_s6;
          cosine_s7 <= -limit_cosine_s6;
        end
        default: begin
          sine_s7   <= -limit_cosine_s6;
          cosine_s7 <= limit_sine_s6;
        end
      endcase
    end
  end

endmodule

// ============================================================================
// svk_burst_centre.sv : centre window, lag correlations, block sums, energy
// ============================================================================

module svk_burst_centre
  import svk_pkg::*;
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
(
    input  logic                                         clk,
    input  logic                      [       LATENCY:0] stage_valid,
    input  svk_carrier_t                                 carrier_e0,
    input  logic                                         on_time_e0,
    input  logic                      [   SLOT_BITS-1:0] newest_slot_e0,
    input  svk_burst_corr_t           [             2:0] group_e0,
    output logic                                         window_read_enable,
    output svk_burst_window_address_t                    window_read_address,
    input  svk_burst_window_t                            window_read_data,
    output svk_burst_corr_t                              lag8_e8,
    output svk_burst_corr_t                              lag32_e8,
    output svk_burst_block_t          [      BLOCKS-1:0] blocks_e8,
    output logic                      [ENERGY_WIDTH-1:0] energy_e8,
    output svk_burst_corr_t           [             2:0] group_e8
);

  localparam int unsigned LAG_SUM_WIDTH = CORR_WIDTH;
  localparam int unsigned RAW_WIDTH = 2 * VALUE_WIDTH + 1;
  localparam int unsigned SQUARE_WIDTH = 2 * VALUE_WIDTH;
  localparam int unsigned PRODUCT_SHIFT = 10;
  localparam int unsigned TERM_WIDTH = PRODUCT_WIDTH + 1;

  typedef logic signed [PRODUCT_WIDTH-1:0] rail_t;
  typedef logic signed [RAW_WIDTH-1:0] raw_t;
  typedef logic signed [LAG_SUM_WIDTH-1:0] lag_sum_t;

  typedef logic signed [TERM_WIDTH-1:0] term_rail_t;

  typedef struct packed {
    term_rail_t i;
    term_rail_t q;
  } term_t;

  // --------------------------------------------------------------------------
  // Pair n = 22 p + j of phase p and multiplier j; lag 8 for n < 56
  // --------------------------------------------------------------------------
  function automatic int unsigned pair_lag(input int unsigned phase, input int unsigned slot);
    return (MULTIPLIERS * phase + slot < LAG8_PAIRS) ? 8 : 32;
  endfunction

  function automatic int unsigned pair_newer(input int unsigned phase, input int unsigned slot);
    int unsigned n;
    n = MULTIPLIERS * phase + slot;
    return (n < LAG8_PAIRS) ? n + 8 : n - LAG8_PAIRS + 32;
  endfunction

  function automatic logic pair_negative(input int unsigned phase, input int unsigned slot);
    int unsigned newer;
    newer = pair_newer(phase, slot);
    return BURST_SIGN_NEGATIVE[newer] ^ BURST_SIGN_NEGATIVE[newer-pair_lag(phase, slot)];
  endfunction

  function automatic rail_t sat13(input raw_t value);
    raw_t scaled;
    scaled = value >>> PRODUCT_SHIFT;
    if (scaled > raw_t'(4095)) begin
      return rail_t'(4095);
    end
    if (scaled < -raw_t'(4096)) begin
      return rail_t'(-4096);
    end
    return rail_t'(scaled);
  endfunction

  function automatic svk_burst_window_t rotate(input svk_burst_window_t slots,
                                               input logic [SLOT_BITS-1:0] amount);
    svk_burst_window_t result;
    svk_burst_window_t moved;
    result = slots;
    for (int level = 0; level < SLOT_BITS; level++) begin
      for (int k = 0; k < WINDOW_VALUES; k++) begin
        moved[k] = result[(k+(1<<level))%WINDOW_VALUES];
      end
      if (amount[level]) begin
        result = moved;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // E0 to E2: detection, X read, rotation to x_c(0) .. x_c(63)
  // ==========================================================================
  typedef struct packed {
    svk_carrier_t          carrier;
    logic                  on_time;
    logic [SLOT_BITS-1:0]  newest_slot;
    svk_burst_corr_t [2:0] group;
  } entry_t;

  entry_t                  detection_e1;
  svk_burst_corr_t   [2:0] group_e5;
  svk_burst_window_t       window_e3;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      detection_e1.carrier     <= carrier_e0;
      detection_e1.on_time     <= on_time_e0;
      detection_e1.newest_slot <= newest_slot_e0;
      detection_e1.group       <= group_e0;
    end
    if (stage_valid[E_ROTATE]) begin
      window_e3 <= rotate(window_read_data, detection_e1.newest_slot + 1'b1);
    end
    if (stage_valid[E_TREE]) begin
      group_e5 <= detection_e1.group;
    end
    if (stage_valid[E_CENTRE-1]) begin
      group_e8 <= group_e5;
    end
  end

  assign window_read_enable          = stage_valid[E_READ];
  assign window_read_address.carrier = detection_e1.carrier;
  assign window_read_address.on_time = detection_e1.on_time;

  // ==========================================================================
  // E3 to E6: 22 signed lag products and 16 squares a clock
  // ==========================================================================
  svk_burst_value_t [MULTIPLIERS-1:0]                 newer_e3;
  svk_burst_value_t [MULTIPLIERS-1:0]                 older_e3;
  logic             [MULTIPLIERS-1:0]                 negative_e3;
  logic             [MULTIPLIERS-1:0]                 lag8_e3;
  svk_burst_value_t [    SQUARES-1:0]                 square_value_e3;
  rail_t            [MULTIPLIERS-1:0]                 real_e3;
  rail_t            [MULTIPLIERS-1:0]                 imag_e3;
  term_t            [MULTIPLIERS-1:0]                 term_e4;
  logic             [MULTIPLIERS-1:0]                 lag8_e4;
  logic             [    SQUARES-1:0][SQUARE_WIDTH:0] square_e4;
  logic                                               product_phase_e3;

  assign product_phase_e3 = |stage_valid[E_PRODUCT+PHASES-1:E_PRODUCT];

  always_comb begin
    newer_e3        = '0;
    older_e3        = '0;
    negative_e3     = '0;
    lag8_e3         = '0;
    square_value_e3 = '0;
    for (int p = 0; p < PHASES; p++) begin
      if (stage_valid[E_PRODUCT+p]) begin
        for (int j = 0; j < MULTIPLIERS; j++) begin
          newer_e3[j]    = window_e3[pair_newer(p, j)];
          older_e3[j]    = window_e3[pair_newer(p, j)-pair_lag(p, j)];
          negative_e3[j] = pair_negative(p, j);
          lag8_e3[j]     = pair_lag(p, j) == 8;
        end
        for (int v = 0; v < SQUARES; v++) begin
          square_value_e3[v] = window_e3[SQUARES*p+v];
        end
      end
    end
    for (int j = 0; j < MULTIPLIERS; j++) begin
      real_e3[j] = sat13(raw_t'(newer_e3[j].i) * raw_t'(older_e3[j].i)
                       + raw_t'(newer_e3[j].q) * raw_t'(older_e3[j].q));
      imag_e3[j] = sat13(raw_t'(newer_e3[j].q) * raw_t'(older_e3[j].i)
                       - raw_t'(newer_e3[j].i) * raw_t'(older_e3[j].q));
    end
  end

  // The sign of s(k) s(k - L) is applied here, so that the sums of the next
  // clock are plain adder trees.
  always_ff @(posedge clk) begin
    if (product_phase_e3) begin
      for (int j = 0; j < MULTIPLIERS; j++) begin
        term_e4[j].i <= negative_e3[j] ? -TERM_WIDTH'(real_e3[j]) : TERM_WIDTH'(real_e3[j]);
        term_e4[j].q <= negative_e3[j] ? -TERM_WIDTH'(imag_e3[j]) : TERM_WIDTH'(imag_e3[j]);
      end
      lag8_e4 <= lag8_e3;
      for (int v = 0; v < SQUARES; v++) begin
        square_e4[v] <= (SQUARE_WIDTH + 1)'(raw_t'(square_value_e3[v].i) * raw_t'(square_value_e3[v].i)
                                          + raw_t'(square_value_e3[v].q) * raw_t'(square_value_e3[v].q));
      end
    end
  end

  // ==========================================================================
  // E4 to E7: sums of each phase into C_8, C_32 and E
  // ==========================================================================
  lag_sum_t                           lag8_sum_e4;
  lag_sum_t                           lag8_sum_q_e4;
  lag_sum_t                           lag32_sum_e4;
  lag_sum_t                           lag32_sum_q_e4;
  logic            [ENERGY_WIDTH-1:0] energy_sum_e4;
  svk_burst_corr_t                    lag8_total;
  svk_burst_corr_t                    lag32_total;
  logic            [ENERGY_WIDTH-1:0] energy_total;
  logic                               first_phase_e4;
  logic                               tree_phase_e4;

  assign first_phase_e4 = stage_valid[E_TREE];
  assign tree_phase_e4  = |stage_valid[E_TREE+PHASES-1:E_TREE];

  always_comb begin
    lag8_sum_e4    = '0;
    lag8_sum_q_e4  = '0;
    lag32_sum_e4   = '0;
    lag32_sum_q_e4 = '0;
    energy_sum_e4  = '0;
    for (int j = 0; j < MULTIPLIERS; j++) begin
      lag8_sum_e4    = lag8_sum_e4 + (lag8_e4[j] ? lag_sum_t'(term_e4[j].i) : lag_sum_t'(0));
      lag8_sum_q_e4  = lag8_sum_q_e4 + (lag8_e4[j] ? lag_sum_t'(term_e4[j].q) : lag_sum_t'(0));
      lag32_sum_e4   = lag32_sum_e4 + (lag8_e4[j] ? lag_sum_t'(0) : lag_sum_t'(term_e4[j].i));
      lag32_sum_q_e4 = lag32_sum_q_e4 + (lag8_e4[j] ? lag_sum_t'(0) : lag_sum_t'(term_e4[j].q));
    end
    for (int v = 0; v < SQUARES; v++) begin
      energy_sum_e4 = energy_sum_e4 + ENERGY_WIDTH'(square_e4[v]);
    end
  end

  assign lag8_total.i  = first_phase_e4 ? lag8_sum_e4 : lag8_sum_e4 + lag8_e8.i;
  assign lag8_total.q  = first_phase_e4 ? lag8_sum_q_e4 : lag8_sum_q_e4 + lag8_e8.q;
  assign lag32_total.i = first_phase_e4 ? lag32_sum_e4 : lag32_sum_e4 + lag32_e8.i;
  assign lag32_total.q = first_phase_e4 ? lag32_sum_q_e4 : lag32_sum_q_e4 + lag32_e8.q;
  assign energy_total  = first_phase_e4 ? energy_sum_e4 : energy_sum_e4 + energy_e8;

  // The sums accumulate in the output registers. They are final in E8 only,
  // because the next detection may start its sums in that clock, so every
  // reader takes them in E8.
  always_ff @(posedge clk) begin
    if (tree_phase_e4) begin
      lag8_e8   <= lag8_total;
      lag32_e8  <= lag32_total;
      energy_e8 <= energy_total;
    end
  end

  // ==========================================================================
  // E3: block sums of the last 16 unique-word symbols
  // ==========================================================================
  svk_burst_block_t [BLOCKS-1:0] blocks_e3;
  svk_burst_block_t [BLOCKS-1:0] blocks_e4;

  always_comb begin
    blocks_e3 = '0;
    for (int m = 0; m < BLOCKS; m++) begin
      for (int k = 60 - 4 * m; k < 64 - 4 * m; k++) begin
        if (BURST_SIGN_NEGATIVE[k]) begin
          blocks_e3[m].i = blocks_e3[m].i - BLOCK_WIDTH'(window_e3[k].i);
          blocks_e3[m].q = blocks_e3[m].q - BLOCK_WIDTH'(window_e3[k].q);
        end else begin
          blocks_e3[m].i = blocks_e3[m].i + BLOCK_WIDTH'(window_e3[k].i);
          blocks_e3[m].q = blocks_e3[m].q + BLOCK_WIDTH'(window_e3[k].q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[E_PRODUCT]) begin
      blocks_e4 <= blocks_e3;
    end
    if (stage_valid[E_CENTRE-1]) begin
      blocks_e8 <= blocks_e4;
    end
  end

endmodule

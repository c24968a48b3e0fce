// ============================================================================
// svk_burst_correlator.sv : unique word correlator and local maximum
// ============================================================================

module svk_burst_correlator
  import svk_pkg::*;
  import svk_burst_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned WINDOWS      = 2 * NUM_CARRIERS,
    localparam int unsigned ADDRESS_BITS = $clog2(WINDOWS),
    localparam int unsigned Z_WORD_WIDTH = POWER_WIDTH + WINDOW_PRODUCTS * 2 * PRODUCT_WIDTH,
    localparam int unsigned X_WORD_WIDTH = $bits(svk_burst_window_t),
    localparam int unsigned HELD_STAGES  = 7
) (
    input logic clk,
    input logic rst_n,

    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] window_clear,
    input logic                [NUM_CARRIERS-1:0] carrier_armed,
    input logic                [     WINDOWS-1:0] z_word_valid,

    input logic                   timing_burst_valid,
    input svk_burst_interp_item_t timing_burst_item,

    output logic                    z_read_enable,
    output logic [ADDRESS_BITS-1:0] z_read_address,
    input  logic [Z_WORD_WIDTH-1:0] z_read_data,
    output logic                    z_write_enable,
    output logic [ADDRESS_BITS-1:0] z_write_address,
    output logic [Z_WORD_WIDTH-1:0] z_write_data,

    output logic                                                x_write_enable,
    output logic              [ADDRESS_BITS-1:0]                x_write_address,
    output svk_burst_window_t                                   x_write_data,
    output logic              [X_WORD_WIDTH-1:0]                x_write_mask,
    output logic              [     WINDOWS-1:0]                x_window_full,
    output logic              [     WINDOWS-1:0][SLOT_BITS-1:0] x_slot_next,

    output logic                 correlator_queue_valid,
    output svk_burst_detection_t correlator_queue_detection,

    output logic     [HELD_STAGES-1:0] held_valid,
    output svk_tag_t [HELD_STAGES-1:0] held_tag
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned RAW_WIDTH = 2 * VALUE_WIDTH + 1;
  localparam int unsigned SQUARE_WIDTH = 2 * PRODUCT_WIDTH;
  localparam int unsigned THRESHOLD_WIDTH = 16;
  localparam int unsigned SCALED_WIDTH = PAIR_POWER_WIDTH + THRESHOLD_WIDTH;
  localparam int unsigned COMPARE_WIDTH = SCALED_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = 2 * CORR_WIDTH - 1;
  localparam int unsigned TREE_INPUTS = 32;
  localparam logic signed [PRODUCT_WIDTH-1:0] PRODUCT_MAX = (1 <<< (PRODUCT_WIDTH - 1)) - 1;
  localparam logic signed [PRODUCT_WIDTH-1:0] PRODUCT_MIN = -(1 <<< (PRODUCT_WIDTH - 1));

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [ADDRESS_BITS-1:0] address_t;

  typedef struct packed {
    logic signed [PRODUCT_WIDTH-1:0] i;
    logic signed [PRODUCT_WIDTH-1:0] q;
  } product_t;

  typedef product_t [WINDOW_PRODUCTS-1:0] products_t;

  // products[k - 1] holds z(k), so products[0] is the oldest
  typedef struct packed {
    logic [POWER_WIDTH-1:0] power;
    products_t              products;
  } z_word_t;

  typedef struct packed {
    svk_tag_t                    tag;
    logic                        on_time;
    logic [BURST_COUNT_BITS-1:0] count;
    svk_burst_value_t            value;
  } item_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic address_t window_address(input index_t index, input logic on_time);
    return address_t'({index, on_time});
  endfunction

  function automatic logic signed [PRODUCT_WIDTH-1:0] saturate(
      input logic signed [RAW_WIDTH-1:0] value);
    logic signed [RAW_WIDTH-11:0] scaled;
    scaled = (RAW_WIDTH - 10)'(value >>> 10);
    if (scaled > (RAW_WIDTH - 10)'(PRODUCT_MAX)) return PRODUCT_MAX;
    if (scaled < (RAW_WIDTH - 10)'(PRODUCT_MIN)) return PRODUCT_MIN;
    return PRODUCT_WIDTH'(scaled);
  endfunction

  function automatic logic [SQUARE_WIDTH-1:0] product_power(input product_t value);
    logic signed [SQUARE_WIDTH-1:0] wide_i;
    logic signed [SQUARE_WIDTH-1:0] wide_q;
    wide_i = SQUARE_WIDTH'(value.i);
    wide_q = SQUARE_WIDTH'(value.q);
    return SQUARE_WIDTH'(wide_i * wide_i) + SQUARE_WIDTH'(wide_q * wide_q);
  endfunction

  function automatic logic [MAGNITUDE_WIDTH-1:0] magnitude(input svk_burst_corr_t value);
    logic signed [MAGNITUDE_WIDTH-1:0] wide_i;
    logic signed [MAGNITUDE_WIDTH-1:0] wide_q;
    wide_i = MAGNITUDE_WIDTH'(value.i);
    wide_q = MAGNITUDE_WIDTH'(value.q);
    return MAGNITUDE_WIDTH'(wide_i * wide_i) + MAGNITUDE_WIDTH'(wide_q * wide_q);
  endfunction

  // d(k) = s(k) s(k - 1), bit k - 1 set where d(k) = -1
  function automatic logic [WINDOW_PRODUCTS-1:0] product_negative();
    logic [WINDOW_PRODUCTS-1:0] result;
    for (int k = 1; k <= WINDOW_PRODUCTS; k++) begin
      result[k-1] = BURST_SIGN_NEGATIVE[k] ^ BURST_SIGN_NEGATIVE[k-1];
    end
    return result;
  endfunction

  localparam logic [WINDOW_PRODUCTS-1:0] PRODUCT_NEGATIVE = product_negative();

  // Product positions of one sign in ascending order, six bits each; the
  // reference has 31 positive and 32 negative signs
  function automatic logic [TREE_INPUTS*SLOT_BITS-1:0] sign_order(input logic negative);
    logic        [TREE_INPUTS*SLOT_BITS-1:0] order;
    int unsigned                             count;
    order = '0;
    count = 0;
    for (int k = 0; k < WINDOW_PRODUCTS; k++) begin
      if (PRODUCT_NEGATIVE[k] == negative) begin
        order[count*SLOT_BITS+:SLOT_BITS] = SLOT_BITS'(k);
        count++;
      end
    end
    return order;
  endfunction

  localparam logic [TREE_INPUTS*SLOT_BITS-1:0] POSITIVE_ORDER = sign_order(1'b0);
  localparam logic [TREE_INPUTS*SLOT_BITS-1:0] NEGATIVE_ORDER = sign_order(1'b1);

  // ==========================================================================
  // B0 issue
  // ==========================================================================
  index_t   index_b0;
  address_t address_b0;
  logic     stale_b0;
  logic     accept_b0;
  item_t    item_b0;

  always_comb begin
    index_b0 = carrier_index(timing_burst_item.tag.carrier);
    address_b0 = window_address(index_b0, timing_burst_item.on_time);
    stale_b0      = !regs_state[index_b0].enable ||
        (regs_state[index_b0].epoch != timing_burst_item.tag.epoch);
    // An item in the clock of its carrier's clear is the first of the new windows
    accept_b0     = timing_burst_valid && !stale_b0 &&
        (carrier_armed[index_b0] || window_clear[index_b0]);

    item_b0.tag = timing_burst_item.tag;
    item_b0.on_time = timing_burst_item.on_time;
    item_b0.count = timing_burst_item.count;
    item_b0.value.i = VALUE_WIDTH'(timing_burst_item.value.i >>> 4);
    item_b0.value.q = VALUE_WIDTH'(timing_burst_item.value.q >>> 4);
  end

  assign z_read_enable  = accept_b0;
  assign z_read_address = address_b0;

  // ==========================================================================
  // Stage valids
  // ==========================================================================
  // A clear of the carrier drops its items in B1 to B7
  logic   [7:1] valid;
  item_t  [7:1] item;
  index_t [7:1] index;
  logic   [7:1] live;

  always_comb begin
    for (int stage = 1; stage <= 7; stage++) begin
      index[stage] = carrier_index(item[stage].tag.carrier);
      live[stage]  = valid[stage] && !window_clear[index[stage]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {live[6:1], accept_b0};
    end
  end

  always_ff @(posedge clk) begin
    if (accept_b0) begin
      item[1] <= item_b0;
    end
    for (int stage = 2; stage <= 7; stage++) begin
      if (live[stage-1]) begin
        item[stage] <= item[stage-1];
      end
    end
  end

  always_comb begin
    for (int stage = 1; stage <= 7; stage++) begin
      held_valid[stage-1] = valid[stage];
      held_tag[stage-1]   = item[stage].tag;
    end
  end

  // ==========================================================================
  // B1 lag-1 product and window shift
  // ==========================================================================
  logic                             z_valid_b1;
  svk_burst_value_t [  WINDOWS-1:0] previous_value;
  address_t                         address_b1;
  svk_burst_value_t                 previous_b1;
  z_word_t                          z_word_b1;
  logic signed      [RAW_WIDTH-1:0] real_b1;
  logic signed      [RAW_WIDTH-1:0] imag_b1;
  product_t                         newest_b1;

  // A word read in the clock of its write-back comes from the RAM bypass, and
  // its valid flop is set only in the next clock
  always_ff @(posedge clk) begin
    if (accept_b0) begin
      z_valid_b1 <= (z_word_valid[address_b0] || (z_write_enable && (z_write_address == address_b0)))
          && !window_clear[index_b0];
    end
  end

  always_comb begin
    address_b1  = window_address(index[1], item[1].on_time);
    previous_b1 = previous_value[address_b1];
    z_word_b1   = z_valid_b1 ? z_word_t'(z_read_data) : '0;
    real_b1     = item[1].value.i * previous_b1.i + item[1].value.q * previous_b1.q;
    imag_b1     = item[1].value.q * previous_b1.i - item[1].value.i * previous_b1.q;
    newest_b1.i = saturate(real_b1);
    newest_b1.q = saturate(imag_b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_value <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (window_clear[carrier]) begin
          previous_value[2*carrier]   <= '0;
          previous_value[2*carrier+1] <= '0;
        end
      end
      if (live[1]) begin
        previous_value[address_b1] <= item[1].value;
      end
    end
  end

  products_t                   products_b2;
  product_t                    leaving_b2;
  logic      [POWER_WIDTH-1:0] power_b2;

  always_ff @(posedge clk) begin
    if (live[1]) begin
      products_b2 <= {newest_b1, z_word_b1.products[WINDOW_PRODUCTS-1:1]};
      leaving_b2  <= z_word_b1.products[0];
      power_b2    <= z_word_b1.power;
    end
  end

  // ==========================================================================
  // B2 power update and write-back
  // ==========================================================================
  logic    [POWER_WIDTH-1:0] power_next_b2;
  z_word_t                   z_write_word;

  always_comb begin
    power_next_b2 = power_b2 + POWER_WIDTH'(product_power(products_b2[WINDOW_PRODUCTS-1])) -
        POWER_WIDTH'(product_power(leaving_b2));
    z_write_word.power = power_next_b2;
    z_write_word.products = products_b2;
  end

  assign z_write_enable  = live[2];
  assign z_write_address = window_address(index[2], item[2].on_time);
  assign z_write_data    = z_write_word;

  // ==========================================================================
  // B2 to B4 lag-1 correlation
  // ==========================================================================
  // Each positive product is paired with a negative one in the first level,
  // so the rest of the tree only adds. Two levels a stage.
  logic signed     [CORR_WIDTH-5:0] level2_b2      [2][16];
  logic signed     [CORR_WIDTH-5:0] level2_b3      [2][16];
  logic signed     [CORR_WIDTH-3:0] level4_b3      [2][ 4];
  logic signed     [CORR_WIDTH-3:0] level4_b4      [2][ 4];
  svk_burst_corr_t                  correlation_b4;

  always_comb begin
    logic signed [CORR_WIDTH-6:0] level1[2][TREE_INPUTS];
    for (int rail = 0; rail < 2; rail++) begin
      for (int node = 0; node < TREE_INPUTS; node++) begin
        logic signed [PRODUCT_WIDTH-1:0] positive;
        logic signed [PRODUCT_WIDTH-1:0] negative;
        product_t                        positive_product;
        product_t                        negative_product;
        positive_product = products_b2[POSITIVE_ORDER[node*SLOT_BITS+:SLOT_BITS]];
        negative_product = products_b2[NEGATIVE_ORDER[node*SLOT_BITS+:SLOT_BITS]];
        positive = (node == TREE_INPUTS - 1) ? '0 :
            (rail == 0) ? positive_product.i : positive_product.q;
        negative = (rail == 0) ? negative_product.i : negative_product.q;
        level1[rail][node] = (CORR_WIDTH - 5)'(positive) - (CORR_WIDTH - 5)'(negative);
      end
      for (int node = 0; node < 16; node++) begin
        level2_b2[rail][node] = (CORR_WIDTH - 4)'(level1[rail][2*node]) +
            (CORR_WIDTH - 4)'(level1[rail][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live[2]) begin
      level2_b3 <= level2_b2;
    end
  end

  always_comb begin
    logic signed [CORR_WIDTH-4:0] level3[2][8];
    for (int rail = 0; rail < 2; rail++) begin
      for (int node = 0; node < 8; node++) begin
        level3[rail][node] = (CORR_WIDTH - 3)'(level2_b3[rail][2*node]) +
            (CORR_WIDTH - 3)'(level2_b3[rail][2*node+1]);
      end
      for (int node = 0; node < 4; node++) begin
        level4_b3[rail][node] = (CORR_WIDTH - 2)'(level3[rail][2*node]) +
            (CORR_WIDTH - 2)'(level3[rail][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live[3]) begin
      level4_b4 <= level4_b3;
    end
  end

  always_comb begin
    logic signed [CORR_WIDTH-2:0] level5[2] [2];
    logic signed [CORR_WIDTH-1:0] level6[2];
    for (int rail = 0; rail < 2; rail++) begin
      for (int node = 0; node < 2; node++) begin
        level5[rail][node] = (CORR_WIDTH - 1)'(level4_b4[rail][2*node]) +
            (CORR_WIDTH - 1)'(level4_b4[rail][2*node+1]);
      end
      level6[rail] = CORR_WIDTH'(level5[rail][0]) + CORR_WIDTH'(level5[rail][1]);
    end
    correlation_b4.i = level6[0];
    correlation_b4.q = level6[1];
  end

  // ==========================================================================
  // B3 and B4 pair product power and threshold
  // ==========================================================================
  logic [    NUM_CARRIERS-1:0][POWER_WIDTH-1:0] last_power;
  logic [     POWER_WIDTH-1:0]                  power_b3;
  logic [PAIR_POWER_WIDTH-1:0]                  pair_power_b3;
  logic [PAIR_POWER_WIDTH-1:0]                  pair_power_b4;
  logic [ THRESHOLD_WIDTH-1:0]                  threshold_b4;
  logic                                         bpsk_b4;
  logic [    SCALED_WIDTH-1:0]                  scaled_b5;
  logic                                         bpsk_b5;

  always_ff @(posedge clk) begin
    if (live[2]) begin
      power_b3 <= power_next_b2;
    end
  end

  assign pair_power_b3 = PAIR_POWER_WIDTH'(power_b3) + PAIR_POWER_WIDTH'(last_power[index[3]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_power <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (window_clear[carrier]) begin
          last_power[carrier] <= '0;
        end
      end
      if (live[3]) begin
        last_power[index[3]] <= power_b3;
      end
    end
  end

  // The threshold is selected a stage ahead of its multiply, because the
  // configuration port arrives late in the clock.
  always_ff @(posedge clk) begin
    if (live[3]) begin
      pair_power_b4 <= pair_power_b3;
      threshold_b4  <= regs_config[index[3]].burst_threshold;
      bpsk_b4       <= regs_config[index[3]].modulation == MOD_BPSK;
    end
    if (live[4]) begin
      scaled_b5 <= SCALED_WIDTH'(threshold_b4) * SCALED_WIDTH'(pair_power_b4);
      bpsk_b5   <= bpsk_b4;
    end
  end

  // ==========================================================================
  // B5 pair sum
  // ==========================================================================
  // C of the last three interpolants, newest first. The history is written in
  // B7, so C(i - 1) of an item is taken from B6 or B7 when the previous item of
  // its carrier is still there. A dropped previous item drops this one too.
  svk_burst_corr_t [   NUM_CARRIERS-1:0][2:0] history;
  svk_burst_corr_t                            correlation_b5;
  svk_burst_corr_t                            last_b5;
  logic signed     [PAIR_CORR_WIDTH-1:0]      pair_i_b5;
  logic signed     [PAIR_CORR_WIDTH-1:0]      pair_q_b5;
  svk_burst_corr_t                            correlation_b6;
  svk_burst_corr_t                            correlation_b7;

  always_ff @(posedge clk) begin
    if (live[4]) begin
      correlation_b5 <= correlation_b4;
    end
  end

  always_comb begin
    if (valid[6] && (index[6] == index[5])) begin
      last_b5 = correlation_b6;
    end else if (valid[7] && (index[7] == index[5])) begin
      last_b5 = correlation_b7;
    end else begin
      last_b5 = history[index[5]][0];
    end
    pair_i_b5 = PAIR_CORR_WIDTH'(correlation_b5.i) + PAIR_CORR_WIDTH'(last_b5.i);
    pair_q_b5 = PAIR_CORR_WIDTH'(correlation_b5.q) + PAIR_CORR_WIDTH'(last_b5.q);
  end

  // ==========================================================================
  // B6 squares
  // ==========================================================================
  svk_burst_corr_t                        last_b6;
  logic signed     [ PAIR_CORR_WIDTH-1:0] pair_i_b6;
  logic signed     [ PAIR_CORR_WIDTH-1:0] pair_q_b6;
  logic            [   COMPARE_WIDTH-1:0] scaled_b6;
  logic            [PAIR_POWER_WIDTH-1:0] pair_power_b5;
  logic            [PAIR_POWER_WIDTH-1:0] pair_power_b6;
  logic            [PEAK_POWER_WIDTH-1:0] peak_b6;
  logic            [ MAGNITUDE_WIDTH-1:0] magnitude_b6;
  logic            [ MAGNITUDE_WIDTH-1:0] last_magnitude_b6;

  always_ff @(posedge clk) begin
    if (live[4]) begin
      pair_power_b5 <= pair_power_b4;
    end
    if (live[5]) begin
      correlation_b6 <= correlation_b5;
      last_b6        <= last_b5;
      pair_i_b6      <= pair_i_b5;
      pair_q_b6      <= pair_q_b5;
      // A BPSK carrier compares with twice the threshold
      scaled_b6      <= bpsk_b5 ? {scaled_b5, 1'b0} : {1'b0, scaled_b5};
      pair_power_b6  <= pair_power_b5;
    end
  end

  always_comb begin
    logic signed [PEAK_POWER_WIDTH-1:0] wide_i;
    logic signed [PEAK_POWER_WIDTH-1:0] wide_q;
    wide_i            = PEAK_POWER_WIDTH'(pair_i_b6);
    wide_q            = PEAK_POWER_WIDTH'(pair_q_b6);
    peak_b6           = PEAK_POWER_WIDTH'(wide_i * wide_i) + PEAK_POWER_WIDTH'(wide_q * wide_q);
    magnitude_b6      = magnitude(correlation_b6);
    last_magnitude_b6 = magnitude(last_b6);
  end

  // ==========================================================================
  // B7 threshold and local maximum
  // ==========================================================================
  logic [PEAK_POWER_WIDTH-1:0] peak_b7;
  logic [PAIR_POWER_WIDTH-1:0] pair_power_b7;
  logic [   COMPARE_WIDTH-1:0] scaled_b7;
  logic                        later_b7;

  always_ff @(posedge clk) begin
    if (live[6]) begin
      correlation_b7 <= correlation_b6;
      peak_b7        <= peak_b6;
      pair_power_b7  <= pair_power_b6;
      scaled_b7      <= scaled_b6;
      later_b7       <= magnitude_b6 >= last_magnitude_b6;
    end
  end

  // Candidate of each carrier: the previous interpolant, if it passed the
  // threshold and rose above its own predecessor
  logic     [NUM_CARRIERS-1:0]                       candidate;
  logic     [NUM_CARRIERS-1:0]                       candidate_later;
  logic     [NUM_CARRIERS-1:0]                       candidate_on_time;
  logic     [NUM_CARRIERS-1:0][BURST_COUNT_BITS-1:0] candidate_count;
  logic     [NUM_CARRIERS-1:0][PEAK_POWER_WIDTH-1:0] candidate_peak;
  logic     [NUM_CARRIERS-1:0][PAIR_POWER_WIDTH-1:0] candidate_pair_power;

  logic                                              active_b7;
  logic                                              pass_b7;
  logic                                              rising_b7;
  logic                                              detect_b7;
  address_t                                          address_b7;

  // The armed flag falls two clocks after a detection, so an item in the
  // clock after it is dropped here
  always_comb begin
    active_b7 = live[7] && carrier_armed[index[7]] &&
        !(correlator_queue_valid &&
          (carrier_index(correlator_queue_detection.tag.carrier) == index[7]));
    pass_b7 = COMPARE_WIDTH'({peak_b7, 8'd0}) >= scaled_b7;
    rising_b7 = peak_b7 > candidate_peak[index[7]];
    detect_b7 = active_b7 && candidate[index[7]] && (candidate_peak[index[7]] >= peak_b7);
    address_b7 = window_address(index[7], item[7].on_time);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history              <= '0;
      candidate            <= '0;
      candidate_later      <= '0;
      candidate_on_time    <= '0;
      candidate_count      <= '0;
      candidate_peak       <= '0;
      candidate_pair_power <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (window_clear[carrier]) begin
          history[carrier]              <= '0;
          candidate[carrier]            <= 1'b0;
          candidate_peak[carrier]       <= '0;
          candidate_pair_power[carrier] <= '0;
        end
      end
      if (active_b7) begin
        history[index[7]]              <= {history[index[7]][1:0], correlation_b7};
        candidate[index[7]]            <= pass_b7 && rising_b7;
        candidate_later[index[7]]      <= later_b7;
        candidate_on_time[index[7]]    <= item[7].on_time;
        candidate_count[index[7]]      <= item[7].count;
        candidate_peak[index[7]]       <= peak_b7;
        candidate_pair_power[index[7]] <= pair_power_b7;
      end
    end
  end

  // ==========================================================================
  // X slot write
  // ==========================================================================
  // The look-ahead interpolant of a detection has the phase of interpolant
  // i - 1, so its slot write is skipped to keep the oldest value of the centre
  // window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_slot_next   <= '0;
      x_window_full <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (window_clear[carrier]) begin
          x_slot_next[2*carrier]     <= '0;
          x_slot_next[2*carrier+1]   <= '0;
          x_window_full[2*carrier]   <= 1'b0;
          x_window_full[2*carrier+1] <= 1'b0;
        end
      end
      if (x_write_enable) begin
        x_slot_next[address_b7] <= x_slot_next[address_b7] + 1'b1;
        if (&x_slot_next[address_b7]) begin
          x_window_full[address_b7] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    x_write_enable  = active_b7 && !detect_b7;
    x_write_address = address_b7;
    x_write_data    = {WINDOW_VALUES{item[7].value}};
    for (int slot = 0; slot < WINDOW_VALUES; slot++) begin
      x_write_mask[slot*$bits(svk_burst_value_t)+:$bits(svk_burst_value_t)] = {
          $bits(svk_burst_value_t) {x_slot_next[address_b7] == SLOT_BITS'(slot)}};
    end
  end

  // ==========================================================================
  // Detection record
  // ==========================================================================
  // The pair is (i - 1, i) of the candidate, and the look-ahead in B7 is
  // i + 1. History entry 0 is C(i), 1 is C(i - 1) and 2 is C(i - 2).
  svk_burst_detection_t detection_b7;

  always_comb begin
    logic                  later;
    logic                  centre_on_time;
    svk_burst_corr_t [2:0] past;
    later                    = candidate_later[index[7]];
    past                     = history[index[7]];
    centre_on_time           = later ? candidate_on_time[index[7]] : !candidate_on_time[index[7]];

    detection_b7.tag         = item[7].tag;
    detection_b7.on_time     = centre_on_time;
    detection_b7.count       = later ? candidate_count[index[7]] : candidate_count[index[7]] - 1'b1;
    detection_b7.newest_slot = x_slot_next[window_address(index[7], centre_on_time)] - 1'b1;
    detection_b7.prior       = later ? past[1] : past[2];
    detection_b7.centre      = later ? past[0] : past[1];
    detection_b7.after       = later ? correlation_b7 : past[0];
    detection_b7.power       = candidate_peak[index[7]];
    detection_b7.pair_power  = candidate_pair_power[index[7]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correlator_queue_valid <= 1'b0;
    end else begin
      correlator_queue_valid <= detect_b7;
    end
  end

  always_ff @(posedge clk) begin
    if (detect_b7) begin
      correlator_queue_detection <= detection_b7;
    end
  end

endmodule

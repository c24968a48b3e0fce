// ============================================================================
// svk_engine_matched_datapath.sv : matched filter and output gain arithmetic
// ============================================================================

module svk_engine_matched_datapath
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SLOTS = MATCHED_SLOTS,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,
    input svk_output_gain_t   [NUM_CARRIERS-1:0] regs_output_gain,

    input logic        issue_valid,
    input logic        issue_norm,
    input svk_tag_t    issue_tag,
    input svk_sample_t issue_sample,

    input logic                               coef_write_valid,
    input svk_carrier_t                       coef_write_carrier,
    input logic         [COEF_INDEX_BITS-1:0] coef_write_slot,
    input logic         [     COEF_WIDTH-1:0] coef_write_data,

    output logic norm_valid,
    output logic norm_over,

    output logic                       retire_valid,
    output svk_tag_t                   retire_tag,
    output logic signed [MF_WIDTH-1:0] retire_i,
    output logic signed [MF_WIDTH-1:0] retire_q
);

  localparam int unsigned PAIRS = SLOTS - 1;
  localparam int unsigned TREE_LEVELS = $clog2(SLOTS);
  localparam int unsigned CENTRE = PAIRS;
  localparam int unsigned WINDOW = 2 * SLOTS - 1;
  localparam int unsigned STORED = WINDOW - 1;
  localparam int unsigned WINDOW_BITS = STORED * SAMPLE_BITS;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_value_t;
  typedef logic signed [PRESUM_WIDTH-1:0] presum_t;
  typedef logic signed [GAIN_PRODUCT_WIDTH-1:0] gain_product_t;
  typedef logic signed [PRESUM_WIDTH+COEF_WIDTH-1:0] tap_product_t;

  typedef struct packed {
    logic     norm;
    svk_tag_t tag;
  } matched_tag_t;

  // Carrier numbers of stream items are below NUM_CARRIERS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CARRIER_INDEX_BITS-1:0] carrier_index(input svk_carrier_t carrier);
    return CARRIER_INDEX_BITS'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Issue register
  // ==========================================================================
  // The arbiter decision is registered here, and each RAM column group gets a
  // copy of its read enable and address. The copies are kept apart in
  // synthesis so each one drives only its own group.
  localparam int unsigned GROUP_SAMPLES = 8;
  localparam int unsigned WINDOW_GROUPS = (STORED + GROUP_SAMPLES - 1) / GROUP_SAMPLES;
  localparam int unsigned COEF_GROUP_SLOTS = 8;
  localparam int unsigned COEF_GROUPS = (SLOTS + COEF_GROUP_SLOTS - 1) / COEF_GROUP_SLOTS;
  localparam int unsigned READ_COPIES = WINDOW_GROUPS + COEF_GROUPS;

  typedef struct packed {
    logic                          enable;
    logic [CARRIER_INDEX_BITS-1:0] address;
  } read_port_t;

  logic                           p0_valid;
  matched_tag_t                   p0_tag;
  svk_sample_t                    p0_sample;
  read_port_t   [READ_COPIES-1:0] p0_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= issue_valid;
    end
  end

  // Loaded every clock to keep the arbiter decision off their enables
  always_ff @(posedge clk) begin
    p0_tag.norm <= issue_norm;
    p0_tag.tag  <= issue_tag;
    p0_sample   <= issue_sample;
  end

  for (genvar copy = 0; copy < READ_COPIES; copy++) begin : g_read_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        p0_read[copy].enable <= 1'b0;
      end else begin
        p0_read[copy].enable <= issue_valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      p0_read[copy].address <= carrier_index(issue_tag.carrier);
    end
  end

  // ==========================================================================
  // Window read
  // ==========================================================================
  logic                            p1_valid;
  matched_tag_t                    p1_tag;
  svk_sample_t                     p1_sample;
  logic                            p1_window_valid;
  logic         [NUM_CARRIERS-1:0] window_valid;
  logic         [NUM_CARRIERS-1:0] window_valid_next;
  logic                            writeback_enable;
  logic                            window_write_enable;
  logic                            issue_forward;

  assign issue_forward = writeback_enable && (p1_tag.tag.carrier == p0_tag.tag.carrier);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid) begin
      p1_tag          <= p0_tag;
      p1_sample       <= p0_sample;
      p1_window_valid <= window_valid[carrier_index(p0_tag.tag.carrier)] | issue_forward;
    end
  end

  // Window valid flops, one per carrier
  always_comb begin
    window_valid_next = window_valid & ~regs_restart;
    if (writeback_enable) begin
      window_valid_next[carrier_index(p1_tag.tag.carrier)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= '0;
    end else begin
      window_valid <= window_valid_next;
    end
  end

  // ==========================================================================
  // Memories
  // ==========================================================================
  logic [WINDOW_BITS-1:0]                 window_read_data;
  logic [WINDOW_BITS-1:0]                 window_write_data;
  logic [      SLOTS-1:0][COEF_WIDTH-1:0] coef_read_data;

  for (genvar group = 0; group < WINDOW_GROUPS; group++) begin : g_window
    localparam int unsigned FIRST = group * GROUP_SAMPLES;
    localparam int unsigned COUNT = (STORED - FIRST < GROUP_SAMPLES) ? STORED - FIRST : GROUP_SAMPLES;
    localparam int unsigned LSB = FIRST * SAMPLE_BITS;
    localparam int unsigned GROUP_BITS = COUNT * SAMPLE_BITS;

    svk_ram_1r1w #(
        .DEPTH (NUM_CARRIERS),
        .WIDTH (GROUP_BITS),
        .BYPASS(1'b1)
    ) u_window_ram (
        .clk          (clk),
        .write_enable (window_write_enable),
        .write_address(carrier_index(p1_tag.tag.carrier)),
        .write_data   (window_write_data[LSB+:GROUP_BITS]),
        .read_enable  (p0_read[group].enable),
        .read_address (p0_read[group].address),
        .read_data    (window_read_data[LSB+:GROUP_BITS])
    );
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_coef
    localparam int unsigned COPY = WINDOW_GROUPS + slot / COEF_GROUP_SLOTS;

    svk_ram_1r1w #(
        .DEPTH (NUM_CARRIERS),
        .WIDTH (COEF_WIDTH),
        .BYPASS(1'b0)
    ) u_coef_ram (
        .clk          (clk),
        .write_enable (coef_write_valid && (coef_write_slot == COEF_INDEX_BITS'(slot))),
        .write_address(carrier_index(coef_write_carrier)),
        .write_data   (coef_write_data),
        .read_enable  (p0_read[COPY].enable),
        .read_address (p0_read[COPY].address),
        .read_data    (coef_read_data[slot])
    );
  end

  // ==========================================================================
  // Window update and pre-add
  // ==========================================================================
  svk_sample_t [STORED-1:0] stored;
  svk_sample_t [WINDOW-1:0] window;
  logic                     p1_current;
  presum_t     [ SLOTS-1:0] presum_i;
  presum_t     [ SLOTS-1:0] presum_q;

  assign p1_current = regs_state[carrier_index(
      p1_tag.tag.carrier
  )].enable && (regs_state[carrier_index(
      p1_tag.tag.carrier
  )].epoch == p1_tag.tag.epoch);
  assign writeback_enable = p1_valid && !p1_tag.norm && p1_current;

  // Every carrier job writes its word back, so the run state input stays off
  // the RAM write enables. A stale job writes only while the word's valid flop
  // is clear, and a word read as invalid is replaced by zeros.
  assign window_write_enable = p1_valid && !p1_tag.norm;

  // An invalid word reads as an all-zero window
  assign stored = p1_window_valid ? window_read_data : '0;
  assign window = {p1_sample, stored};
  assign window_write_data = window[WINDOW-1:1];

  always_comb begin
    for (int unsigned slot = 0; slot < PAIRS; slot++) begin
      if (p1_tag.norm) begin
        presum_i[slot] = coef_read_data[slot][COEF_WIDTH-1] ? presum_t'(-2) : presum_t'(2);
        presum_q[slot] = presum_i[slot];
      end else begin
        presum_i[slot] = presum_t'(window[slot].i) + presum_t'(window[WINDOW-1-slot].i);
        presum_q[slot] = presum_t'(window[slot].q) + presum_t'(window[WINDOW-1-slot].q);
      end
    end
    if (p1_tag.norm) begin
      presum_i[CENTRE] = coef_read_data[CENTRE][COEF_WIDTH-1] ? presum_t'(-1) : presum_t'(1);
      presum_q[CENTRE] = presum_i[CENTRE];
    end else begin
      presum_i[CENTRE] = presum_t'(window[CENTRE].i);
      presum_q[CENTRE] = presum_t'(window[CENTRE].q);
    end
  end

  // ==========================================================================
  // Multiply and sum
  // ==========================================================================
  logic                                         p2_valid;
  matched_tag_t                                 p2_tag;
  presum_t      [    SLOTS-1:0]                 p2_presum_i;
  presum_t      [    SLOTS-1:0]                 p2_presum_q;
  logic         [    SLOTS-1:0][COEF_WIDTH-1:0] p2_coef;

  logic         [TREE_LEVELS:0]                 tag_valid;
  matched_tag_t [TREE_LEVELS:0]                 tag_data;
  tap_product_t [    SLOTS-1:0]                 product_i;
  tap_product_t [    SLOTS-1:0]                 product_q;
  logic         [    SLOTS-1:0][ ACC_WIDTH-1:0] p3_terms_i;
  logic         [    SLOTS-1:0][ ACC_WIDTH-1:0] p3_terms_q;
  logic         [ACC_WIDTH-1:0]                 sum_i;
  logic         [ACC_WIDTH-1:0]                 sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid  <= 1'b0;
      tag_valid <= '0;
    end else begin
      p2_valid  <= p1_valid;
      tag_valid <= {tag_valid[TREE_LEVELS-1:0], p2_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_tag      <= p1_tag;
      p2_presum_i <= presum_i;
      p2_presum_q <= presum_q;
      p2_coef     <= coef_read_data;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tap
    svk_engine_multiplier #(
        .MULTIPLICAND_WIDTH(PRESUM_WIDTH),
        .MULTIPLIER_WIDTH  (COEF_WIDTH)
    ) u_multiplier_i (
        .multiplicand(p2_presum_i[slot]),
        .multiplier  (p2_coef[slot]),
        .product     (product_i[slot])
    );

    svk_engine_multiplier #(
        .MULTIPLICAND_WIDTH(PRESUM_WIDTH),
        .MULTIPLIER_WIDTH  (COEF_WIDTH)
    ) u_multiplier_q (
        .multiplicand(p2_presum_q[slot]),
        .multiplier  (p2_coef[slot]),
        .product     (product_q[slot])
    );
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      tag_data[0] <= p2_tag;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        p3_terms_i[slot] <= ACC_WIDTH'(product_i[slot]);
        p3_terms_q[slot] <= ACC_WIDTH'(product_q[slot]);
      end
    end
  end

  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_tag
    always_ff @(posedge clk) begin
      if (tag_valid[level]) begin
        tag_data[level+1] <= tag_data[level];
      end
    end
  end

  svk_engine_adder_tree #(
      .TERMS(SLOTS),
      .WIDTH(ACC_WIDTH)
  ) u_tree_i (
      .clk         (clk),
      .level_enable(tag_valid[TREE_LEVELS-1:0]),
      .terms       (p3_terms_i),
      .sum         (sum_i)
  );

  svk_engine_adder_tree #(
      .TERMS(SLOTS),
      .WIDTH(ACC_WIDTH)
  ) u_tree_q (
      .clk         (clk),
      .level_enable(tag_valid[TREE_LEVELS-1:0]),
      .terms       (p3_terms_q),
      .sum         (sum_q)
  );

  // ==========================================================================
  // Stage output and norm result
  // ==========================================================================
  logic                                  sum_valid;
  matched_tag_t                          sum_tag;
  logic                                  g1_valid;
  svk_tag_t                              g1_tag;
  sample_value_t                         g1_i;
  sample_value_t                         g1_q;
  svk_output_gain_t                      g1_gain;
  logic                                  g2_valid;
  svk_tag_t                              g2_tag;
  gain_product_t                         g2_product_i;
  gain_product_t                         g2_product_q;
  logic             [EXPONENT_WIDTH-1:0] g2_exponent;

  assign sum_valid  = tag_valid[TREE_LEVELS];
  assign sum_tag    = tag_data[TREE_LEVELS];
  assign norm_valid = sum_valid && sum_tag.norm;
  assign norm_over  = (sum_i >= MATCHED_NORM_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else begin
      g1_valid <= sum_valid && !sum_tag.norm;
      g2_valid <= g1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      g1_tag  <= sum_tag.tag;
      g1_i    <= round_saturate_sample(sum_i);
      g1_q    <= round_saturate_sample(sum_q);
      g1_gain <= regs_output_gain[carrier_index(sum_tag.tag.carrier)];
    end
  end

  // Output gain mantissa
  gain_product_t gain_product_i;
  gain_product_t gain_product_q;

  svk_engine_multiplier #(
      .MULTIPLICAND_WIDTH(SAMPLE_WIDTH),
      .MULTIPLIER_WIDTH  (COEF_WIDTH)
  ) u_gain_i (
      .multiplicand(g1_i),
      .multiplier  (g1_gain.mantissa),
      .product     (gain_product_i)
  );

  svk_engine_multiplier #(
      .MULTIPLICAND_WIDTH(SAMPLE_WIDTH),
      .MULTIPLIER_WIDTH  (COEF_WIDTH)
  ) u_gain_q (
      .multiplicand(g1_q),
      .multiplier  (g1_gain.mantissa),
      .product     (gain_product_q)
  );

  always_ff @(posedge clk) begin
    if (g1_valid) begin
      g2_tag       <= g1_tag;
      g2_product_i <= gain_product_i;
      g2_product_q <= gain_product_q;
      g2_exponent  <= g1_gain.exponent;
    end
  end

  // Scale by 2^exponent, round half up at bit 18, then saturate to MF_WIDTH
  function automatic logic signed [MF_WIDTH-1:0] round_saturate_output(
      input gain_product_t product, input logic [EXPONENT_WIDTH-1:0] exponent);
    localparam int unsigned SCALED_BITS = GAIN_PRODUCT_WIDTH + (1 << EXPONENT_WIDTH);
    localparam int unsigned SHIFTED_BITS = SCALED_BITS - GAIN_SHIFT;
    localparam logic signed [SHIFTED_BITS-1:0] OUTPUT_MAX = SHIFTED_BITS'((1 << (MF_WIDTH - 1)) - 1);
    localparam logic signed [SHIFTED_BITS-1:0] OUTPUT_MIN = -SHIFTED_BITS'(1 << (MF_WIDTH - 1));
    logic signed [ SCALED_BITS-1:0] scaled;
    logic signed [SHIFTED_BITS-1:0] shifted;
    scaled  = SCALED_BITS'(product) <<< exponent;
    shifted = SHIFTED_BITS'((scaled + SCALED_BITS'(1 << (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
    if (shifted > OUTPUT_MAX) begin
      return MF_WIDTH'(OUTPUT_MAX);
    end
    if (shifted < OUTPUT_MIN) begin
      return MF_WIDTH'(OUTPUT_MIN);
    end
    return shifted[MF_WIDTH-1:0];
  endfunction

  assign retire_valid = g2_valid;
  assign retire_tag   = g2_tag;
  assign retire_i     = round_saturate_output(g2_product_i, g2_exponent);
  assign retire_q     = round_saturate_output(g2_product_q, g2_exponent);

endmodule

// ============================================================================
// svk_engine_prefilter_datapath.sv : halfband and compensator arithmetic
// ============================================================================

module svk_engine_prefilter_datapath
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned LANE_CARRIERS = 8,
    localparam int unsigned WORDS = LANE_CARRIERS * PREFILTER_STAGES,
    localparam int unsigned WORD_BITS = $clog2(WORDS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_state_t [LANE_CARRIERS-1:0] regs_state,
    input logic               [LANE_CARRIERS-1:0] regs_restart,

    input logic            issue_valid,
    input svk_engine_job_t issue_job,
    input svk_sample_t     issue_first,
    input svk_sample_t     issue_second,

    input logic                          coef_write_valid,
    input svk_carrier_t                  coef_write_carrier,
    input logic         [STAGE_BITS-1:0] coef_write_stage,
    input logic         [           2:0] coef_write_slot,
    input logic         [COEF_WIDTH-1:0] coef_write_data,

    output logic            retire_valid,
    output svk_engine_job_t retire_job,
    output svk_sample_t     retire_sample,
    output logic            retire_norm_over
);

  localparam int unsigned TERMS = PREFILTER_SLOTS + 1;
  localparam int unsigned TREE_LEVELS = $clog2(TERMS);
  localparam int unsigned CENTRE_SHIFT = COEF_FRACTION - 1;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_value_t;
  typedef logic signed [PRESUM_WIDTH-1:0] presum_t;
  typedef logic signed [PRESUM_WIDTH+COEF_WIDTH-1:0] tap_product_t;
  typedef logic signed [ACC_WIDTH-1:0] acc_t;

  function automatic logic [WORD_BITS-1:0] word_address(input svk_carrier_t carrier,
                                                        input logic [STAGE_BITS-1:0] stage);
    return WORD_BITS'(carrier * PREFILTER_STAGES + 32'(stage));
  endfunction

  // ==========================================================================
  // Issue register
  // ==========================================================================
  // The grant is registered here, and each RAM column group gets a copy of
  // its read enable and address. The copies are kept apart in synthesis so
  // each one drives only its own group.
  localparam int unsigned GROUP_SAMPLES = 5;
  localparam int unsigned WINDOW_GROUPS = (PREFILTER_STORED + GROUP_SAMPLES - 1) / GROUP_SAMPLES;
  localparam int unsigned COEF_GROUP_SLOTS = 4;
  localparam int unsigned COEF_GROUPS = (PREFILTER_SLOTS + COEF_GROUP_SLOTS - 1) / COEF_GROUP_SLOTS;
  localparam int unsigned READ_COPIES = WINDOW_GROUPS + COEF_GROUPS;

  typedef struct packed {
    logic                 enable;
    logic [WORD_BITS-1:0] address;
  } read_port_t;

  logic                              p0_valid;
  svk_engine_job_t                   p0_job;
  svk_sample_t                       p0_first;
  svk_sample_t                       p0_second;
  logic            [  WORD_BITS-1:0] p0_address;
  read_port_t      [READ_COPIES-1:0] p0_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= issue_valid;
    end
  end

  // Loaded every clock to keep the grant off their enables
  always_ff @(posedge clk) begin
    p0_job     <= issue_job;
    p0_first   <= issue_first;
    p0_second  <= issue_second;
    p0_address <= word_address(issue_job.carrier, issue_job.stage);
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
      p0_read[copy].address <= word_address(issue_job.carrier, issue_job.stage);
    end
  end

  // ==========================================================================
  // Window read
  // ==========================================================================
  logic                            p1_valid;
  svk_engine_job_t                 p1_job;
  svk_sample_t                     p1_first;
  svk_sample_t                     p1_second;
  logic                            p1_window_valid;
  logic            [    WORDS-1:0] window_valid;
  logic            [    WORDS-1:0] window_valid_next;
  logic                            writeback_enable;
  logic            [WORD_BITS-1:0] p1_address;
  logic                            issue_forward;

  assign p1_address = word_address(p1_job.carrier, p1_job.stage);

  // A job that follows one of the same word sees the word valid as soon as
  // the earlier job writes it back, matching the RAM bypass.
  assign issue_forward = writeback_enable && (p1_address == p0_address);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid) begin
      p1_job          <= p0_job;
      p1_first        <= p0_first;
      p1_second       <= p0_second;
      p1_window_valid <= window_valid[p0_address] | issue_forward;
    end
  end

  // Window valid flops, one per carrier and stage
  always_comb begin
    window_valid_next = window_valid;
    for (int unsigned carrier = 0; carrier < LANE_CARRIERS; carrier++) begin
      if (regs_restart[carrier]) begin
        for (int unsigned stage = 0; stage < PREFILTER_STAGES; stage++) begin
          window_valid_next[carrier*PREFILTER_STAGES+stage] = 1'b0;
        end
      end
    end
    if (writeback_enable) begin
      window_valid_next[p1_address] = 1'b1;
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
  logic [ PREFILTER_BITS-1:0]                 window_read_data;
  logic [ PREFILTER_BITS-1:0]                 window_write_data;
  logic [PREFILTER_SLOTS-1:0][COEF_WIDTH-1:0] coef_read_data;
  logic [      WORD_BITS-1:0]                 coef_write_address;

  for (genvar group = 0; group < WINDOW_GROUPS; group++) begin : g_window
    localparam int unsigned FIRST = group * GROUP_SAMPLES;
    localparam int unsigned COUNT = (PREFILTER_STORED - FIRST < GROUP_SAMPLES) ?
        PREFILTER_STORED - FIRST : GROUP_SAMPLES;
    localparam int unsigned LSB = FIRST * SAMPLE_BITS;
    localparam int unsigned GROUP_BITS = COUNT * SAMPLE_BITS;

    svk_ram_1r1w #(
        .DEPTH (WORDS),
        .WIDTH (GROUP_BITS),
        .BYPASS(1'b1)
    ) u_window_ram (
        .clk          (clk),
        .write_enable (writeback_enable),
        .write_address(p1_address),
        .write_data   (window_write_data[LSB+:GROUP_BITS]),
        .read_enable  (p0_read[group].enable),
        .read_address (p0_read[group].address),
        .read_data    (window_read_data[LSB+:GROUP_BITS])
    );
  end

  assign coef_write_address = word_address(coef_write_carrier, coef_write_stage);

  for (genvar slot = 0; slot < PREFILTER_SLOTS; slot++) begin : g_coef
    localparam int unsigned COPY = WINDOW_GROUPS + slot / COEF_GROUP_SLOTS;

    svk_ram_1r1w #(
        .DEPTH (WORDS),
        .WIDTH (COEF_WIDTH),
        .BYPASS(1'b0)
    ) u_coef_ram (
        .clk          (clk),
        .write_enable (coef_write_valid && (coef_write_slot == 3'(slot))),
        .write_address(coef_write_address),
        .write_data   (coef_write_data),
        .read_enable  (p0_read[COPY].enable),
        .read_address (p0_read[COPY].address),
        .read_data    (coef_read_data[slot])
    );
  end

  // ==========================================================================
  // Window update and pre-add
  // ==========================================================================
  svk_sample_t   [PREFILTER_STORED-1:0] stored;
  svk_sample_t   [PREFILTER_WINDOW-1:0] window;
  logic                                 p1_halfband;
  logic                                 p1_current;
  presum_t       [ PREFILTER_SLOTS-1:0] presum_i;
  presum_t       [ PREFILTER_SLOTS-1:0] presum_q;
  sample_value_t                        centre_i;
  sample_value_t                        centre_q;

  assign p1_halfband = (p1_job.stage != STAGE_COMPENSATOR);
  assign p1_current  = regs_state[p1_job.carrier].enable &&
                       (regs_state[p1_job.carrier].epoch == p1_job.epoch);
  assign writeback_enable = p1_valid && !p1_job.norm && p1_current;

  // An invalid word reads as an all-zero window
  assign stored = p1_window_valid ? window_read_data : '0;

  // Oldest sample at index 0. A halfband shifts in two samples, the
  // compensator one, and both write back the newest 25.
  always_comb begin
    if (p1_halfband) begin
      window[PREFILTER_STORED-1:0] = stored;
      window[PREFILTER_WINDOW-2]   = p1_first;
    end else begin
      window[0]                  = '0;
      window[PREFILTER_STORED:1] = stored;
    end
    window[PREFILTER_WINDOW-1] = p1_second;
  end

  assign window_write_data = window[PREFILTER_WINDOW-1:2];

  // Norm jobs replace each pair by twice the sign of its coefficient
  function automatic presum_t sign_presum(input logic [COEF_WIDTH-1:0] coef, input logic paired);
    presum_t magnitude;
    magnitude = paired ? presum_t'(2) : presum_t'(1);
    return coef[COEF_WIDTH-1] ? -magnitude : magnitude;
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < PREFILTER_SLOTS; slot++) begin
      if (p1_job.norm) begin
        presum_i[slot] =
            sign_presum(coef_read_data[slot], p1_halfband || (slot != PREFILTER_SLOTS - 1));
        presum_q[slot] = presum_i[slot];
      end else if (p1_halfband) begin
        presum_i[slot] = presum_t'(window[2*slot].i) + presum_t'(window[PREFILTER_WINDOW-1-2*slot].i);
        presum_q[slot] = presum_t'(window[2*slot].q) + presum_t'(window[PREFILTER_WINDOW-1-2*slot].q);
      end else if (slot == PREFILTER_SLOTS - 1) begin
        presum_i[slot] = presum_t'(window[COMPENSATOR_FIRST+slot].i);
        presum_q[slot] = presum_t'(window[COMPENSATOR_FIRST+slot].q);
      end else begin
        presum_i[slot] = presum_t'(window[COMPENSATOR_FIRST+slot].i) +
                         presum_t'(window[PREFILTER_WINDOW-1-slot].i);
        presum_q[slot] = presum_t'(window[COMPENSATOR_FIRST+slot].q) +
                         presum_t'(window[PREFILTER_WINDOW-1-slot].q);
      end
    end

    if (!p1_halfband) begin
      centre_i = '0;
      centre_q = '0;
    end else if (p1_job.norm) begin
      centre_i = sample_value_t'(1);
      centre_q = sample_value_t'(1);
    end else begin
      centre_i = window[HALFBAND_CENTRE].i;
      centre_q = window[HALFBAND_CENTRE].q;
    end
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  logic                                                  p2_valid;
  svk_engine_job_t                                       p2_job;
  presum_t         [PREFILTER_SLOTS-1:0]                 p2_presum_i;
  presum_t         [PREFILTER_SLOTS-1:0]                 p2_presum_q;
  sample_value_t                                         p2_centre_i;
  sample_value_t                                         p2_centre_q;
  logic            [PREFILTER_SLOTS-1:0][COEF_WIDTH-1:0] p2_coef;

  logic            [      TREE_LEVELS:0]                 tag_valid;
  svk_engine_job_t [      TREE_LEVELS:0]                 tag_job;
  logic            [          TERMS-1:0][ ACC_WIDTH-1:0] p3_terms_i;
  logic            [          TERMS-1:0][ ACC_WIDTH-1:0] p3_terms_q;
  logic            [      ACC_WIDTH-1:0]                 sum_i;
  logic            [      ACC_WIDTH-1:0]                 sum_q;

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
      p2_job      <= p1_job;
      p2_presum_i <= presum_i;
      p2_presum_q <= presum_q;
      p2_centre_i <= centre_i;
      p2_centre_q <= centre_q;
      p2_coef     <= coef_read_data;
    end
  end

  // Multiply
  tap_product_t [PREFILTER_SLOTS-1:0] product_i;
  tap_product_t [PREFILTER_SLOTS-1:0] product_q;

  for (genvar slot = 0; slot < PREFILTER_SLOTS; slot++) begin : g_tap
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
      tag_job[0] <= p2_job;
      for (int unsigned slot = 0; slot < PREFILTER_SLOTS; slot++) begin
        p3_terms_i[slot] <= ACC_WIDTH'(product_i[slot]);
        p3_terms_q[slot] <= ACC_WIDTH'(product_q[slot]);
      end
      p3_terms_i[TERMS-1] <= ACC_WIDTH'(acc_t'(p2_centre_i) <<< CENTRE_SHIFT);
      p3_terms_q[TERMS-1] <= ACC_WIDTH'(acc_t'(p2_centre_q) <<< CENTRE_SHIFT);
    end
  end

  // Tag alongside the tree
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_tag
    always_ff @(posedge clk) begin
      if (tag_valid[level]) begin
        tag_job[level+1] <= tag_job[level];
      end
    end
  end

  // Adder trees
  svk_engine_adder_tree #(
      .TERMS(TERMS),
      .WIDTH(ACC_WIDTH)
  ) u_tree_i (
      .clk         (clk),
      .level_enable(tag_valid[TREE_LEVELS-1:0]),
      .terms       (p3_terms_i),
      .sum         (sum_i)
  );

  svk_engine_adder_tree #(
      .TERMS(TERMS),
      .WIDTH(ACC_WIDTH)
  ) u_tree_q (
      .clk         (clk),
      .level_enable(tag_valid[TREE_LEVELS-1:0]),
      .terms       (p3_terms_q),
      .sum         (sum_q)
  );

  // ==========================================================================
  // Retire
  // ==========================================================================
  logic [ACC_WIDTH-1:0] norm_limit;

  assign norm_limit = (tag_job[TREE_LEVELS].stage == STAGE_COMPENSATOR) ?
                      COMPENSATOR_NORM_LIMIT : HALFBAND_NORM_LIMIT;

  assign retire_valid = tag_valid[TREE_LEVELS];
  assign retire_job = tag_job[TREE_LEVELS];
  assign retire_sample.i = round_saturate_sample(sum_i);
  assign retire_sample.q = round_saturate_sample(sum_q);
  assign retire_norm_over = (sum_i >= norm_limit);

endmodule

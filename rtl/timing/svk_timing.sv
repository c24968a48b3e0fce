// ============================================================================
// svk_timing.sv : Gardner timing recovery with Farrow interpolation
// ============================================================================

module svk_timing
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  svk_carrier_config_t    [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t     [NUM_CARRIERS-1:0] regs_state,
    input  logic                   [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                      engine_timing_valid,
    output logic                                      engine_timing_ready,
    input  svk_mf_item_t                              engine_timing_item,
    input  logic                   [NUM_CARRIERS-1:0] carrier_timing_lock,
    input  logic                                      carrier_timing_error_valid,
    input  svk_timing_error_item_t                    carrier_timing_error_item,
    output logic                                      timing_carrier_valid,
    input  logic                                      timing_carrier_ready,
    output svk_interp_item_t                          timing_carrier_item,
    output logic                   [NUM_CARRIERS-1:0] timing_regs_idle
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned LOOP_DELAY = 7;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_BITS = 3;
  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned OUTPUT_BITS = 3;
  localparam int unsigned LEVEL_BITS = 4;
  localparam int unsigned STEP_BITS = TIMING_STEP_WIDTH;
  localparam int unsigned INTEGRATOR_BITS = 32;
  localparam int unsigned FARROW_LANES = 2;
  localparam int unsigned HISTORY_BITS = 3 * $bits(svk_symbol_t);
  localparam int unsigned GARDNER_BITS = 2 * $bits(svk_symbol_t);
  localparam int unsigned PI_PATHS = 2;
  localparam int unsigned PATH_INTERNAL = 0;
  localparam int unsigned PATH_EXTERNAL = 1;
  localparam logic [STEP_BITS:0] STEP_ONE = (STEP_BITS + 1)'(1 << (STEP_BITS - 1));

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;
  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic [QUEUE_BITS-1:0] slot_t;
  typedef logic signed [INTEGRATOR_BITS-1:0] integrator_t;
  typedef logic signed [TIMING_ERR_WIDTH-1:0] error_t;

  typedef struct packed {
    svk_symbol_t pending_mid;
    svk_symbol_t previous_on_time;
  } gardner_history_t;

  // Per-sample control carried down the pipeline
  typedef struct packed {
    logic       valid;
    svk_tag_t   tag;
    logic [1:0] strobes;
    logic       first_on_time;
    logic       emits;
  } control_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // An item is stale once its carrier has restarted or stopped
  function automatic logic is_stale(input svk_tag_t tag,
                                    input svk_carrier_state_t [NUM_CARRIERS-1:0] state);
    return !state[carrier_index(tag.carrier)].enable ||
        (state[carrier_index(tag.carrier)].epoch != tag.epoch);
  endfunction

  function automatic logic signed [TIMING_ERR_WIDTH-1:0] saturate_error(
      input logic signed [34:0] value);
    if (value > 35'sd32767) begin
      return 16'sh7fff;
    end
    if (value < -35'sd32768) begin
      return 16'sh8000;
    end
    return value[TIMING_ERR_WIDTH-1:0];
  endfunction

  // ==========================================================================
  // Per-carrier controller state
  // ==========================================================================
  step_t       [NUM_CARRIERS-1:0]                  eta_q;
  step_t       [NUM_CARRIERS-1:0]                  step_q;
  logic        [NUM_CARRIERS-1:0]                  step_valid_q;
  logic        [NUM_CARRIERS-1:0]                  on_time_next_q;
  slot_t       [NUM_CARRIERS-1:0]                  sample_index_q;
  logic        [NUM_CARRIERS-1:0]                  window_valid_q;
  logic        [NUM_CARRIERS-1:0]                  history_valid_q;
  integrator_t [NUM_CARRIERS-1:0]                  integrator_q;

  // Step queue: one entry per on-time strobe, applied LOOP_DELAY samples later
  slot_t       [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_target_q;
  step_t       [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_step_q;
  logic        [NUM_CARRIERS-1:0][QUEUE_DEPTH-1:0] queue_ready_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_head_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_fill_q;
  slot_t       [NUM_CARRIERS-1:0]                  queue_tail_q;
  logic        [NUM_CARRIERS-1:0][   QUEUE_BITS:0] queue_count_q;

  // ==========================================================================
  // T0: issue and controller recursion
  // ==========================================================================
  index_t                                          carrier_t0;
  step_t                                           step_nominal_t0;
  logic                                            stale_t0;
  logic                                            queue_hit_t0;
  logic                                            queue_wait_t0;
  step_t                                           step_t0;
  logic signed [     STEP_BITS:0]                  difference_t0;
  logic        [             1:0]                  strobes_t0;
  step_t                                           eta_next_t0;
  logic                                            emits_t0;
  logic                                            credit_ok_t0;
  logic                                            issue_t0;
  logic        [  LEVEL_BITS-1:0]                  output_level;
  logic        [  LEVEL_BITS-1:0]                  inflight_items;

  assign carrier_t0 = carrier_index(engine_timing_item.tag.carrier);
  assign step_nominal_t0 = regs_config[carrier_t0].timing_step;
  assign stale_t0 = is_stale(engine_timing_item.tag, regs_state);

  assign queue_hit_t0  = (queue_count_q[carrier_t0] != '0) &&
                         (queue_target_q[carrier_t0][queue_head_q[carrier_t0]] == sample_index_q[carrier_t0]);
  assign queue_wait_t0 = queue_hit_t0 && !queue_ready_q[carrier_t0][queue_head_q[carrier_t0]];
  assign step_t0       = queue_hit_t0 ? queue_step_q[carrier_t0][queue_head_q[carrier_t0]] :
                         step_valid_q[carrier_t0] ? step_q[carrier_t0] : step_nominal_t0;

  // Two strobes in one sample when the step exceeds the remaining interval by a whole sample
  assign difference_t0 = $signed({1'b0, eta_q[carrier_t0]}) - $signed({1'b0, step_t0});
  always_comb begin
    if (!difference_t0[STEP_BITS]) begin
      strobes_t0  = 2'd0;
      eta_next_t0 = difference_t0[STEP_BITS-1:0];
    end else if (difference_t0 >= -$signed(STEP_ONE)) begin
      strobes_t0  = 2'd1;
      eta_next_t0 = step_t'(difference_t0 + $signed(STEP_ONE));
    end else begin
      strobes_t0  = 2'd2;
      eta_next_t0 = step_t'(difference_t0 + $signed(STEP_ONE) + $signed(STEP_ONE));
    end
  end
  assign emits_t0 = (strobes_t0 == 2'd2) || ((strobes_t0 == 2'd1) && on_time_next_q[carrier_t0]);

  // Output credit covers every item that can still reach the output buffer. It
  // counts a possible item of this sample whether or not it strobes, to keep the
  // subtract out of the ready path.
  assign credit_ok_t0 = (output_level + inflight_items) < LEVEL_BITS'(OUTPUT_DEPTH);

  assign issue_t0 = engine_timing_valid && !stale_t0 && !queue_wait_t0 && credit_ok_t0;
  assign engine_timing_ready = stale_t0 || (!queue_wait_t0 && credit_ok_t0);

  // ==========================================================================
  // Loop filter results returning to the step queue
  // ==========================================================================
  logic   [PI_PATHS-1:0] fill_valid;
  index_t [PI_PATHS-1:0] fill_carrier;
  step_t  [PI_PATHS-1:0] fill_step;

  // Controller and queue flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_q          <= '0;
      step_q         <= '0;
      step_valid_q   <= '0;
      on_time_next_q <= '0;
      sample_index_q <= '0;
      queue_target_q <= '0;
      queue_ready_q  <= '0;
      queue_head_q   <= '0;
      queue_fill_q   <= '0;
      queue_tail_q   <= '0;
      queue_count_q  <= '0;
    end else begin
      // Issue
      if (issue_t0) begin
        eta_q[carrier_t0]          <= eta_next_t0;
        step_q[carrier_t0]         <= step_t0;
        step_valid_q[carrier_t0]   <= 1'b1;
        on_time_next_q[carrier_t0] <= on_time_next_q[carrier_t0] ^ (strobes_t0 == 2'd1);
        sample_index_q[carrier_t0] <= sample_index_q[carrier_t0] + 1'b1;
        if (emits_t0) begin
          queue_target_q[carrier_t0][queue_tail_q[carrier_t0]] <= sample_index_q[carrier_t0] + slot_t'(LOOP_DELAY);
          queue_ready_q[carrier_t0][queue_tail_q[carrier_t0]] <= 1'b0;
          queue_tail_q[carrier_t0] <= queue_tail_q[carrier_t0] + 1'b1;
        end
        if (queue_hit_t0) begin
          queue_head_q[carrier_t0] <= queue_head_q[carrier_t0] + 1'b1;
        end
        if (emits_t0 != queue_hit_t0) begin
          queue_count_q[carrier_t0] <= emits_t0 ? queue_count_q[carrier_t0] + 1'b1 :
                                                   queue_count_q[carrier_t0] - 1'b1;
        end
      end

      // Fill
      for (int path = 0; path < PI_PATHS; path++) begin
        if (fill_valid[path]) begin
          queue_ready_q[fill_carrier[path]][queue_fill_q[fill_carrier[path]]] <= 1'b1;
          queue_fill_q[fill_carrier[path]] <= queue_fill_q[fill_carrier[path]] + 1'b1;
        end
      end

      // Restart wins over everything
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          eta_q[c]          <= '0;
          step_valid_q[c]   <= 1'b0;
          on_time_next_q[c] <= 1'b0;
          sample_index_q[c] <= '0;
          queue_head_q[c]   <= '0;
          queue_fill_q[c]   <= '0;
          queue_tail_q[c]   <= '0;
          queue_count_q[c]  <= '0;
        end
      end
    end
  end

  // Queued step values, data path only
  always_ff @(posedge clk) begin
    for (int path = 0; path < PI_PATHS; path++) begin
      if (fill_valid[path]) begin
        queue_step_q[fill_carrier[path]][queue_fill_q[fill_carrier[path]]] <= fill_step[path];
      end
    end
  end

  // ==========================================================================
  // T1: window read, fractional interval
  // ==========================================================================
  control_t                                     control_t1;
  svk_symbol_t                                  sample_t1;
  step_t                                        eta_t1;
  logic        [        TIMING_RECIP_WIDTH-1:0] recip_t1;
  logic                                         window_valid_t1;
  logic                                         window_write_t1;
  logic        [              HISTORY_BITS-1:0] window_read_t1;
  svk_symbol_t [                           2:0] history_t1;
  svk_symbol_t [                           3:0] window_t1;
  logic        [                          15:0] mu_t1           [FARROW_LANES];
  logic        [STEP_BITS+TIMING_RECIP_WIDTH:0] mu_product_t1   [FARROW_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_t1 <= '0;
    end else begin
      control_t1.valid         <= issue_t0;
      control_t1.tag           <= engine_timing_item.tag;
      control_t1.strobes       <= strobes_t0;
      control_t1.first_on_time <= on_time_next_q[carrier_t0];
      control_t1.emits         <= emits_t0;
    end
  end

  always_ff @(posedge clk) begin
    sample_t1 <= '{i: engine_timing_item.i, q: engine_timing_item.q};
    eta_t1 <= eta_q[carrier_t0];
    recip_t1 <= regs_config[carrier_t0].timing_step_recip;
    window_valid_t1 <= !regs_restart[carrier_t0] &&
                       (window_valid_q[carrier_t0] ||
                        (window_write_t1 && (carrier_index(
        control_t1.tag.carrier
    ) == carrier_t0)));
  end

  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH (HISTORY_BITS),
      .BYPASS(1'b1)
  ) u_window_ram (
      .clk          (clk),
      .write_enable (window_write_t1),
      .write_address(carrier_index(control_t1.tag.carrier)),
      .write_data   ({sample_t1, history_t1[2], history_t1[1]}),
      .read_enable  (issue_t0),
      .read_address (carrier_t0),
      .read_data    (window_read_t1)
  );

  // Window oldest first: x(m-3), x(m-2), x(m-1), x(m)
  assign history_t1      = window_valid_t1 ? window_read_t1 : '0;
  assign window_t1       = {sample_t1, history_t1};
  assign window_write_t1 = control_t1.valid && !is_stale(control_t1.tag, regs_state);

  for (genvar lane = 0; lane < FARROW_LANES; lane++) begin : g_mu
    logic [STEP_BITS:0] interval;

    assign interval = {1'b0, eta_t1} + ((lane == 1) ? STEP_ONE : '0);
    assign mu_product_t1[lane] = (STEP_BITS + TIMING_RECIP_WIDTH + 1)'(interval) *
                                 (STEP_BITS + TIMING_RECIP_WIDTH + 1)'(recip_t1);
    assign mu_t1[lane] = (mu_product_t1[lane][STEP_BITS+TIMING_RECIP_WIDTH:STEP_BITS-1] > 'hffff) ?
                         16'hffff : mu_product_t1[lane][STEP_BITS+15-1:STEP_BITS-1];
  end

  // Window valid flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= '0;
    end else begin
      if (window_write_t1) begin
        window_valid_q[carrier_index(control_t1.tag.carrier)] <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          window_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // T2 to T6: interpolation
  // ==========================================================================
  control_t    [ 7:2] control_pipe;
  svk_symbol_t [ 3:0] window_t2;
  logic        [15:0] mu_t2        [FARROW_LANES];
  svk_symbol_t        value_t7     [FARROW_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_pipe <= '0;
    end else begin
      control_pipe[2] <= control_t1;
      for (int stage = 3; stage <= 7; stage++) begin
        control_pipe[stage] <= control_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    window_t2 <= window_t1;
    mu_t2     <= mu_t1;
  end

  for (genvar lane = 0; lane < FARROW_LANES; lane++) begin : g_lane
    svk_timing_farrow u_farrow (
        .clk      (clk),
        .window_t2(window_t2),
        .mu_t2    (mu_t2[lane]),
        .value_t7 (value_t7[lane])
    );
  end

  // ==========================================================================
  // T7: Gardner history, symbol assembly
  // ==========================================================================
  control_t                            control_t7;
  index_t                              carrier_t7;
  logic                                history_read_t6;
  logic                                history_valid_t7;
  logic                                history_write_t7;
  logic             [GARDNER_BITS-1:0] history_read_t7;
  gardner_history_t                    history_t7;
  gardner_history_t                    history_next_t7;
  logic                                push_t7;
  svk_interp_item_t                    item_t7;
  svk_symbol_t                         detector_previous_t7;

  assign control_t7      = control_pipe[7];
  assign carrier_t7      = carrier_index(control_t7.tag.carrier);
  assign history_read_t6 = control_pipe[6].valid && (control_pipe[6].strobes != 2'd0);

  always_ff @(posedge clk) begin
    history_valid_t7 <= !regs_restart[carrier_index(control_pipe[6].tag.carrier)] &&
        (history_valid_q[carrier_index(control_pipe[6].tag.carrier)] ||
         (history_write_t7 && (carrier_t7 == carrier_index(control_pipe[6].tag.carrier))));
  end

  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH (GARDNER_BITS),
      .BYPASS(1'b1)
  ) u_history_ram (
      .clk          (clk),
      .write_enable (history_write_t7),
      .write_address(carrier_t7),
      .write_data   (history_next_t7),
      .read_enable  (history_read_t6),
      .read_address (carrier_index(control_pipe[6].tag.carrier)),
      .read_data    (history_read_t7)
  );

  assign history_t7 = history_valid_t7 ? history_read_t7 : '0;

  // Strobe cases: mid; on time; mid then on time; on time then mid
  always_comb begin
    history_next_t7      = history_t7;
    item_t7.tag          = control_t7.tag;
    item_t7.mid          = history_t7.pending_mid;
    item_t7.on_time      = value_t7[0];
    detector_previous_t7 = history_t7.previous_on_time;
    if (control_t7.strobes == 2'd1) begin
      if (control_t7.first_on_time) begin
        history_next_t7.previous_on_time = value_t7[0];
      end else begin
        history_next_t7.pending_mid = value_t7[0];
      end
    end else if (control_t7.strobes == 2'd2) begin
      if (control_t7.first_on_time) begin
        history_next_t7.previous_on_time = value_t7[0];
        history_next_t7.pending_mid      = value_t7[1];
      end else begin
        item_t7.mid                      = value_t7[0];
        item_t7.on_time                  = value_t7[1];
        history_next_t7.pending_mid      = value_t7[0];
        history_next_t7.previous_on_time = value_t7[1];
      end
    end
  end

  assign history_write_t7 = control_t7.valid && (control_t7.strobes != 2'd0) && !is_stale(
      control_t7.tag, regs_state
  );
  assign push_t7 = control_t7.valid && control_t7.emits && !is_stale(control_t7.tag, regs_state);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      if (history_write_t7) begin
        history_valid_q[carrier_t7] <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          history_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // T8 to T10: Gardner detector
  // ==========================================================================
  logic                           detect_t7;
  logic        [            10:8] detect_valid;
  svk_tag_t    [            10:8] detect_tag;
  logic signed [  SYMBOL_WIDTH:0] difference_i_t8;
  logic signed [  SYMBOL_WIDTH:0] difference_q_t8;
  svk_symbol_t                    mid_t8;
  logic signed [2*SYMBOL_WIDTH:0] product_i_t9;
  logic signed [2*SYMBOL_WIDTH:0] product_q_t9;
  error_t                         error_t10;

  assign detect_t7 = push_t7 && (regs_config[carrier_t7].modulation != MOD_OQPSK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_valid <= '0;
    end else begin
      detect_valid <= {detect_valid[9:8], detect_t7};
    end
  end

  always_ff @(posedge clk) begin
    detect_tag <= {detect_tag[9:8], control_t7.tag};
    difference_i_t8 <= (SYMBOL_WIDTH + 1)'(detector_previous_t7.i) - (SYMBOL_WIDTH + 1)'(item_t7.on_time.i);
    difference_q_t8 <= (SYMBOL_WIDTH + 1)'(detector_previous_t7.q) - (SYMBOL_WIDTH + 1)'(item_t7.on_time.q);
    mid_t8 <= item_t7.mid;
    product_i_t9 <= mid_t8.i * difference_i_t8;
    product_q_t9 <= mid_t8.q * difference_q_t8;
    error_t10 <= saturate_error(35'((35'(product_i_t9) + 35'(product_q_t9)) >>> 15));
  end

  // ==========================================================================
  // Loop filters: path 0 from the detector, path 1 from carrier recovery
  // ==========================================================================
  logic [PI_PATHS-1:0] pi_valid_p1;
  svk_tag_t [PI_PATHS-1:0] pi_tag_p1;
  error_t [PI_PATHS-1:0] pi_error_p1;
  logic [PI_PATHS-1:0] pi_closed_p1;
  logic [PI_PATHS-1:0] pi_valid_p2;
  svk_tag_t [PI_PATHS-1:0] pi_tag_p2;
  logic [PI_PATHS-1:0] pi_closed_p2;
  logic signed [TIMING_ERR_WIDTH+GAIN_WIDTH:0] pi_proportional_p2[PI_PATHS];
  logic signed [TIMING_ERR_WIDTH+GAIN_WIDTH:0] pi_integral_p2[PI_PATHS];
  logic [PI_PATHS-1:0] pi_valid_p3;
  svk_tag_t [PI_PATHS-1:0] pi_tag_p3;
  logic [PI_PATHS-1:0] pi_closed_p3;
  logic signed [STEP_BITS+1:0] pi_proportional_p3[PI_PATHS];
  integrator_t [PI_PATHS-1:0] pi_integrator_p3;
  logic [PI_PATHS-1:0] integrator_write_p2;
  logic [PI_PATHS-1:0] fill_stale_p3;
  integrator_t [PI_PATHS-1:0] integrator_next_p2;
  logic external_ok;

  // Errors from carrier recovery are accepted only against an open reservation
  assign external_ok = carrier_timing_error_valid && !is_stale(
      carrier_timing_error_item.tag, regs_state
  ) && (regs_config[carrier_index(
      carrier_timing_error_item.tag.carrier
  )].modulation == MOD_OQPSK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_valid_p1 <= '0;
      pi_valid_p2 <= '0;
      pi_valid_p3 <= '0;
    end else begin
      pi_valid_p1 <= {external_ok, detect_valid[10]};
      pi_valid_p2 <= pi_valid_p1;
      pi_valid_p3 <= pi_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    pi_tag_p1[PATH_INTERNAL] <= detect_tag[10];
    pi_error_p1[PATH_INTERNAL] <= error_t10;
    pi_closed_p1[PATH_INTERNAL] <= 1'b1;
    pi_tag_p1[PATH_EXTERNAL] <= carrier_timing_error_item.tag;
    pi_error_p1[PATH_EXTERNAL] <= carrier_timing_error_item.error;
    pi_closed_p1[PATH_EXTERNAL] <= carrier_timing_lock[carrier_index(
        carrier_timing_error_item.tag.carrier
    )];
  end

  for (genvar path = 0; path < PI_PATHS; path++) begin : g_path
    logic        [   GAIN_WIDTH-1:0] kp_p1;
    logic        [   GAIN_WIDTH-1:0] ki_p1;
    step_t                           step_nominal_p3;
    logic signed [INTEGRATOR_BITS:0] integrator_sum_p2;
    logic signed [    STEP_BITS+2:0] step_next_p3;

    assign kp_p1           = regs_config[carrier_index(pi_tag_p1[path].carrier)].timing_kp;
    assign ki_p1           = regs_config[carrier_index(pi_tag_p1[path].carrier)].timing_ki;
    assign step_nominal_p3 = regs_config[carrier_index(pi_tag_p3[path].carrier)].timing_step;

    // P1: gain products
    always_ff @(posedge clk) begin
      pi_tag_p2[path]          <= pi_tag_p1[path];
      pi_closed_p2[path]       <= pi_closed_p1[path];
      pi_proportional_p2[path] <= $signed({1'b0, kp_p1}) * pi_error_p1[path];
      pi_integral_p2[path]     <= $signed({1'b0, ki_p1}) * pi_error_p1[path];
    end

    // P2: integrator, saturating
    assign integrator_sum_p2 = (INTEGRATOR_BITS + 1)'(integrator_q[carrier_index(
        pi_tag_p2[path].carrier
    )]) + (INTEGRATOR_BITS + 1)'(pi_integral_p2[path]);
    always_comb begin
      if (!pi_closed_p2[path]) begin
        integrator_next_p2[path] = '0;
      end else if (integrator_sum_p2 > (INTEGRATOR_BITS + 1)'(33'sh0_7fff_ffff)) begin
        integrator_next_p2[path] = 32'sh7fff_ffff;
      end else if (integrator_sum_p2 < -(INTEGRATOR_BITS + 1)'(33'sh0_8000_0000)) begin
        integrator_next_p2[path] = 32'sh8000_0000;
      end else begin
        integrator_next_p2[path] = integrator_sum_p2[INTEGRATOR_BITS-1:0];
      end
    end
    assign integrator_write_p2[path] = pi_valid_p2[path] && !is_stale(pi_tag_p2[path], regs_state);

    always_ff @(posedge clk) begin
      pi_tag_p3[path]          <= pi_tag_p2[path];
      pi_closed_p3[path]       <= pi_closed_p2[path];
      pi_integrator_p3[path]   <= integrator_next_p2[path];
      pi_proportional_p3[path] <= (STEP_BITS + 2)'(pi_proportional_p2[path] >>> 8);
    end

    // P3: step, clamped to the U1.23 range
    assign step_next_p3 = $signed(
        {3'b000, step_nominal_p3}
    ) - (STEP_BITS + 3)'(pi_proportional_p3[path]) -
        (STEP_BITS + 3)'(pi_integrator_p3[path] >>> 12);
    assign fill_carrier[path] = carrier_index(pi_tag_p3[path].carrier);
    assign fill_stale_p3[path] = is_stale(pi_tag_p3[path], regs_state);
    assign fill_valid[path]    = pi_valid_p3[path] && !fill_stale_p3[path] &&
                                 (queue_fill_q[fill_carrier[path]] != queue_tail_q[fill_carrier[path]]);
    always_comb begin
      if (!pi_closed_p3[path]) begin
        fill_step[path] = step_nominal_p3;
      end else if (step_next_p3 < (STEP_BITS + 3)'(1)) begin
        fill_step[path] = step_t'(1);
      end else if (step_next_p3 > $signed((STEP_BITS + 3)'({STEP_BITS{1'b1}}))) begin
        fill_step[path] = '1;
      end else begin
        fill_step[path] = step_next_p3[STEP_BITS-1:0];
      end
    end
  end

  // Integrators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
    end else begin
      for (int path = 0; path < PI_PATHS; path++) begin
        if (integrator_write_p2[path]) begin
          integrator_q[carrier_index(pi_tag_p2[path].carrier)] <= integrator_next_p2[path];
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          integrator_q[c] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  svk_interp_item_t [OUTPUT_DEPTH-1:0] output_item_q;
  logic             [ OUTPUT_BITS-1:0] output_write_q;
  logic             [ OUTPUT_BITS-1:0] output_read_q;
  logic                                output_pop;

  assign timing_carrier_valid = (output_level != '0);
  assign timing_carrier_item  = output_item_q[output_read_q];
  assign output_pop           = timing_carrier_valid && timing_carrier_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_write_q <= '0;
      output_read_q  <= '0;
      output_level   <= '0;
    end else begin
      if (push_t7) begin
        output_write_q <= output_write_q + 1'b1;
      end
      if (output_pop) begin
        output_read_q <= output_read_q + 1'b1;
      end
      if (push_t7 != output_pop) begin
        output_level <= push_t7 ? output_level + 1'b1 : output_level - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_t7) begin
      output_item_q[output_write_q] <= item_t7;
    end
  end

  // Items between issue and the output buffer
  always_comb begin
    inflight_items = LEVEL_BITS'(control_t1.valid && control_t1.emits);
    for (int stage = 2; stage <= 7; stage++) begin
      inflight_items = inflight_items + LEVEL_BITS'(control_pipe[stage].valid && control_pipe[stage].emits);
    end
  end

  // ==========================================================================
  // Idle report
  // ==========================================================================
  logic [OUTPUT_DEPTH-1:0] output_occupied;

  always_comb begin
    for (int entry = 0; entry < OUTPUT_DEPTH; entry++) begin
      output_occupied[entry] = (OUTPUT_BITS'(entry - int'(output_read_q)) < OUTPUT_BITS'(output_level)) ||
                               (output_level == LEVEL_BITS'(OUTPUT_DEPTH));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      timing_regs_idle[c] = 1'b1;
      if (control_t1.valid && (carrier_index(
              control_t1.tag.carrier
          ) == index_t'(c)) && (control_t1.tag.epoch != regs_state[c].epoch)) begin
        timing_regs_idle[c] = 1'b0;
      end
      for (int stage = 2; stage <= 7; stage++) begin
        if (control_pipe[stage].valid && (carrier_index(
                control_pipe[stage].tag.carrier
            ) == index_t'(c)) && (control_pipe[stage].tag.epoch != regs_state[c].epoch)) begin
          timing_regs_idle[c] = 1'b0;
        end
      end
      for (int stage = 8; stage <= 10; stage++) begin
        if (detect_valid[stage] && (carrier_index(
                detect_tag[stage].carrier
            ) == index_t'(c)) && (detect_tag[stage].epoch != regs_state[c].epoch)) begin
          timing_regs_idle[c] = 1'b0;
        end
      end
      for (int path = 0; path < PI_PATHS; path++) begin
        if ((pi_valid_p1[path] && (carrier_index(
                pi_tag_p1[path].carrier
            ) == index_t'(c)) && (pi_tag_p1[path].epoch != regs_state[c].epoch)) ||
                (pi_valid_p2[path] && (carrier_index(
                pi_tag_p2[path].carrier
            ) == index_t'(c)) && (pi_tag_p2[path].epoch != regs_state[c].epoch)) ||
                (pi_valid_p3[path] && (carrier_index(
                pi_tag_p3[path].carrier
            ) == index_t'(c)) && (pi_tag_p3[path].epoch != regs_state[c].epoch))) begin
          timing_regs_idle[c] = 1'b0;
        end
      end
      for (int entry = 0; entry < OUTPUT_DEPTH; entry++) begin
        if (output_occupied[entry] && (carrier_index(
                output_item_q[entry].tag.carrier
            ) == index_t'(c)) && (output_item_q[entry].tag.epoch != regs_state[c].epoch)) begin
          timing_regs_idle[c] = 1'b0;
        end
      end
    end
  end

endmodule

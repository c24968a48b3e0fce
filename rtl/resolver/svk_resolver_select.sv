// ============================================================================
// svk_resolver_select.sv : window weights, selection and code bit output
// ============================================================================

module svk_resolver_select
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                [NUM_CARRIERS-1:0] framer_resolver_flip,

    output logic                                       select_advance,
    input  svk_resolver_bit_t                          front_select_bit_s1,
    input  logic              [   MAPS*COUNT_BITS-1:0] count_select_word,
    output logic                                       select_count_write,
    output logic              [CARRIER_INDEX_BITS-1:0] select_count_carrier,
    output logic              [        PHASE_BITS-1:0] select_count_phase,
    output logic              [   MAPS*COUNT_BITS-1:0] select_count_word,

    output logic               resolver_viterbi_valid,
    input  logic               resolver_viterbi_ready,
    output svk_code_bit_item_t resolver_viterbi_item,

    output logic [NUM_CARRIERS-1:0]                      resolver_acq_request,
    output logic [NUM_CARRIERS-1:0]                      resolver_acq_request_parity,
    output logic [NUM_CARRIERS-1:0]                      resolver_carrier_lock,
    output logic [NUM_CARRIERS-1:0]                      resolver_regs_lock,
    output logic [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis,
    output logic [NUM_CARRIERS-1:0]                      resolver_regs_slip,
    output logic [NUM_CARRIERS-1:0]                      resolver_regs_timeout,
    output logic [NUM_CARRIERS-1:0]                      select_regs_idle
);

  typedef logic [COUNT_BITS-1:0] count_t;

  typedef struct packed {
    logic            found;
    count_t          count;
    svk_hypothesis_t hypothesis;
  } candidate_t;

  function automatic candidate_t better(input candidate_t base, input candidate_t challenger);
    if (!challenger.found) begin
      return base;
    end else if (!base.found || (challenger.count < base.count) ||
                 ((challenger.count == base.count) && (challenger.hypothesis < base.hypothesis))) begin
      return challenger;
    end
    return base;
  endfunction

  function automatic logic is_current(input svk_carrier_state_t state, input logic restart,
                                      input svk_epoch_t epoch);
    return state.enable && !restart && (state.epoch == epoch);
  endfunction

  logic advance;
  logic output_valid;

  assign advance        = !output_valid || resolver_viterbi_ready;
  assign select_advance = advance;

  // ==========================================================================
  // Stage 1: count update and best map of the word
  // ==========================================================================
  svk_resolver_bit_t                                      bit_s1;
  logic              [CARRIER_INDEX_BITS-1:0]             carrier_s1;
  logic                                                   current_s1;
  logic              [      NUM_CARRIERS-1:0][PHASES-1:0] word_valid;
  count_t            [              MAPS-1:0]             count_old_s1;
  count_t            [              MAPS-1:0]             count_new_s1;
  logic              [              MAPS-1:0]             map_allowed_s1;
  logic                                                   phase_allowed_s1;
  candidate_t                                             word_best_s1;
  candidate_t        [              MAPS-1:0]             map_candidate_s1;

  assign bit_s1 = front_select_bit_s1;
  assign carrier_s1 = CARRIER_INDEX_BITS'(bit_s1.carrier);
  assign current_s1 = bit_s1.valid && is_current(
      regs_state[carrier_s1], regs_restart[carrier_s1], bit_s1.epoch
  );

  // A BPSK Costas loop settles at 0 or 180 degrees only, so BPSK keeps the
  // identity map and its soft_q, held at zero, never enters a syndrome. Both
  // masks come from s0 to keep the carrier's configuration off the tree.
  always_comb begin
    unique case (bit_s1.modulation)
      MOD_BPSK: map_allowed_s1 = MAPS'(1);
      MOD_8PSK: map_allowed_s1 = '1;
      default:  map_allowed_s1 = MAPS'((1 << QPSK_MAPS) - 1);
    endcase
  end

  assign phase_allowed_s1 = bit_s1.phase_allowed;

  always_comb begin
    for (int m = 0; m < MAPS; m++) begin
      count_old_s1[m] = word_valid[carrier_s1][bit_s1.phase] ? count_select_word[m*COUNT_BITS+:COUNT_BITS] : '0;
      count_new_s1[m] = (bit_s1.sweep ? '0 : count_old_s1[m]) +
                        COUNT_BITS'(bit_s1.counted && bit_s1.syndrome[m]);
      map_candidate_s1[m].found = map_allowed_s1[m] && phase_allowed_s1;
      map_candidate_s1[m].count = count_old_s1[m];
      map_candidate_s1[m].hypothesis.map = MAP_BITS'(m);
      map_candidate_s1[m].hypothesis.phase = bit_s1.phase;
    end
  end

  // Best map of the word, a four-level tree in which the lower map wins a tie
  always_comb begin
    candidate_t level[MAPS];
    for (int m = 0; m < MAPS; m++) begin
      level[m] = map_candidate_s1[m];
    end
    for (int width = MAPS / 2; width >= 1; width = width / 2) begin
      for (int m = 0; m < width; m++) begin
        level[m] = better(level[2*m], level[2*m+1]);
      end
    end
    word_best_s1 = level[0];
  end

  assign select_count_write   = advance && current_s1;
  assign select_count_carrier = carrier_s1;
  assign select_count_phase   = bit_s1.phase;
  assign select_count_word    = count_new_s1;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_word_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_valid[c] <= '0;
      end else if (regs_restart[c]) begin
        word_valid[c] <= '0;
      end else if (select_count_write && (carrier_s1 == CARRIER_INDEX_BITS'(c))) begin
        word_valid[c][bit_s1.phase] <= 1'b1;
      end
    end
  end

  svk_resolver_bit_t            bit_s2;
  count_t            [MAPS-1:0] count_old_s2;
  candidate_t                   word_best_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_s2 <= '0;
    end else if (advance) begin
      bit_s2       <= bit_s1;
      bit_s2.valid <= current_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      count_old_s2 <= count_old_s1;
      word_best_s2 <= word_best_s1;
    end
  end

  // ==========================================================================
  // Stage 2: best hypothesis over the sweep
  // ==========================================================================
  logic       [CARRIER_INDEX_BITS-1:0] carrier_s2;
  logic                                current_s2;
  candidate_t [      NUM_CARRIERS-1:0] sweep_best;
  candidate_t                          sweep_best_next;

  assign carrier_s2 = CARRIER_INDEX_BITS'(bit_s2.carrier);
  assign current_s2 = bit_s2.valid && is_current(
      regs_state[carrier_s2], regs_restart[carrier_s2], bit_s2.epoch
  );
  assign sweep_best_next = better(bit_s2.sweep_first ? '0 : sweep_best[carrier_s2], word_best_s2);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_sweep
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_best[c] <= '0;
      end else if (regs_restart[c]) begin
        sweep_best[c] <= '0;
      end else if (advance && current_s2 && bit_s2.sweep && (carrier_s2 == CARRIER_INDEX_BITS'(c))) begin
        sweep_best[c] <= sweep_best_next;
      end
    end
  end

  // Weight limits. count x 256 > field x 2^w is count > field x 2^(w-8),
  // which for w below 8 becomes count > floor(field / 2^(8-w)).
  logic   [3:0] window_log2_s2;
  count_t       threshold_limit_s2;
  count_t       margin_limit_s2;

  assign window_log2_s2 = (regs_config[carrier_s2].resolver_window_log2 < 4'(MIN_WINDOW_LOG2)) ?
      4'(MIN_WINDOW_LOG2) : regs_config[carrier_s2].resolver_window_log2;

  always_comb begin
    if (window_log2_s2 >= 4'd8) begin
      threshold_limit_s2 = COUNT_BITS'(regs_config[carrier_s2].resolver_threshold) << (window_log2_s2 - 4'd8);
      margin_limit_s2    = COUNT_BITS'(regs_config[carrier_s2].resolver_margin) << (window_log2_s2 - 4'd8);
    end else begin
      threshold_limit_s2 = COUNT_BITS'(regs_config[carrier_s2].resolver_threshold) >> (4'd8 - window_log2_s2);
      margin_limit_s2    = COUNT_BITS'(regs_config[carrier_s2].resolver_margin) >> (4'd8 - window_log2_s2);
    end
  end

  // The last stage reads only some fields of the bit
  /* verilator lint_off UNUSEDSIGNAL */
  svk_resolver_bit_t            bit_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t            [MAPS-1:0] count_old_s3;
  count_t                       threshold_limit_s3;
  count_t                       margin_limit_s3;
  candidate_t                   final_best_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_s3 <= '0;
    end else if (advance) begin
      bit_s3       <= bit_s2;
      bit_s3.valid <= current_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      count_old_s3       <= count_old_s2;
      final_best_s3      <= sweep_best_next;
      threshold_limit_s3 <= threshold_limit_s2;
      margin_limit_s3    <= margin_limit_s2;
    end
  end

  // ==========================================================================
  // Stage 3: decision, flip, timeout and the mapped code bit
  // ==========================================================================
  logic            [CARRIER_INDEX_BITS-1:0]                   carrier_s3;
  logic                                                       current_s3;
  svk_code_rate_e                                             rate_s3;
  logic            [      TIMEOUT_BITS-1:0]                   timeout_limit_s3;
  logic                                                       bpsk_s3;
  logic                                                       psk8_s3;
  logic                                                       burst_s3;
  logic                                                       change_pending_s3;
  logic                                                       carrier_locked_s3;
  logic            [      NUM_CARRIERS-1:0]                   steady_open;
  logic                                                       timeout_open_s3;
  logic            [      NUM_CARRIERS-1:0]                   steady_closed;
  logic                                                       steady_s3;
  logic            [      NUM_CARRIERS-1:0]                   confirmed;
  logic                                                       confirmed_s3;
  logic            [      NUM_CARRIERS-1:0]                   holdover;
  logic            [      NUM_CARRIERS-1:0]                   locked;
  logic            [      NUM_CARRIERS-1:0]                   ever_locked;
  svk_hypothesis_t [      NUM_CARRIERS-1:0]                   hypothesis;
  count_t          [      NUM_CARRIERS-1:0]                   current_count;
  logic            [      NUM_CARRIERS-1:0][TIMEOUT_BITS-1:0] timeout_count;
  logic            [      NUM_CARRIERS-1:0]                   change_pending;
  logic            [      NUM_CARRIERS-1:0]                   flip_pending;

  assign carrier_s3 = CARRIER_INDEX_BITS'(bit_s3.carrier);
  assign current_s3 = bit_s3.valid && is_current(
      regs_state[carrier_s3], regs_restart[carrier_s3], bit_s3.epoch
  );
  assign rate_s3 = regs_config[carrier_s3].code_rate;
  assign timeout_limit_s3 = regs_config[carrier_s3].resolver_timeout;
  assign bpsk_s3 = (regs_config[carrier_s3].modulation == MOD_BPSK);
  assign psk8_s3 = (regs_config[carrier_s3].modulation == MOD_8PSK);
  assign burst_s3 = regs_config[carrier_s3].burst_mode;
  assign carrier_locked_s3 = bit_s3.carrier_lock;
  assign timeout_open_s3 = carrier_locked_s3 || (regs_config[carrier_s3].carrier_lock_timeout == '0);
  assign steady_s3 = steady_closed[carrier_s3] && carrier_locked_s3;

  // A burst holds both locks on map 0 at phase 0 from its first code bit on
  assign confirmed_s3 = burst_s3 || (confirmed[carrier_s3] && carrier_locked_s3);
  assign change_pending_s3 = !bit_s3.burst_first && change_pending[carrier_s3];

  svk_hypothesis_t                      hypothesis_s3;
  logic                                 locked_s3;
  logic                                 current_here;
  count_t                               current_value;
  logic                                 over_threshold;
  logic                                 best_valid;
  logic                                 best_leads;
  count_t                               lead_count;
  logic                                 decide_s3;
  logic                                 take_best;
  logic                                 hold_s3;
  logic                                 lose_lock;
  logic                                 valid_next;
  logic                                 slip_s3;
  logic                                 flip_s3;
  logic                                 keep_class;
  logic                                 tied_pair_s3;
  logic              [    TIE_BITS-1:0] best_ties_s3;
  logic              [    TIE_BITS-1:0] current_ties_s3;
  svk_resolver_map_t                    switch_map_8psk;
  svk_resolver_map_t                    flip_map_8psk;
  svk_hypothesis_t                      hypothesis_next;
  logic                                 locked_next;
  logic                                 confirmed_next;
  logic                                 change_s3;
  logic              [TIMEOUT_BITS-1:0] timeout_next;
  logic                                 timeout_s3;

  assign hypothesis_s3 = bit_s3.burst_first ? '0 : hypothesis[carrier_s3];
  assign locked_s3 = bit_s3.burst_first || locked[carrier_s3];
  assign current_here = bit_s3.sweep && (bit_s3.phase == hypothesis_s3.phase);
  assign current_value = current_here ? count_old_s3[hypothesis_s3.map] : current_count[carrier_s3];

  assign lead_count = current_value - final_best_s3.count;

  assign decide_s3 = current_s3 && bit_s3.decide;
  assign over_threshold = current_value > threshold_limit_s3;
  assign best_valid = final_best_s3.found && (final_best_s3.count <= threshold_limit_s3);
  assign best_leads     = final_best_s3.found && (current_value > final_best_s3.count) &&
                          (lead_count > margin_limit_s3);

  // A locked carrier with no valid hypothesis keeps sending on the one it holds
  // for one more window, so a slip in mid-window never drops code bits. Lock
  // itself does not wait for carrier lock, to keep decoding where the lock
  // detector cannot reach its threshold.
  always_comb begin
    take_best  = 1'b0;
    hold_s3    = 1'b0;
    lose_lock  = 1'b0;
    valid_next = 1'b0;
    if (decide_s3) begin
      if (!locked_s3) begin
        take_best  = best_valid;
        valid_next = best_valid;
      end else if (!over_threshold) begin
        take_best  = best_leads;
        valid_next = 1'b1;
      end else if (best_valid) begin
        take_best  = 1'b1;
        valid_next = 1'b1;
      end else begin
        hold_s3   = !holdover[carrier_s3];
        lose_lock = holdover[carrier_s3];
      end
    end
  end

  // Every re-resolution of a confirmed carrier is a slip, and so is a quarter
  // turn of an OQPSK carrier loop, which keeps the map but may invert the stream
  assign slip_s3 = (current_s3 && (take_best || bit_s3.quarter_turn) && locked_s3 && confirmed_s3) ||
                   (flip_s3 && psk8_s3);

  // At 5/6 a map and its pair with Q inverted give the same syndromes, so the
  // framer's flip request is the only way to leave the wrong one of a pair.
  // BPSK has no pair and drops the request. 8PSK steps through its tie group.
  assign best_ties_s3 = tie_mask(rate_s3, final_best_s3.hypothesis.phase);
  assign current_ties_s3 = tie_mask(rate_s3, hypothesis_s3.phase);
  assign tied_pair_s3 = psk8_s3 ? (current_ties_s3 != '0) : ((rate_s3 == RATE_5_6) && !bpsk_s3);
  assign flip_s3 = current_s3 && flip_pending[carrier_s3] && !take_best && !lose_lock && locked_s3 &&
                   tied_pair_s3 && !burst_s3;

  // A slip never swaps I and Q, so at 5/6 a locked carrier takes the map of
  // the tied pair that keeps its own swap state.
  assign keep_class = locked_s3 && (rate_s3 == RATE_5_6) && !bpsk_s3 && !psk8_s3 &&
                      (final_best_s3.hypothesis.map[1] != hypothesis_s3.map[1]);

  // A phase step never conjugates, so an 8PSK switch takes the tie member
  // with the current conjugation and the rotation nearest -45 to +90 degrees
  // away. A -90 degree step is left to the flips.
  always_comb begin
    logic [2:0] rotation_change;
    switch_map_8psk = final_best_s3.hypothesis.map;
    if (switch_map_8psk[3] != hypothesis_s3.map[3]) begin
      if (best_ties_s3[1]) begin
        switch_map_8psk = switch_map_8psk ^ 4'd8;
      end else if (best_ties_s3[2]) begin
        switch_map_8psk = switch_map_8psk ^ 4'd12;
      end
    end
    rotation_change = switch_map_8psk[2:0] - hypothesis_s3.map[2:0];
    if (best_ties_s3[0] && (rotation_change >= 3'd3) && (rotation_change <= 3'd6)) begin
      switch_map_8psk = switch_map_8psk ^ 4'd4;
    end
  end

  // Group of four: 180 degrees and conjugation in turn, 0, 4, 12, 8
  always_comb begin
    if (current_ties_s3 == '1) begin
      flip_map_8psk = hypothesis_s3.map ^ ((hypothesis_s3.map[3] == hypothesis_s3.map[2]) ? 4'd4 : 4'd8);
    end else if (current_ties_s3[0]) begin
      flip_map_8psk = hypothesis_s3.map ^ 4'd4;
    end else if (current_ties_s3[1]) begin
      flip_map_8psk = hypothesis_s3.map ^ 4'd8;
    end else begin
      flip_map_8psk = hypothesis_s3.map ^ 4'd12;
    end
  end

  always_comb begin
    hypothesis_next = hypothesis_s3;
    if (take_best) begin
      hypothesis_next = final_best_s3.hypothesis;
      if (keep_class) begin
        hypothesis_next.map = final_best_s3.hypothesis.map ^ 4'd3;
      end else if (psk8_s3 && locked_s3) begin
        hypothesis_next.map = switch_map_8psk;
      end
    end else if (flip_s3) begin
      hypothesis_next.map = psk8_s3 ? flip_map_8psk : (hypothesis_s3.map ^ 4'd3);
    end
  end

  assign locked_next = burst_s3 ? !bit_s3.burst_last : (locked_s3 || take_best) && !lose_lock;

  // Confirmed on a steady window that leaves a valid hypothesis, dropped by any
  // code bit without carrier lock
  always_comb begin
    confirmed_next = confirmed_s3 && locked_next;
    if (decide_s3 && steady_s3 && valid_next && !burst_s3) begin
      confirmed_next = 1'b1;
    end
  end

  // Announce every map change after the first lock. The slip direction, and
  // so the stream polarity, is not observable here.
  assign change_s3 = ever_locked[carrier_s3] &&
                     ((hypothesis_next.map != hypothesis_s3.map) || bit_s3.quarter_turn);

  always_comb begin
    timeout_next = timeout_count[carrier_s3];
    timeout_s3   = 1'b0;
    // With the carrier lock timer disabled nothing else retries a preload
    // that never locks, so the count then runs without carrier lock as well.
    if (locked_next || !timeout_open_s3 || burst_s3) begin
      timeout_next = '0;
    end else if (bit_s3.symbol_first) begin
      timeout_next = timeout_count[carrier_s3] + 1'b1;
      if ((timeout_limit_s3 != '0) && (timeout_next == timeout_limit_s3)) begin
        timeout_s3   = 1'b1;
        timeout_next = '0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic here;

    assign here = advance && current_s3 && (carrier_s3 == CARRIER_INDEX_BITS'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        locked[c]         <= 1'b0;
        ever_locked[c]    <= 1'b0;
        hypothesis[c]     <= '0;
        current_count[c]  <= '0;
        timeout_count[c]  <= '0;
        change_pending[c] <= 1'b0;
        steady_open[c]    <= 1'b0;
        steady_closed[c]  <= 1'b0;
        confirmed[c]      <= 1'b0;
        holdover[c]       <= 1'b0;
      end else if (regs_restart[c]) begin
        locked[c]         <= 1'b0;
        ever_locked[c]    <= 1'b0;
        hypothesis[c]     <= '0;
        current_count[c]  <= '0;
        timeout_count[c]  <= '0;
        change_pending[c] <= 1'b0;
        steady_open[c]    <= 1'b0;
        steady_closed[c]  <= 1'b0;
        confirmed[c]      <= 1'b0;
        holdover[c]       <= 1'b0;
      end else if (here) begin
        if (decide_s3) begin
          holdover[c] <= hold_s3;
        end
        confirmed[c] <= confirmed_next;
        if (bit_s3.sweep_first) begin
          steady_closed[c] <= steady_open[c];
          steady_open[c]   <= carrier_locked_s3;
        end else begin
          steady_open[c] <= steady_open[c] && carrier_locked_s3;
        end
        locked[c]        <= locked_next;
        ever_locked[c]   <= ever_locked[c] || locked_next;
        hypothesis[c]    <= hypothesis_next;
        timeout_count[c] <= timeout_next;
        if (current_here) begin
          current_count[c] <= count_old_s3[hypothesis_s3.map];
        end
        if (change_s3) begin
          change_pending[c] <= 1'b1;
        end else if (locked_s3) begin
          change_pending[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flip_pending[c] <= 1'b0;
      end else if (regs_restart[c]) begin
        flip_pending[c] <= 1'b0;
      end else if (framer_resolver_flip[c]) begin
        flip_pending[c] <= 1'b1;
      end else if (here) begin
        flip_pending[c] <= 1'b0;
      end
    end
  end

  // Events, one clock each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolver_regs_slip    <= '0;
      resolver_regs_timeout <= '0;
    end else begin
      resolver_regs_slip    <= '0;
      resolver_regs_timeout <= '0;
      if (advance && current_s3) begin
        resolver_regs_slip[carrier_s3]    <= slip_s3;
        resolver_regs_timeout[carrier_s3] <= timeout_s3;
      end
    end
  end

  // The timeout request carries the preload parity of the symbol that raised it
  always_ff @(posedge clk) begin
    resolver_acq_request_parity <= '0;
    resolver_acq_request_parity[carrier_s3] <= bit_s3.preload_parity;
  end

  // Carrier recovery takes the hypothesis lock as decoding, because resolver
  // lock needs carrier lock and a link below the lock threshold never gets it
  assign resolver_acq_request  = resolver_regs_timeout;
  assign resolver_carrier_lock = locked;
  assign resolver_regs_lock    = confirmed;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_status
    assign resolver_regs_hypothesis[c] = HYPOTHESIS_BITS'(hypothesis[c]);
  end

  // ==========================================================================
  // Mapped code bit, emitted under the hypothesis held before this bit
  // ==========================================================================
  // Outside resolver lock the carrier loop can still turn by 180 degrees, so
  // every bit sent there is marked and the framer settles the polarity again
  // before it counts an inversion.
  svk_resolver_emit u_emit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .advance               (advance),
      .bit_s3                (bit_s3),
      .send_s3               (current_s3 && locked_s3),
      .hypothesis_s3         (hypothesis_s3),
      .rate_s3               (rate_s3),
      .bpsk_s3               (bpsk_s3),
      .psk8_s3               (psk8_s3),
      .resolution_change_s3  (change_pending_s3 || !confirmed_s3),
      .resolver_viterbi_valid(output_valid),
      .resolver_viterbi_item (resolver_viterbi_item)
  );

  assign resolver_viterbi_valid = output_valid;

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_idle
    logic old_s1;
    logic old_s2;
    logic old_s3;
    logic old_output;

    assign old_s1 = bit_s1.valid && (bit_s1.carrier == svk_carrier_t'(c)) &&
                    (bit_s1.epoch != regs_state[c].epoch);
    assign old_s2 = bit_s2.valid && (bit_s2.carrier == svk_carrier_t'(c)) &&
                    (bit_s2.epoch != regs_state[c].epoch);
    assign old_s3 = bit_s3.valid && (bit_s3.carrier == svk_carrier_t'(c)) &&
                    (bit_s3.epoch != regs_state[c].epoch);
    assign old_output = output_valid && (resolver_viterbi_item.tag.carrier == svk_carrier_t'(c)) &&
                        (resolver_viterbi_item.tag.epoch != regs_state[c].epoch);
    assign select_regs_idle[c] = !(old_s1 || old_s2 || old_s3 || old_output);
  end

endmodule

// ============================================================================
// svk_viterbi.sv : block-shared Viterbi decoder
// ============================================================================

module svk_viterbi
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                   resolver_viterbi_valid,
    output logic                                   resolver_viterbi_ready,
    input  svk_code_bit_item_t                     resolver_viterbi_item,
    output logic                                   viterbi_framer_valid,
    input  logic                                   viterbi_framer_ready,
    output svk_bit_item_t                          viterbi_framer_item,
    output logic                [NUM_CARRIERS-1:0] viterbi_regs_idle
);

  localparam int unsigned STEP_WIDTH = 2 * SOFT_WIDTH + 3;
  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned WRITTEN_BITS = RING_BITS + 1;
  localparam int unsigned BUFFER_SLOTS = 2;

  // ==========================================================================
  // Internal connections
  // ==========================================================================
  logic       [      NUM_CARRIERS-1:0]                   input_schedule_eligible;
  logic       [        INPUT_BITS-1:0]                   input_acs_base;
  logic       [        BLOCK_BITS-1:0]                   input_acs_last_step;
  logic                                                  input_acs_start;
  logic                                                  input_acs_flush;
  logic                                                  acs_input_read;
  logic       [CARRIER_INDEX_BITS-1:0]                   acs_input_carrier;
  logic       [        INPUT_BITS-1:0]                   acs_input_address;
  logic       [        STEP_WIDTH-1:0]                   input_acs_step;
  logic       [      NUM_CARRIERS-1:0]                   input_regs_idle;

  logic                                                  acs_schedule_busy;
  logic       [CARRIER_INDEX_BITS-1:0]                   acs_schedule_carrier;
  svk_epoch_t                                            acs_schedule_epoch;
  logic                                                  acs_schedule_cancelled;
  logic       [        BLOCK_BITS-1:0]                   acs_schedule_last_step;
  logic                                                  acs_schedule_flush;
  logic                                                  acs_schedule_done;
  logic       [        STATE_BITS-1:0]                   acs_schedule_best_state;
  logic                                                  acs_ring_write;
  logic       [CARRIER_INDEX_BITS-1:0]                   acs_ring_carrier;
  logic       [         RING_BITS-1:0]                   acs_ring_slot;
  logic       [              STATES:0]                   acs_ring_decisions;
  logic                                                  acs_ring_last;

  logic                                                  traceback_schedule_accept;
  logic                                                  traceback_schedule_busy;
  logic       [CARRIER_INDEX_BITS-1:0]                   traceback_schedule_carrier;
  logic                                                  traceback_schedule_last;
  logic       [      NUM_CARRIERS-1:0]                   traceback_regs_idle;

  logic                                                  schedule_issue;
  logic       [CARRIER_INDEX_BITS-1:0]                   schedule_carrier;

  // ==========================================================================
  // Per-carrier block context
  // ==========================================================================
  logic       [      NUM_CARRIERS-1:0][   RING_BITS-1:0] ring_base;
  logic       [      NUM_CARRIERS-1:0][WRITTEN_BITS-1:0] written_steps;
  logic       [      NUM_CARRIERS-1:0]                   released;
  logic       [      NUM_CARRIERS-1:0]                   metrics_valid;
  logic       [      NUM_CARRIERS-1:0]                   burst_context;

  logic                                                  block_current;
  logic       [      WRITTEN_BITS-1:0]                   block_written;
  logic                                                  block_traceback;

  assign block_current   = acs_schedule_done && regs_state[acs_schedule_carrier].enable &&
                           (regs_state[acs_schedule_carrier].epoch == acs_schedule_epoch) &&
                           !acs_schedule_cancelled && !regs_restart[acs_schedule_carrier];
  assign block_written   = (written_steps[acs_schedule_carrier] >= WRITTEN_BITS'(RING_STEPS - BLOCK_STEPS)) ?
                           WRITTEN_BITS'(RING_STEPS) :
                           written_steps[acs_schedule_carrier] + WRITTEN_BITS'(BLOCK_STEPS);
  assign block_traceback = block_current &&
                           (acs_schedule_flush || (block_written >= WRITTEN_BITS'(BLOCK_STEPS + TRACEBACK_STEPS)));

  // The first block of a burst resets the context at its issue. The
  // carrier's previous block is done by then and its job already holds what
  // it took from the context.
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_context
    logic done_here;
    logic start_here;

    assign done_here = block_current && (acs_schedule_carrier == CARRIER_INDEX_BITS'(c));
    assign start_here = schedule_issue && input_acs_start && (schedule_carrier == CARRIER_INDEX_BITS'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_context[c] <= 1'b0;
      end else if (regs_restart[c]) begin
        burst_context[c] <= 1'b0;
      end else if (start_here) begin
        burst_context[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_base[c]     <= '0;
        written_steps[c] <= '0;
        released[c]      <= 1'b0;
        metrics_valid[c] <= 1'b0;
      end else if (regs_restart[c]) begin
        ring_base[c]     <= '0;
        written_steps[c] <= '0;
        released[c]      <= 1'b0;
        metrics_valid[c] <= 1'b0;
      end else if (start_here) begin
        ring_base[c]     <= '0;
        written_steps[c] <= '0;
        released[c]      <= 1'b0;
      end else if (done_here) begin
        ring_base[c]     <= ring_base[c] + RING_BITS'(BLOCK_STEPS);
        written_steps[c] <= block_written;
        released[c]      <= released[c] || block_traceback;
        metrics_valid[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Traceback job, one waiting
  // ==========================================================================
  logic                                job_valid;
  logic       [CARRIER_INDEX_BITS-1:0] job_carrier;
  svk_epoch_t                          job_epoch;
  logic       [    RING_WORD_BITS-1:0] job_end_word;
  logic       [   TRACE_WORD_BITS-1:0] job_length;
  logic       [   TRACE_WORD_BITS-1:0] job_release;
  logic       [        TRACE_BITS-1:0] job_bits;
  logic                                job_burst_start;
  logic                                job_burst_last;
  logic       [        STATE_BITS-1:0] job_state;
  logic                                job_cancelled;

  // Flush job: every step not yet released, traced from state 0 at the
  // burst's last step. The ring holds exactly the block's steps and, once a
  // traceback ran, the 96 steps that it kept back.
  logic                                block_released;
  logic       [    RING_WORD_BITS-1:0] block_last_word;
  logic       [        TRACE_BITS-1:0] block_steps;
  logic       [        TRACE_BITS-1:0] flush_bits;
  logic       [   TRACE_WORD_BITS-1:0] flush_words;
  logic       [    RING_WORD_BITS-1:0] block_end_word;
  logic       [   TRACE_WORD_BITS-1:0] block_length;
  logic       [   TRACE_WORD_BITS-1:0] block_release;
  logic       [        TRACE_BITS-1:0] block_bits;

  assign block_released = released[acs_schedule_carrier];
  assign block_last_word = ring_base[acs_schedule_carrier][RING_BITS-1:1] +
                           RING_WORD_BITS'(acs_schedule_last_step[BLOCK_BITS-1:1]);
  assign block_steps = TRACE_BITS'(acs_schedule_last_step) + 1'b1;
  assign flush_bits      = block_steps + (block_released ? TRACE_BITS'(TRACEBACK_STEPS) :
                                                           TRACE_BITS'(written_steps[acs_schedule_carrier]));
  assign flush_words = TRACE_WORD_BITS'((flush_bits + 1'b1) >> 1);

  always_comb begin
    if (acs_schedule_flush) begin
      block_end_word = block_last_word;
      block_length   = flush_words;
      block_release  = flush_words;
      block_bits     = flush_bits;
    end else begin
      block_end_word = ring_base[acs_schedule_carrier][RING_BITS-1:1] +
                       RING_WORD_BITS'(BLOCK_STEPS / PAIR_STEPS - 1);
      block_length   = block_released ? TRACE_WORD_BITS'((BLOCK_STEPS + TRACEBACK_STEPS) / PAIR_STEPS) :
                                        TRACE_WORD_BITS'(RING_WORDS);
      block_release  = block_released ? TRACE_WORD_BITS'(LATER_RELEASE / PAIR_STEPS) :
                                        TRACE_WORD_BITS'(FIRST_RELEASE / PAIR_STEPS);
      block_bits = block_released ? TRACE_BITS'(LATER_RELEASE) : TRACE_BITS'(FIRST_RELEASE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (block_traceback) begin
      job_valid <= 1'b1;
    end else if (traceback_schedule_accept) begin
      job_valid <= 1'b0;
    end
  end

  // A waiting job is cancelled by a restart of its carrier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cancelled <= 1'b0;
    end else if (block_traceback) begin
      job_cancelled <= 1'b0;
    end else if (job_valid && regs_restart[job_carrier]) begin
      job_cancelled <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (block_traceback) begin
      job_carrier     <= acs_schedule_carrier;
      job_epoch       <= acs_schedule_epoch;
      job_end_word    <= block_end_word;
      job_length      <= block_length;
      job_release     <= block_release;
      job_bits        <= block_bits;
      job_burst_start <= burst_context[acs_schedule_carrier] && !block_released;
      job_burst_last  <= acs_schedule_flush;
      job_state       <= acs_schedule_flush ? '0 : acs_schedule_best_state;
    end
  end

  // ==========================================================================
  // Block scheduler, round robin
  // ==========================================================================
  // The pick is registered and the block issues a clock later, to keep the
  // restart and enable inputs away from the level adders and the array. Each
  // condition of the pick looks a clock ahead to keep the block period.
  logic [      NUM_CARRIERS-1:0] request;
  logic [      NUM_CARRIERS-1:0] request_after;
  logic                          request_found;
  logic [CARRIER_INDEX_BITS-1:0] request_first;
  logic                          after_found;
  logic [CARRIER_INDEX_BITS-1:0] after_first;
  logic                          job_possible;
  logic                          array_free;
  logic                          job_free;
  logic                          pick;
  logic [CARRIER_INDEX_BITS-1:0] pick_carrier;

  // A carrier waits while its own traceback runs, because its next block
  // would overwrite ring slots that the traceback has not read yet. The wait
  // starts when the carrier's job waits and ends in the last traceback clock.
  always_comb begin
    request = input_schedule_eligible;
    if (traceback_schedule_busy && !traceback_schedule_last) begin
      request[traceback_schedule_carrier] = 1'b0;
    end
    if (job_valid) begin
      request[job_carrier] = 1'b0;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      request_after[c] = request[c] && (c > int'(schedule_carrier));
    end
  end

  always_comb begin
    request_found = 1'b0;
    request_first = '0;
    after_found   = 1'b0;
    after_first   = '0;
    for (int c = NUM_CARRIERS - 1; c >= 0; c--) begin
      if (request[c]) begin
        request_found = 1'b1;
        request_first = CARRIER_INDEX_BITS'(c);
      end
      if (request_after[c]) begin
        after_found = 1'b1;
        after_first = CARRIER_INDEX_BITS'(c);
      end
    end
  end

  // A pick in the best-state clock issues as the array goes idle, unless the
  // block can leave a traceback job. The test leaves out the restart and
  // state inputs, which costs a clock only after a block that was not current.
  assign job_possible = !acs_schedule_cancelled &&
                        (acs_schedule_flush || (block_written >= WRITTEN_BITS'(BLOCK_STEPS + TRACEBACK_STEPS)));
  assign array_free   = !schedule_issue && (!acs_schedule_busy || (acs_schedule_done && !job_possible));
  assign job_free = !job_valid || traceback_schedule_accept;
  assign pick = request_found && array_free && job_free;
  assign pick_carrier = after_found ? after_first : request_first;

  // The carrier of the last pick is the round-robin pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_issue   <= 1'b0;
      schedule_carrier <= '0;
    end else begin
      schedule_issue <= pick;
      if (pick) begin
        schedule_carrier <= pick_carrier;
      end
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================
  logic                                  buffer_input_valid;
  logic                                  buffer_input_ready;
  svk_code_bit_item_t                    buffer_input_item;
  logic               [BUFFER_SLOTS-1:0] buffer_slot_valid;
  svk_code_bit_item_t [BUFFER_SLOTS-1:0] buffer_slot_item;

  svk_input_buffer #(
      .item_t(svk_code_bit_item_t)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(resolver_viterbi_valid),
      .push_ready(resolver_viterbi_ready),
      .push_item (resolver_viterbi_item),
      .pop_valid (buffer_input_valid),
      .pop_ready (buffer_input_ready),
      .pop_item  (buffer_input_item),
      .slot_valid(buffer_slot_valid),
      .slot_item (buffer_slot_item)
  );

  svk_viterbi_input #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_input (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (regs_config),
      .regs_state             (regs_state),
      .regs_restart           (regs_restart),
      .resolver_viterbi_valid (buffer_input_valid),
      .resolver_viterbi_ready (buffer_input_ready),
      .resolver_viterbi_item  (buffer_input_item),
      .input_schedule_eligible(input_schedule_eligible),
      .schedule_input_issue   (schedule_issue),
      .schedule_input_carrier (schedule_carrier),
      .input_acs_base         (input_acs_base),
      .input_acs_last_step    (input_acs_last_step),
      .input_acs_start        (input_acs_start),
      .input_acs_flush        (input_acs_flush),
      .acs_input_read         (acs_input_read),
      .acs_input_carrier      (acs_input_carrier),
      .acs_input_address      (acs_input_address),
      .input_acs_step         (input_acs_step),
      .input_regs_idle        (input_regs_idle)
  );

  svk_viterbi_acs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_acs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_state                (regs_state),
      .regs_restart              (regs_restart),
      .schedule_acs_issue        (schedule_issue),
      .schedule_acs_carrier      (schedule_carrier),
      .schedule_acs_input_base   (input_acs_base),
      .schedule_acs_ring_base    (input_acs_start ? '0 : ring_base[schedule_carrier]),
      .schedule_acs_metrics_valid(metrics_valid[schedule_carrier]),
      .schedule_acs_known        (input_acs_start),
      .schedule_acs_last_step    (input_acs_last_step),
      .schedule_acs_flush        (input_acs_flush),
      .acs_schedule_busy         (acs_schedule_busy),
      .acs_schedule_carrier      (acs_schedule_carrier),
      .acs_schedule_epoch        (acs_schedule_epoch),
      .acs_schedule_cancelled    (acs_schedule_cancelled),
      .acs_schedule_last_step    (acs_schedule_last_step),
      .acs_schedule_flush        (acs_schedule_flush),
      .acs_input_read            (acs_input_read),
      .acs_input_carrier         (acs_input_carrier),
      .acs_input_address         (acs_input_address),
      .input_acs_step            (input_acs_step),
      .acs_ring_write            (acs_ring_write),
      .acs_ring_carrier          (acs_ring_carrier),
      .acs_ring_slot             (acs_ring_slot),
      .acs_ring_decisions        (acs_ring_decisions),
      .acs_ring_last             (acs_ring_last),
      .acs_schedule_done         (acs_schedule_done),
      .acs_schedule_best_state   (acs_schedule_best_state)
  );

  svk_viterbi_traceback #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_traceback (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_state                  (regs_state),
      .regs_restart                (regs_restart),
      .acs_ring_write              (acs_ring_write),
      .acs_ring_carrier            (acs_ring_carrier),
      .acs_ring_slot               (acs_ring_slot),
      .acs_ring_decisions          (acs_ring_decisions),
      .acs_ring_last               (acs_ring_last),
      .schedule_traceback_valid    (job_valid),
      .traceback_schedule_accept   (traceback_schedule_accept),
      .schedule_traceback_carrier  (job_carrier),
      .schedule_traceback_epoch    (job_epoch),
      .schedule_traceback_end_word (job_end_word),
      .schedule_traceback_length   (job_length),
      .schedule_traceback_release  (job_release),
      .schedule_traceback_bits     (job_bits),
      .schedule_traceback_start    (job_burst_start),
      .schedule_traceback_last     (job_burst_last),
      .schedule_traceback_state    (job_state),
      .schedule_traceback_cancelled(job_cancelled),
      .traceback_schedule_busy     (traceback_schedule_busy),
      .traceback_schedule_carrier  (traceback_schedule_carrier),
      .traceback_schedule_last     (traceback_schedule_last),
      .viterbi_framer_valid        (viterbi_framer_valid),
      .viterbi_framer_ready        (viterbi_framer_ready),
      .viterbi_framer_item         (viterbi_framer_item),
      .traceback_regs_idle         (traceback_regs_idle)
  );

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] current_idle;
  logic [NUM_CARRIERS-1:0] idle_next;
  logic [NUM_CARRIERS-1:0] idle_q;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_idle
    logic issue_old;
    logic block_old;
    logic job_old;
    logic buffer_old;

    // A restart in the issue clock cancels the block as the array takes it
    assign issue_old = schedule_issue && (schedule_carrier == CARRIER_INDEX_BITS'(c)) && regs_restart[c];
    assign block_old = acs_schedule_busy && (acs_schedule_carrier == CARRIER_INDEX_BITS'(c)) &&
                       ((acs_schedule_epoch != regs_state[c].epoch) || acs_schedule_cancelled);
    assign job_old   = job_valid && (job_carrier == CARRIER_INDEX_BITS'(c)) &&
                       ((job_epoch != regs_state[c].epoch) || job_cancelled);

    always_comb begin
      buffer_old = 1'b0;
      for (int slot = 0; slot < BUFFER_SLOTS; slot++) begin
        if (buffer_slot_valid[slot] &&
            (buffer_slot_item[slot].tag.carrier == svk_carrier_t'(c)) &&
            (buffer_slot_item[slot].tag.epoch != regs_state[c].epoch)) begin
          buffer_old = 1'b1;
        end
      end
    end

    assign current_idle[c] = input_regs_idle[c] && traceback_regs_idle[c] && !issue_old && !block_old &&
                             !job_old && !buffer_old;
  end

  // Idle leaves a clock late, so a code bit of an old run arriving at the
  // input is counted here before the input buffer holds it
  always_comb begin
    idle_next = current_idle;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (resolver_viterbi_valid &&
          (resolver_viterbi_item.tag.carrier == svk_carrier_t'(carrier)) &&
          (resolver_viterbi_item.tag.epoch != regs_state[carrier].epoch)) begin
        idle_next[carrier] = 1'b0;
      end
    end
  end

  // Registered so that no path runs from a unit input to a unit output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '1;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign viterbi_regs_idle = idle_q;

endmodule

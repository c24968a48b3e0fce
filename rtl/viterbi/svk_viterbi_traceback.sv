// ============================================================================
// svk_viterbi_traceback.sv : decision ring, traceback and bit release
// ============================================================================

module svk_viterbi_traceback
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,

    // decision writes
    input logic                          acs_ring_write,
    input logic [CARRIER_INDEX_BITS-1:0] acs_ring_carrier,
    input logic [         RING_BITS-1:0] acs_ring_slot,
    input logic [              STATES:0] acs_ring_decisions,
    input logic                          acs_ring_last,

    // traceback job
    input  logic                                schedule_traceback_valid,
    output logic                                traceback_schedule_accept,
    input  logic       [CARRIER_INDEX_BITS-1:0] schedule_traceback_carrier,
    input  svk_epoch_t                          schedule_traceback_epoch,
    input  logic       [    RING_WORD_BITS-1:0] schedule_traceback_end_word,
    input  logic       [   TRACE_WORD_BITS-1:0] schedule_traceback_length,
    input  logic       [   TRACE_WORD_BITS-1:0] schedule_traceback_release,
    input  logic       [        TRACE_BITS-1:0] schedule_traceback_bits,
    input  logic                                schedule_traceback_start,
    input  logic                                schedule_traceback_last,
    input  logic       [        STATE_BITS-1:0] schedule_traceback_state,
    input  logic                                schedule_traceback_cancelled,
    output logic                                traceback_schedule_busy,
    output logic       [CARRIER_INDEX_BITS-1:0] traceback_schedule_carrier,
    output logic                                traceback_schedule_last,

    // decoded bits
    output logic          viterbi_framer_valid,
    input  logic          viterbi_framer_ready,
    output svk_bit_item_t viterbi_framer_item,

    output logic [NUM_CARRIERS-1:0] traceback_regs_idle
);

  // ==========================================================================
  // Decision ring, carrier-major, two steps a word
  // ==========================================================================
  localparam int unsigned STEP_BITS = STATES + 1;
  localparam int unsigned RING_WORD_WIDTH = PAIR_STEPS * STEP_BITS;
  localparam int unsigned RING_ADDRESS_BITS = $clog2(NUM_CARRIERS * RING_WORDS);

  logic                          even_write;
  logic                          odd_write;
  logic                          lone_write;
  logic [         STEP_BITS-1:0] even_step;
  logic [   RING_WORD_WIDTH-1:0] ring_write_word;
  logic                          ring_read;
  logic [    RING_WORD_BITS-1:0] ring_read_word;
  logic [   RING_WORD_WIDTH-1:0] ring_word;
  logic [CARRIER_INDEX_BITS-1:0] job_carrier;

  // Blocks start on an even slot, so the even step is held a clock and
  // written with the odd step that follows it. The lone last step of an odd
  // flush block goes in at once, with zeros in the odd half.
  assign even_write = acs_ring_write && !acs_ring_slot[0];
  assign odd_write = acs_ring_write && acs_ring_slot[0];
  assign lone_write = even_write && acs_ring_last;

  assign ring_write_word = lone_write ? {STEP_BITS'(0), acs_ring_decisions} : {acs_ring_decisions, even_step};

  always_ff @(posedge clk) begin
    if (even_write) begin
      even_step <= acs_ring_decisions;
    end
  end

  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS * RING_WORDS),
      .WIDTH (RING_WORD_WIDTH),
      .BYPASS(1'b0)
  ) u_ring (
      .clk          (clk),
      .write_enable (odd_write || lone_write),
      .write_address(RING_ADDRESS_BITS'({acs_ring_carrier, acs_ring_slot[RING_BITS-1:1]})),
      .write_data   (ring_write_word),
      .read_enable  (ring_read),
      .read_address (RING_ADDRESS_BITS'({job_carrier, ring_read_word})),
      .read_data    (ring_word)
  );

  // ==========================================================================
  // Release banks
  // ==========================================================================
  logic       [RELEASE_BANKS-1:0]                         bank_full;
  logic       [RELEASE_BANKS-1:0][        TRACE_BITS-1:0] bank_count;
  logic       [RELEASE_BANKS-1:0][CARRIER_INDEX_BITS-1:0] bank_carrier;
  svk_epoch_t [RELEASE_BANKS-1:0]                         bank_epoch;
  logic       [RELEASE_BANKS-1:0]                         bank_cancelled;
  logic       [RELEASE_BANKS-1:0]                         bank_start;
  logic       [RELEASE_BANKS-1:0]                         bank_last;
  logic       [RELEASE_BANKS-1:0]                         bank_stale;
  logic                                                   fill_bank;
  logic                                                   drain_bank;

  for (genvar b = 0; b < RELEASE_BANKS; b++) begin : g_bank_stale
    assign bank_stale[b] = !regs_state[bank_carrier[b]].enable ||
                           (regs_state[bank_carrier[b]].epoch != bank_epoch[b]) || bank_cancelled[b];
  end

  // ==========================================================================
  // Traceback, two steps a clock
  // ==========================================================================
  logic                               busy;
  svk_epoch_t                         job_epoch;
  logic       [   RING_WORD_BITS-1:0] job_end_word;
  logic                               job_cancelled;
  logic       [  TRACE_WORD_BITS-1:0] job_length;
  logic       [  TRACE_WORD_BITS-1:0] job_release;
  logic       [       TRACE_BITS-1:0] job_bits;
  logic                               job_start;
  logic                               job_last;
  logic                               read_active;
  logic       [  TRACE_WORD_BITS-1:0] read_index;
  logic                               read_last;
  logic                               word_valid;
  logic       [  TRACE_WORD_BITS-1:0] word_index;
  logic       [  RING_WORD_WIDTH-1:0] word;
  logic                               trace_valid;
  logic       [  TRACE_WORD_BITS-1:0] trace_index;
  logic                               trace_last;
  logic       [       STATE_BITS-1:0] trace_state;
  logic                               release_write;
  logic       [RELEASE_WORD_BITS-1:0] release_word;
  logic                               job_accept;

  assign read_last = (read_index == job_length - 1'b1);
  assign trace_last = (trace_index == job_length - 1'b1);
  assign job_accept = schedule_traceback_valid && !busy && !bank_full[fill_bank];

  assign traceback_schedule_accept = job_accept;
  assign traceback_schedule_busy = busy;
  assign traceback_schedule_carrier = job_carrier;
  assign traceback_schedule_last = trace_valid && trace_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      read_active <= 1'b0;
      word_valid  <= 1'b0;
      trace_valid <= 1'b0;
    end else begin
      if (job_accept) begin
        busy <= 1'b1;
      end else if (trace_valid && trace_last) begin
        busy <= 1'b0;
      end
      if (job_accept) begin
        read_active <= 1'b1;
      end else if (read_last) begin
        read_active <= 1'b0;
      end
      word_valid  <= read_active;
      trace_valid <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_carrier  <= schedule_traceback_carrier;
      job_epoch    <= schedule_traceback_epoch;
      job_end_word <= schedule_traceback_end_word;
      job_length   <= schedule_traceback_length;
      job_release  <= schedule_traceback_release;
      job_bits     <= schedule_traceback_bits;
      job_start    <= schedule_traceback_start;
      job_last     <= schedule_traceback_last;
      read_index   <= '0;
    end else if (read_active) begin
      read_index <= read_index + 1'b1;
    end
    if (read_active) begin
      word_index <= read_index;
    end
    if (word_valid) begin
      trace_index <= word_index;
    end
  end

  // A restart during the traceback cancels its bank, whatever the epoch reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cancelled <= 1'b0;
    end else if (job_accept) begin
      job_cancelled <= schedule_traceback_cancelled || regs_restart[schedule_traceback_carrier];
    end else if (busy && regs_restart[job_carrier]) begin
      job_cancelled <= 1'b1;
    end
  end

  assign ring_read      = read_active;
  assign ring_read_word = job_end_word - RING_WORD_BITS'(read_index);

  // The ring word is registered before the state update, so the macro read
  // and its row select stay off the select path
  always_ff @(posedge clk) begin
    if (word_valid) begin
      word <= ring_word;
    end
  end

  // Newest step first. The odd step's decision picks between the two even
  // candidates, which are selected in parallel with it.
  logic [STATES-1:0] odd_decisions;
  logic [STATES-1:0] even_decisions;
  logic              odd_change;
  logic              even_change;
  logic              odd_decision;
  logic              even_if_zero;
  logic              even_if_one;
  logic              even_decision;

  // A flush job that starts on the even half of a padded word begins in
  // state 0. The padded odd half holds zero decisions, so the even step
  // also sees state 0.
  assign {odd_change, odd_decisions, even_change, even_decisions} = word;
  assign odd_decision = odd_decisions[trace_state];
  assign even_if_zero = even_decisions[{trace_state[STATE_BITS-2:0], 1'b0}];
  assign even_if_one = even_decisions[{trace_state[STATE_BITS-2:0], 1'b1}];
  assign even_decision = odd_decision ? even_if_one : even_if_zero;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      trace_state <= schedule_traceback_state;
    end else if (trace_valid) begin
      trace_state <= {trace_state[STATE_BITS-3:0], odd_decision, even_decision};
    end
  end

  logic                                   drain_read;
  logic          [RELEASE_INDEX_BITS-1:0] drain_index;
  logic          [      2*PAIR_STEPS-1:0] drain_word;
  logic          [                   1:0] drain_data;
  logic                                   drain_last;
  logic                                   drain_skip;
  logic                                   drain_space;
  logic                                   fetch_valid;
  logic                                   fetch_odd;
  logic          [CARRIER_INDEX_BITS-1:0] fetch_carrier;
  svk_epoch_t                             fetch_epoch;
  logic                                   fetch_start;
  logic                                   fetch_last;
  logic                                   fetch_stale;
  logic                                   push;
  svk_bit_item_t                          push_item;
  logic          [                   1:0] queue_valid;
  svk_bit_item_t                          queue_item      [2];
  logic                                   pop;
  logic          [                   1:0] queue_occupancy;

  assign release_write = trace_valid && (trace_index >= job_length - job_release);
  assign release_word  = RELEASE_WORD_BITS'(job_length - 1'b1 - trace_index);

  // The 1,024-bit banks take one folded register-file macro, about a quarter
  // of their area in flops
  svk_ram_1r1w #(
      .DEPTH       (RELEASE_BANKS * RING_WORDS),
      .WIDTH       (2 * PAIR_STEPS),
      .BYPASS      (1'b0),
      .FORCE_MACROS(1'b1)
  ) u_release (
      .clk(clk),
      .write_enable(release_write),
      .write_address({fill_bank, release_word}),
      .write_data({odd_change, trace_state[STATE_BITS-1], even_change, trace_state[STATE_BITS-2]}),
      .read_enable(drain_read),
      .read_address({drain_bank, drain_index[RELEASE_INDEX_BITS-1:1]}),
      .read_data(drain_word)
  );

  assign drain_data      = fetch_odd ? drain_word[3:2] : drain_word[1:0];

  // ==========================================================================
  // Drain in step order into a two-entry output queue
  // ==========================================================================

  assign pop             = queue_valid[0] && viterbi_framer_ready;
  assign queue_occupancy = 2'(queue_valid[0]) + 2'(queue_valid[1]) + 2'(fetch_valid) - 2'(pop);
  assign drain_space     = (queue_occupancy < 2'd2);
  assign drain_last      = (TRACE_BITS'(drain_index) == bank_count[drain_bank] - 1'b1);
  assign drain_skip      = bank_full[drain_bank] && bank_stale[drain_bank];
  assign drain_read      = bank_full[drain_bank] && !bank_stale[drain_bank] && drain_space;

  for (genvar b = 0; b < RELEASE_BANKS; b++) begin : g_bank_cancel
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_cancelled[b] <= 1'b0;
      end else if (trace_valid && trace_last && (fill_bank == 1'(b))) begin
        bank_cancelled[b] <= job_cancelled || regs_restart[job_carrier];
      end else if (bank_full[b] && regs_restart[bank_carrier[b]]) begin
        bank_cancelled[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full   <= '0;
      fill_bank   <= 1'b0;
      drain_bank  <= 1'b0;
      drain_index <= '0;
      fetch_valid <= 1'b0;
    end else begin
      if (trace_valid && trace_last) begin
        bank_full[fill_bank] <= 1'b1;
        fill_bank            <= !fill_bank;
      end
      if (drain_skip || (drain_read && drain_last)) begin
        bank_full[drain_bank] <= 1'b0;
        drain_bank            <= !drain_bank;
        drain_index           <= '0;
      end else if (drain_read) begin
        drain_index <= drain_index + 1'b1;
      end
      fetch_valid <= drain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_valid && trace_last) begin
      bank_count[fill_bank]   <= job_bits;
      bank_carrier[fill_bank] <= job_carrier;
      bank_epoch[fill_bank]   <= job_epoch;
      bank_start[fill_bank]   <= job_start;
      bank_last[fill_bank]    <= job_last;
    end
    if (drain_read) begin
      fetch_carrier <= bank_carrier[drain_bank];
      fetch_epoch   <= bank_epoch[drain_bank];
      fetch_odd     <= drain_index[0];
      fetch_start   <= bank_start[drain_bank] && (drain_index == '0);
      fetch_last    <= bank_last[drain_bank] && drain_last;
    end
  end

  assign fetch_stale = !regs_state[fetch_carrier].enable || (regs_state[fetch_carrier].epoch != fetch_epoch);
  assign push = fetch_valid && !fetch_stale;

  always_comb begin
    push_item                   = '0;
    push_item.tag.carrier       = svk_carrier_t'(fetch_carrier);
    push_item.tag.epoch         = fetch_epoch;
    push_item.data              = drain_data[0];
    push_item.resolution_change = drain_data[1];
    push_item.burst_start       = fetch_start;
    push_item.burst_last        = fetch_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
    end else if (pop) begin
      queue_valid[0] <= queue_valid[1] || push;
      queue_valid[1] <= queue_valid[1] && push;
    end else if (push) begin
      queue_valid[0] <= 1'b1;
      queue_valid[1] <= queue_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue_item[0] <= queue_valid[1] ? queue_item[1] : push_item;
      if (push) begin
        queue_item[1] <= push_item;
      end
    end else if (push) begin
      if (queue_valid[0]) begin
        queue_item[1] <= push_item;
      end else begin
        queue_item[0] <= push_item;
      end
    end
  end

  assign viterbi_framer_valid = queue_valid[0];
  assign viterbi_framer_item  = queue_item[0];

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_idle
    logic job_old;
    logic bank_old;
    logic fetch_old;
    logic queue_old;

    assign job_old   = busy && (job_carrier == CARRIER_INDEX_BITS'(c)) &&
                       ((job_epoch != regs_state[c].epoch) || job_cancelled);
    assign bank_old  = (bank_full[0] && (bank_carrier[0] == CARRIER_INDEX_BITS'(c)) &&
                        ((bank_epoch[0] != regs_state[c].epoch) || bank_cancelled[0])) ||
                       (bank_full[1] && (bank_carrier[1] == CARRIER_INDEX_BITS'(c)) &&
                        ((bank_epoch[1] != regs_state[c].epoch) || bank_cancelled[1]));
    assign fetch_old = fetch_valid && (fetch_carrier == CARRIER_INDEX_BITS'(c)) &&
                       (fetch_epoch != regs_state[c].epoch);
    assign queue_old = (queue_valid[0] && (queue_item[0].tag.carrier == svk_carrier_t'(c)) &&
                        (queue_item[0].tag.epoch != regs_state[c].epoch)) ||
                       (queue_valid[1] && (queue_item[1].tag.carrier == svk_carrier_t'(c)) &&
                        (queue_item[1].tag.epoch != regs_state[c].epoch));
    assign traceback_regs_idle[c] = !(job_old || bank_old || fetch_old || queue_old);
  end

endmodule

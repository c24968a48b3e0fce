// ============================================================================
// svk_framer_sync.sv : sync search, flywheel and polarity per carrier
// ============================================================================

module svk_framer_sync
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input  logic          viterbi_framer_valid,
    output logic          viterbi_framer_ready,
    input  svk_bit_item_t viterbi_framer_item,

    output logic             sync_queue_valid,
    input  logic             sync_queue_ready,
    output svk_framer_byte_t sync_queue_item,

    output logic [NUM_CARRIERS-1:0] framer_resolver_flip,
    output logic [NUM_CARRIERS-1:0] framer_regs_lock,
    output logic [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    output logic [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    output logic [NUM_CARRIERS-1:0] framer_regs_hunt_overflow,
    output logic [NUM_CARRIERS-1:0] framer_regs_sync_error,

    output logic     sync_holding,
    output svk_tag_t sync_holding_tag
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam logic [BIT_COUNT_BITS-1:0] LAST_BIT = BIT_COUNT_BITS'(CODEWORD_BITS - 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  localparam logic [BIT_COUNT_BITS-1:0] MARK_NONE = BIT_COUNT_BITS'(CODEWORD_BITS);

  localparam svk_framer_candidate_t CANDIDATE_RESET = '{
      hit_count: '0,
      invert: 1'b0,
      polarity_known: 1'b0,
      previous_inverted: 1'b0,
      group_known: 1'b0,
      group_confirmed: 1'b0,
      group_slot: '0,
      resolution_pending: 1'b0
  };

  localparam svk_framer_standby_t STANDBY_RESET = '{
      valid: 1'b0,
      bit_count: '0,
      confirm_count: '0,
      candidate: CANDIDATE_RESET
  };

  localparam svk_framer_sync_context_t CONTEXT_RESET = '{
      state: SYNC_HUNT,
      window: '0,
      bit_count: '0,
      search_count: '0,
      miss_count: '0,
      proven: 1'b0,
      candidate: CANDIDATE_RESET,
      standby: STANDBY_RESET,
      delivering: 1'b0,
      mark_age: MARK_NONE,
      hunt_bits: '0,
      hunt_units: '0,
      score_age: MARK_NONE,
      flip_pending: 1'b0,
      confirm_count: '0,
      burst_codeword: '0
  };

  // A burst opens as if codeword -1 had just ended in lock, with the group
  // slot before slot 0 and the polarity cleared. The count places the sync
  // position on bit 7, the last bit of the sync byte.
  localparam svk_framer_sync_context_t BURST_OPEN = '{
      state: SYNC_LOCK,
      window: '0,
      bit_count: BIT_COUNT_BITS'(CODEWORD_BITS - 8),
      search_count: '0,
      miss_count: '0,
      proven: 1'b0,
      candidate: '{
          hit_count: '0,
          invert: 1'b0,
          polarity_known: 1'b1,
          previous_inverted: 1'b0,
          group_known: 1'b1,
          group_confirmed: 1'b1,
          group_slot: 3'd7,
          resolution_pending: 1'b0
      },
      standby: STANDBY_RESET,
      delivering: 1'b0,
      mark_age: MARK_NONE,
      hunt_bits: '0,
      hunt_units: '0,
      score_age: MARK_NONE,
      flip_pending: 1'b0,
      confirm_count: CONFIRM_SCORES,
      burst_codeword: '0
  };

  localparam logic [BIT_COUNT_BITS-1:0] CODEWORD_END = BIT_COUNT_BITS'(CODEWORD_BITS - 9);

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic           valid_s0;
  svk_bit_item_t  item_s0;
  carrier_index_t carrier_s0;
  logic           current_s0;
  logic           consume_s0;
  logic           emit_s0;
  logic           emit_possible_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else if (viterbi_framer_ready) begin
      valid_s0 <= viterbi_framer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (viterbi_framer_ready && viterbi_framer_valid) begin
      item_s0 <= viterbi_framer_item;
    end
  end

  assign carrier_s0 = item_s0.tag.carrier[CARRIER_INDEX_BITS-1:0];
  assign current_s0 = valid_s0 && regs_state[carrier_s0].enable &&
                      (regs_state[carrier_s0].epoch == item_s0.tag.epoch) &&
                      !regs_restart[carrier_s0];

  // A bit that may complete a delivered byte waits for room in the byte
  // queue. The hold looks at the bit's position only, which keeps the sync
  // decision off the path to every context write enable.
  assign consume_s0 = valid_s0 && (!emit_possible_s0 || sync_queue_ready);
  assign viterbi_framer_ready = !valid_s0 || consume_s0;

  // ==========================================================================
  // Per-bit context update
  // ==========================================================================
  svk_framer_sync_context_t [  NUM_CARRIERS-1:0] contexts;
  svk_framer_sync_context_t                      context_stored;
  svk_framer_sync_context_t                      context_now;
  svk_framer_sync_context_t                      context_next;

  logic                     [               7:0] window;
  logic                     [               7:0] carrier_window;
  logic                                          window_is_sync;
  logic                                          window_is_inverted;
  logic                     [BIT_COUNT_BITS-1:0] count_next;
  logic                     [BIT_COUNT_BITS-1:0] search_next;
  logic                     [BIT_COUNT_BITS-1:0] standby_count_next;
  logic                     [BIT_COUNT_BITS-1:0] mark_age;
  logic                                          locked;
  logic                                          confirmed;
  logic                                          confirmed_next;
  logic                                          flywheel_due;
  logic                                          standby_due;
  logic                                          head_due;
  logic                                          at_sync;
  logic                                          sync_now;
  logic                                          byte_done;
  logic                     [               3:0] hits_needed;
  logic                     [               3:0] misses_needed;
  logic                     [  TIMEOUT_BITS-1:0] timeout_units;
  logic                                          lock_lost;
  logic                                          enter;
  logic                                          promote;
  logic                                          demote;
  logic                                          takeover;
  logic                                          confirm_reached;
  logic                                          flip_due;
  logic                                          flip_reached;
  logic                                          scored;
  logic                                          flip_held;
  logic                                          burst_carrier;
  logic                                          burst_open;
  logic                                          burst_dropped;
  logic                                          burst_codeword_end;
  logic                                          sync_error;

  logic                                          hunt_head_valid;
  svk_framer_hunt_entry_t                        hunt_head;
  logic                                          hunt_full;
  logic                                          hunt_push;
  svk_framer_hunt_entry_t                        hunt_push_entry;
  logic                                          hunt_overflow;

  svk_framer_candidate_t                         candidate_now;
  svk_framer_candidate_t                         candidate_next;
  svk_framer_candidate_t                         candidate_fresh;
  svk_framer_candidate_t                         candidate_grown;
  logic                     [               7:0] candidate_window;
  logic                     [               2:0] slot;
  logic                     [               7:0] expected;
  logic                                          hit;
  logic                                          slip;
  logic                                          abandon;
  logic                                          slip_counted;
  logic                                          resolution_open;
  logic                                          carrier_pending;
  logic                                          standby_pending;
  logic                     [               7:0] sync_value;
  logic                                          search_start;
  logic                                          head_scored;
  logic                     [               4:0] hits_total;
  logic                                          hits_reached;
  logic                                          reach;

  // Bursts
  assign burst_carrier = regs_config[carrier_s0].burst_mode;
  assign burst_open = burst_carrier && item_s0.burst_start;
  assign context_stored = contexts[carrier_s0];
  assign burst_dropped = burst_carrier && !burst_open &&
                         ((context_stored.state == SYNC_HUNT) ||
                          (context_stored.burst_codeword == regs_config[carrier_s0].burst_packets));
  assign burst_codeword_end = burst_carrier && (context_now.state == SYNC_LOCK) &&
                              (context_now.bit_count == CODEWORD_END);

  always_comb begin
    context_now = burst_open ? BURST_OPEN : context_stored;
    hits_needed   = (regs_config[carrier_s0].framer_hits == '0) ? 4'd1 :
                                                                   regs_config[carrier_s0].framer_hits;
    misses_needed = (regs_config[carrier_s0].framer_misses == '0) ? 4'd1 :
                                                                     regs_config[carrier_s0].framer_misses;
    timeout_units = regs_config[carrier_s0].framer_map_timeout;

    // The window holds the bits as received and every reader applies one flag
    window = {context_now.window[6:0], item_s0.data};
    carrier_window = window ^ {8{context_now.candidate.invert}};
    window_is_sync = (window == SYNC_BYTE) || (window == SYNC_BYTE_INVERTED);
    window_is_inverted = (carrier_window == SYNC_BYTE_INVERTED);
    count_next = (context_now.bit_count == LAST_BIT) ? '0 : context_now.bit_count + 1'b1;
    search_next = (context_now.search_count == LAST_BIT) ? '0 : context_now.search_count + 1'b1;
    standby_count_next = (context_now.standby.bit_count == LAST_BIT) ?
                         '0 : context_now.standby.bit_count + 1'b1;

    // Bits since the last mark, held at one period
    if (item_s0.resolution_change) begin
      mark_age = '0;
    end else if (context_now.mark_age == MARK_NONE) begin
      mark_age = MARK_NONE;
    end else begin
      mark_age = context_now.mark_age + 1'b1;
    end

    // Sync positions of the flywheel, the standby and the head candidate.
    // Their positions differ, so at most one is due in a bit.
    locked = (context_now.state == SYNC_LOCK);
    confirmed = locked && (context_now.confirm_count == CONFIRM_SCORES);
    flywheel_due = locked && (context_now.bit_count == LAST_BIT);
    standby_due = context_now.standby.valid && (context_now.standby.bit_count == LAST_BIT);
    head_due = hunt_head_valid && (hunt_head.position == context_now.search_count);
    at_sync = flywheel_due || standby_due || head_due;
    byte_done = locked && (context_now.bit_count[2:0] == 3'd7);

    // The hold reads the stored context alone, which keeps the burst-open
    // select on the configuration port off the path to the ready output. The
    // first bit of a burst never emits, so it may only wait longer than it
    // needs. A standby at its sync position never emits.
    emit_possible_s0 = ((context_stored.state == SYNC_LOCK) &&
                        (context_stored.bit_count == LAST_BIT)) ||
                       (hunt_head_valid && (hunt_head.position == context_stored.search_count)) ||
                       ((context_stored.state == SYNC_LOCK) &&
                        (context_stored.bit_count[2:0] == 3'd7) && context_stored.delivering);
  end

  // ==========================================================================
  // Sync position of one candidate
  // ==========================================================================
  // The flywheel and the standby gather marks bit by bit, the queued
  // candidates through the mark age.
  always_comb begin
    carrier_pending = context_now.candidate.resolution_pending || item_s0.resolution_change;
    standby_pending = context_now.standby.candidate.resolution_pending || item_s0.resolution_change;

    unique case (1'b1)
      flywheel_due: candidate_now = context_now.candidate;
      standby_due:  candidate_now = context_now.standby.candidate;
      default:      candidate_now = hunt_head.candidate;
    endcase
    candidate_window = window ^ {8{candidate_now.invert}};
    resolution_open = candidate_now.resolution_pending ||
                      (head_due ? (mark_age != MARK_NONE) : item_s0.resolution_change);

    slot = candidate_now.group_slot + 1'b1;
    expected = (slot == '0) ? SYNC_BYTE_INVERTED : SYNC_BYTE;
    hit = candidate_now.group_known ? (candidate_window == expected) : window_is_sync;
    slip = candidate_now.group_known && (candidate_window == ~expected);
    sync_value = candidate_window;
    abandon = 1'b0;
    slip_counted = 1'b0;
    candidate_next = candidate_now;
    candidate_next.resolution_pending = resolution_open;

    // Polarity from two equal syncs in a row, which only the majority value gives
    if (!candidate_now.group_known && hit) begin
      if (!candidate_now.polarity_known) begin
        candidate_next.previous_inverted = (candidate_window == SYNC_BYTE_INVERTED);
        if ((candidate_window == SYNC_BYTE_INVERTED) == candidate_now.previous_inverted) begin
          candidate_next.polarity_known = 1'b1;
          if (candidate_window == SYNC_BYTE_INVERTED) begin
            candidate_next.invert = !candidate_now.invert;
            sync_value            = ~candidate_window;
          end
        end
      end else if (candidate_window == SYNC_BYTE_INVERTED) begin
        candidate_next.group_known     = 1'b1;
        candidate_next.group_confirmed = 1'b0;
        candidate_next.group_slot      = '0;
      end
    end

    // A group start holds only once a whole group has passed without a slip.
    // Two inversions inside one group can make a majority sync look like a
    // group start and the next sync look like a hit, so any earlier slip
    // drops the group phase and it is searched again.
    if (candidate_now.group_known) begin
      candidate_next.group_slot = slot;
      if (hit && (slot == '0)) begin
        candidate_next.group_confirmed = 1'b1;
      end
      if (slip) begin
        candidate_next.invert = !candidate_now.invert;
        sync_value            = ~candidate_window;
        slip_counted          = flywheel_due && !resolution_open;
        if (!candidate_now.group_confirmed) begin
          candidate_next.group_known = 1'b0;
          abandon                    = 1'b1;
        end
      end
      if (hit || slip) begin
        candidate_next.resolution_pending = 1'b0;
      end
    end

    // First sync byte of a new candidate
    candidate_fresh = CANDIDATE_RESET;
    candidate_fresh.hit_count = 4'd1;
    candidate_fresh.invert = context_now.candidate.invert;
    candidate_fresh.previous_inverted = window_is_inverted;

    // Hit counts stop at framer_hits
    search_start = !confirmed && !at_sync && window_is_sync;
    head_scored = head_due && (hit || slip);
    // One bit wider, because a held count of 15 scores again
    hits_total = head_due ? {1'b0, candidate_now.hit_count} + 5'd1 : 5'd1;
    hits_reached = hits_total >= {1'b0, hits_needed};

    // Beside a lock only a score at the candidate's own sync position reaches
    // framer_hits. At framer_hits 1 every random match would otherwise
    // displace an unproven lock at its first sync byte.
    reach = (head_scored || (search_start && !locked)) && hits_reached;
    candidate_grown = head_due ? candidate_next : candidate_fresh;
    candidate_grown.hit_count = hits_reached ? hits_needed : hits_total[3:0];
  end

  // ==========================================================================
  // Search, standby and flywheel
  // ==========================================================================
  always_comb begin
    context_next = context_now;
    context_next.window = window;
    context_next.bit_count = count_next;
    context_next.search_count = search_next;
    context_next.mark_age = mark_age;
    context_next.standby.bit_count = standby_count_next;

    // Marks gathered by the flywheel and the standby
    context_next.candidate.resolution_pending = carrier_pending;
    context_next.standby.candidate.resolution_pending = standby_pending;

    // A candidate at framer_hits locks from HUNT or over a flywheel that has
    // not scored since its lock bit, becomes the standby beside a proven
    // one, and otherwise waits in the queue with its count held. A displaced
    // flywheel that has reached no sync position yet waits as the standby,
    // in place of a standby that has not scored.
    enter = reach && (!locked || !context_now.proven);
    demote = enter && locked && (context_now.miss_count == '0) &&
             (!context_now.standby.valid || (context_now.standby.confirm_count == '0));
    promote = reach && !enter && !context_now.standby.valid;
    hunt_push = (head_scored || search_start) && !enter && !promote;
    hunt_push_entry.position = context_now.search_count;
    hunt_push_entry.candidate = candidate_grown;
    takeover = 1'b0;
    lock_lost = 1'b0;
    sync_error = 1'b0;
    emit_s0 = 1'b0;

    if (promote) begin
      context_next.standby.valid         = 1'b1;
      context_next.standby.bit_count     = '0;
      context_next.standby.confirm_count = '0;
      context_next.standby.candidate     = candidate_grown;
    end

    if (demote) begin
      context_next.standby.valid                        = 1'b1;
      context_next.standby.confirm_count                = '0;
      context_next.standby.candidate                    = context_now.candidate;
      context_next.standby.bit_count                    = count_next;
      context_next.standby.candidate.resolution_pending = carrier_pending;
    end

    // The standby counts its scores in a row as the flywheel does
    if (standby_due) begin
      if (hit || slip) begin
        context_next.standby.candidate = candidate_next;
        if (context_now.standby.confirm_count != CONFIRM_SCORES) begin
          context_next.standby.confirm_count = context_now.standby.confirm_count + 1'b1;
        end
      end else begin
        context_next.standby.valid = 1'b0;
      end
    end

    // A miss of the flywheel hands the lock to the standby if the flywheel
    // is unproven or would be lost, and that miss is not counted
    if (flywheel_due) begin
      context_next.candidate = candidate_next;
      if (hit || slip) begin
        context_next.miss_count = '0;
        context_next.proven     = 1'b1;
      end else if (burst_carrier) begin
        sync_error = 1'b1;
      end else if (context_now.miss_count + 1'b1 >= misses_needed) begin
        takeover  = context_now.standby.valid;
        lock_lost = !context_now.standby.valid;
      end else begin
        takeover = context_now.standby.valid && !context_now.proven;
        context_next.miss_count = context_now.miss_count + 1'b1;
      end
      if (abandon) begin
        context_next.delivering = 1'b0;
      end

      // Two scores in a row confirm the lock
      if (context_now.confirm_count != CONFIRM_SCORES) begin
        context_next.confirm_count = (hit || slip) ? context_now.confirm_count + 1'b1 : '0;
      end
    end

    if (lock_lost) begin
      context_next.state      = SYNC_HUNT;
      context_next.delivering = 1'b0;
    end

    if (takeover) begin
      context_next.candidate                    = context_now.standby.candidate;
      context_next.candidate.resolution_pending = standby_pending;
      context_next.bit_count                    = standby_count_next;
      context_next.miss_count                   = '0;
      context_next.proven                       = (context_now.standby.confirm_count != '0);
      context_next.confirm_count                = context_now.standby.confirm_count;
      context_next.delivering                   = 1'b0;
      context_next.standby.valid                = 1'b0;
    end

    // Lock entry, from HUNT or over an unproven flywheel
    if (enter) begin
      context_next.state         = SYNC_LOCK;
      context_next.candidate     = candidate_grown;
      context_next.bit_count     = '0;
      context_next.miss_count    = '0;
      context_next.proven        = 1'b0;
      context_next.confirm_count = '0;
      context_next.delivering    = 1'b0;
    end

    if (context_next.state == SYNC_HUNT) begin
      context_next.candidate.resolution_pending = 1'b0;
      context_next.proven                       = 1'b0;
    end

    // Delivery starts on a group-start sync in lock
    sync_now = enter || (flywheel_due && !takeover);
    if (sync_now) begin
      if (context_next.state == SYNC_LOCK && context_next.candidate.group_known &&
          context_next.candidate.group_slot == '0) begin
        context_next.delivering = 1'b1;
      end
      emit_s0 = context_next.delivering;
    end else begin
      emit_s0 = byte_done && context_now.delivering && !takeover;
    end

    // Map timeout counted in codeword lengths of bits out of confirmed lock.
    // A flip that falls due waits while the carrier has scored within the
    // last period, because a candidate or lock that keeps scoring may be on
    // the right map. A false lock must not restart the count, or frequent
    // false locks at low framer_hits would hold the flip off for ever.
    scored = at_sync && (hit || slip);
    flip_held = scored || (context_now.score_age < LAST_BIT);
    flip_reached = context_now.flip_pending;
    context_next.score_age = scored ? '0 :
                             (context_now.score_age == MARK_NONE) ? MARK_NONE :
                                                                    context_now.score_age + 1'b1;
    if (context_now.flip_pending) begin
      context_next.hunt_bits  = '0;
      context_next.hunt_units = '0;
    end else if (context_now.hunt_bits == LAST_BIT) begin
      context_next.hunt_bits = '0;
      if (timeout_units != '0 && context_now.hunt_units + 1'b1 >= timeout_units) begin
        context_next.hunt_units = '0;
        flip_reached            = 1'b1;
      end else begin
        context_next.hunt_units = context_now.hunt_units + 1'b1;
      end
    end else begin
      context_next.hunt_bits = context_now.hunt_bits + 1'b1;
    end
    flip_due = flip_reached && !flip_held;
    context_next.flip_pending = flip_reached && flip_held;

    // Confirmation ends the search and the standby
    confirmed_next = (context_next.state == SYNC_LOCK) &&
                     (context_next.confirm_count == CONFIRM_SCORES);
    confirm_reached = confirmed_next && !confirmed;
    if (confirmed_next) begin
      context_next.hunt_bits     = '0;
      context_next.hunt_units    = '0;
      context_next.score_age     = MARK_NONE;
      context_next.flip_pending  = 1'b0;
      context_next.standby.valid = 1'b0;
      flip_due                   = 1'b0;
    end

    // Burst path. Bits past the last codeword and bits between bursts are
    // dropped, and only the burst's last bit still acts on them, by ending lock.
    if (burst_carrier) begin
      hunt_push       = 1'b0;
      confirm_reached = 1'b0;
      flip_due        = 1'b0;
      if (burst_codeword_end) begin
        context_next.burst_codeword = context_now.burst_codeword + 1'b1;
        if (context_now.burst_codeword + 1'b1 == regs_config[carrier_s0].burst_packets) begin
          context_next.delivering = 1'b0;
        end
      end
      if (burst_dropped) begin
        context_next = context_stored;
        sync_error   = 1'b0;
        emit_s0      = 1'b0;
      end
      if (item_s0.burst_last) begin
        context_next.state  = SYNC_HUNT;
        context_next.proven = 1'b0;
      end
    end

    hunt_overflow = hunt_push && hunt_full;
    emit_s0 = emit_s0 && current_s0;
  end

  always_comb begin
    sync_queue_item             = '0;
    sync_queue_item.tag         = item_s0.tag;
    sync_queue_item.data        = sync_now ? sync_value : carrier_window;
    sync_queue_item.sync        = sync_now;
    sync_queue_item.group_start = sync_now && (context_next.candidate.group_slot == '0);
    sync_queue_item.start       = sync_now && (enter || !context_now.delivering);
    sync_queue_item.burst       = burst_carrier;
  end

  assign sync_queue_valid = valid_s0 && emit_s0;

  // ==========================================================================
  // Candidate queues
  // ==========================================================================
  logic                    context_write;
  logic [NUM_CARRIERS-1:0] hunt_flush;

  assign context_write = consume_s0 && current_s0;

  always_comb begin
    hunt_flush = regs_restart;
    if (context_write && confirm_reached) begin
      hunt_flush[carrier_s0] = 1'b1;
    end
  end

  svk_framer_hunt_queue #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_hunt (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (hunt_flush),
      .operate   (context_write),
      .carrier   (carrier_s0),
      .pop       (head_due),
      .push      (hunt_push),
      .push_entry(hunt_push_entry),
      .head_valid(hunt_head_valid),
      .head_entry(hunt_head),
      .full      (hunt_full)
  );
  // ==========================================================================
  // Context store
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        contexts[carrier] <= CONTEXT_RESET;
      end
    end else begin
      if (context_write) begin
        contexts[carrier_s0] <= context_next;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          contexts[carrier] <= CONTEXT_RESET;
        end
      end
    end
  end

  // ==========================================================================
  // Status and events
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_resolver_flip      <= '0;
      framer_regs_sync_loss     <= '0;
      framer_regs_polarity_slip <= '0;
      framer_regs_hunt_overflow <= '0;
      framer_regs_sync_error    <= '0;
    end else begin
      framer_resolver_flip      <= '0;
      framer_regs_sync_loss     <= '0;
      framer_regs_polarity_slip <= '0;
      framer_regs_hunt_overflow <= '0;
      framer_regs_sync_error    <= '0;
      if (context_write) begin
        framer_resolver_flip[carrier_s0]      <= flip_due;
        framer_regs_sync_loss[carrier_s0]     <= lock_lost;
        framer_regs_polarity_slip[carrier_s0] <= slip_counted && !burst_dropped;
        framer_regs_hunt_overflow[carrier_s0] <= hunt_overflow;
        framer_regs_sync_error[carrier_s0]    <= sync_error;
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      framer_regs_lock[carrier] = (contexts[carrier].state == SYNC_LOCK);
    end
  end

  assign sync_holding     = valid_s0;
  assign sync_holding_tag = item_s0.tag;

endmodule

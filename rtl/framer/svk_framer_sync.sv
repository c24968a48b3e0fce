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

    output logic     sync_holding,
    output svk_tag_t sync_holding_tag
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam logic [BIT_COUNT_BITS-1:0] LAST_BIT = BIT_COUNT_BITS'(CODEWORD_BITS - 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  localparam svk_framer_sync_context_t CONTEXT_RESET = '{
      state: SYNC_HUNT,
      window: '0,
      bit_count: '0,
      hit_count: '0,
      miss_count: '0,
      invert: 1'b0,
      polarity_known: 1'b0,
      previous_inverted: 1'b0,
      group_known: 1'b0,
      group_confirmed: 1'b0,
      group_slot: '0,
      delivering: 1'b0,
      resolution_pending: 1'b0,
      hunt_bits: '0,
      hunt_units: '0
  };

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic           valid_s0;
  svk_bit_item_t  item_s0;
  carrier_index_t carrier_s0;
  logic           current_s0;
  logic           consume_s0;
  logic           emit_s0;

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

  // A bit that completes a delivered byte waits for room in the byte queue
  assign consume_s0 = valid_s0 && (!emit_s0 || sync_queue_ready);
  assign viterbi_framer_ready = !valid_s0 || consume_s0;

  // ==========================================================================
  // Per-bit context update
  // ==========================================================================
  svk_framer_sync_context_t [  NUM_CARRIERS-1:0] contexts;
  svk_framer_sync_context_t                      context_now;
  svk_framer_sync_context_t                      context_next;

  logic                     [               7:0] window;
  logic                                          window_is_sync;
  logic                                          window_is_inverted;
  logic                     [BIT_COUNT_BITS-1:0] count_next;
  logic                                          at_sync;
  logic                                          byte_done;
  logic                     [               2:0] slot;
  logic                     [               7:0] expected;
  logic                                          hit;
  logic                                          slip;
  logic                     [               7:0] sync_value;
  logic                     [               3:0] hits_needed;
  logic                     [               3:0] misses_needed;
  logic                     [  TIMEOUT_BITS-1:0] timeout_units;
  logic                                          lock_lost;
  logic                                          slip_counted;
  logic                                          flip_due;
  logic                                          resolution_open;

  always_comb begin
    context_now = contexts[carrier_s0];
    context_next = context_now;
    hits_needed   = (regs_config[carrier_s0].framer_hits == '0) ? 4'd1 :
                                                                   regs_config[carrier_s0].framer_hits;
    misses_needed = (regs_config[carrier_s0].framer_misses == '0) ? 4'd1 :
                                                                     regs_config[carrier_s0].framer_misses;
    timeout_units = regs_config[carrier_s0].framer_map_timeout;

    // A re-resolution leaves the polarity open until a sync byte shows it.
    // HUNT ignores the mark, because polarity is found again after HUNT.
    resolution_open = context_now.resolution_pending ||
                      (item_s0.resolution_change && (context_now.state != SYNC_HUNT));
    context_next.resolution_pending = resolution_open;

    window = {context_now.window[6:0], item_s0.data ^ context_now.invert};
    context_next.window = window;
    window_is_sync = (window == SYNC_BYTE) || (window == SYNC_BYTE_INVERTED);
    window_is_inverted = (window == SYNC_BYTE_INVERTED);

    count_next = (context_now.bit_count == LAST_BIT) ? '0 : context_now.bit_count + 1'b1;
    at_sync = (context_now.state != SYNC_HUNT) && (context_now.bit_count == LAST_BIT);
    byte_done = (context_now.state != SYNC_HUNT) && (context_now.bit_count[2:0] == 3'd7);
    slot = context_now.group_slot + 1'b1;
    expected = (slot == '0) ? SYNC_BYTE_INVERTED : SYNC_BYTE;
    hit = context_now.group_known ? (window == expected) : window_is_sync;
    slip = context_now.group_known && (window == ~expected);
    sync_value = window;
    lock_lost = 1'b0;
    slip_counted = 1'b0;
    emit_s0 = 1'b0;
    context_next.bit_count = count_next;

    unique case (context_now.state)
      SYNC_HUNT: begin
        if (window_is_sync) begin
          context_next.state             = (hits_needed == 4'd1) ? SYNC_LOCK : SYNC_VERIFY;
          context_next.bit_count         = '0;
          context_next.hit_count         = 4'd1;
          context_next.miss_count        = '0;
          context_next.polarity_known    = 1'b0;
          context_next.previous_inverted = window_is_inverted;
          context_next.group_known       = 1'b0;
          context_next.delivering        = 1'b0;
        end
      end

      default: begin
        if (at_sync) begin
          // Polarity from two equal syncs in a row, which only the majority value gives
          if (!context_now.group_known && hit) begin
            if (!context_now.polarity_known) begin
              context_next.previous_inverted = window_is_inverted;
              if (window_is_inverted == context_now.previous_inverted) begin
                context_next.polarity_known = 1'b1;
                if (window_is_inverted) begin
                  context_next.invert = !context_next.invert;
                  sync_value          = ~window;
                end
              end
            end else if (window_is_inverted) begin
              context_next.group_known     = 1'b1;
              context_next.group_confirmed = 1'b0;
              context_next.group_slot      = '0;
            end
          end

          // A group start holds only if the next sync is a majority one. Two
          // minority values in a row mean that the first was a majority sync
          // after an inversion, so the group phase is searched again.
          if (context_now.group_known) begin
            context_next.group_slot = slot;
            if (hit) begin
              context_next.group_confirmed = 1'b1;
            end
            if (slip) begin
              context_next.invert = !context_next.invert;
              sync_value          = ~window;
              slip_counted        = (context_now.state == SYNC_LOCK) && !resolution_open;
              if (!context_now.group_confirmed) begin
                context_next.group_known = 1'b0;
                context_next.delivering  = 1'b0;
              end
            end
            if (hit || slip) begin
              context_next.resolution_pending = 1'b0;
            end
          end

          if (context_now.state == SYNC_VERIFY) begin
            if (hit || slip) begin
              context_next.hit_count = context_now.hit_count + 1'b1;
              if (context_now.hit_count + 1'b1 >= hits_needed) begin
                context_next.state      = SYNC_LOCK;
                context_next.miss_count = '0;
              end
            end else begin
              context_next.state = SYNC_HUNT;
            end
          end else if (hit || slip) begin
            context_next.miss_count = '0;
          end else if (context_now.miss_count + 1'b1 >= misses_needed) begin
            context_next.state      = SYNC_HUNT;
            context_next.delivering = 1'b0;
            lock_lost               = 1'b1;
          end else begin
            context_next.miss_count = context_now.miss_count + 1'b1;
          end

          // Delivery starts on a group-start sync in lock
          if (context_next.state == SYNC_LOCK && context_next.group_known &&
              context_next.group_slot == '0) begin
            context_next.delivering = 1'b1;
          end
          emit_s0 = context_next.delivering;
        end else begin
          emit_s0 = byte_done && context_now.delivering;
        end
      end
    endcase

    if (context_next.state == SYNC_HUNT) begin
      context_next.resolution_pending = 1'b0;
    end

    // Map timeout counted in codeword lengths of bits out of lock
    flip_due = 1'b0;
    if (context_next.state == SYNC_LOCK) begin
      context_next.hunt_bits  = '0;
      context_next.hunt_units = '0;
    end else if (context_now.hunt_bits == LAST_BIT) begin
      context_next.hunt_bits = '0;
      if (timeout_units != '0 && context_now.hunt_units + 1'b1 >= timeout_units) begin
        context_next.hunt_units = '0;
        flip_due                = 1'b1;
      end else begin
        context_next.hunt_units = context_now.hunt_units + 1'b1;
      end
    end else begin
      context_next.hunt_bits = context_now.hunt_bits + 1'b1;
    end

    emit_s0 = emit_s0 && current_s0;
  end

  always_comb begin
    sync_queue_item             = '0;
    sync_queue_item.tag         = item_s0.tag;
    sync_queue_item.data        = at_sync ? sync_value : window;
    sync_queue_item.sync        = at_sync;
    sync_queue_item.group_start = at_sync && (context_next.group_slot == '0);
    sync_queue_item.start       = at_sync && !context_now.delivering;
  end

  assign sync_queue_valid = valid_s0 && emit_s0;

  // ==========================================================================
  // Context store
  // ==========================================================================
  logic context_write;

  assign context_write = consume_s0 && current_s0;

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
    end else begin
      framer_resolver_flip      <= '0;
      framer_regs_sync_loss     <= '0;
      framer_regs_polarity_slip <= '0;
      if (context_write) begin
        framer_resolver_flip[carrier_s0]      <= flip_due;
        framer_regs_sync_loss[carrier_s0]     <= lock_lost;
        framer_regs_polarity_slip[carrier_s0] <= slip_counted;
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

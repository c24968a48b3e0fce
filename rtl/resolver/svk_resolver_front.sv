// ============================================================================
// svk_resolver_front.sv : code bit split, hard histories and syndromes
// ============================================================================

module svk_resolver_front
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH = 4,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input  logic           carrier_resolver_valid,
    output logic           carrier_resolver_ready,
    input  svk_soft_item_t carrier_resolver_item,

    input  logic                                       pipeline_advance,
    output logic                                       front_count_read,
    output logic              [CARRIER_INDEX_BITS-1:0] front_count_carrier,
    output logic              [        PHASE_BITS-1:0] front_count_phase,
    output svk_resolver_bit_t                          front_select_bit_s1,

    output logic [NUM_CARRIERS-1:0] front_regs_idle
);

  // ==========================================================================
  // Symbol FIFO
  // ==========================================================================
  svk_soft_item_t                                                 fifo_item;
  logic                                                           fifo_valid;
  logic                                                           fifo_push_ready;
  logic                                                           fifo_push;
  logic                                                           fifo_pop;
  logic           [ SYMBOL_LEVEL_BITS-1:0]                        fifo_level;
  logic           [CARRIER_INDEX_BITS-1:0]                        push_carrier;
  logic           [CARRIER_INDEX_BITS-1:0]                        pop_carrier;
  logic                                                           push_old;
  logic                                                           pop_stale;
  logic           [      NUM_CARRIERS-1:0][SYMBOL_LEVEL_BITS-1:0] queued_count;
  logic           [      NUM_CARRIERS-1:0][SYMBOL_LEVEL_BITS-1:0] stale_count;

  svk_fifo #(
      .WIDTH($bits(svk_soft_item_t)),
      .DEPTH(SYMBOL_FIFO_DEPTH)
  ) u_symbols (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(carrier_resolver_valid),
      .push_ready(fifo_push_ready),
      .push_data (carrier_resolver_item),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_item),
      .level     (fifo_level)
  );

  // Ready is the FIFO level compare alone
  assign carrier_resolver_ready = fifo_push_ready;
  assign fifo_push = carrier_resolver_valid && fifo_push_ready;
  assign push_carrier = CARRIER_INDEX_BITS'(carrier_resolver_item.tag.carrier);
  assign pop_carrier = CARRIER_INDEX_BITS'(fifo_item.tag.carrier);
  assign push_old = (carrier_resolver_item.tag.epoch != regs_state[push_carrier].epoch);

  // The FIFO keeps order, so the entries of c queued at its restart are the
  // next ones of c to leave. Counting them marks a stale symbol without a
  // search, also where the two-bit epoch has wrapped.
  assign pop_stale = (stale_count[pop_carrier] != '0) || regs_restart[pop_carrier];

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_queued
    logic push_here;
    logic pop_here;
    logic pop_stale_here;

    assign push_here = fifo_push && (push_carrier == CARRIER_INDEX_BITS'(c));
    assign pop_here = fifo_pop && (pop_carrier == CARRIER_INDEX_BITS'(c));
    assign pop_stale_here = pop_here && (stale_count[c] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_count[c] <= '0;
        stale_count[c]  <= '0;
      end else begin
        if (push_here != pop_here) begin
          queued_count[c] <= push_here ? queued_count[c] + 1'b1 : queued_count[c] - 1'b1;
        end
        if (regs_restart[c]) begin
          stale_count[c] <= queued_count[c] + SYMBOL_LEVEL_BITS'(push_here) -
                            SYMBOL_LEVEL_BITS'(pop_here);
        end else if ((push_here && push_old) != pop_stale_here) begin
          stale_count[c] <= pop_stale_here ? stale_count[c] - 1'b1 : stale_count[c] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Symbol register, one code bit leaves per clock
  // ==========================================================================
  logic                                    item_valid;
  svk_soft_item_t                          item;
  logic                                    item_stale;
  logic           [         SLOT_BITS-1:0] item_slot;
  logic           [CARRIER_INDEX_BITS-1:0] item_carrier;
  logic                                    item_current;
  logic                                    item_live;
  logic                                    item_bpsk;
  logic                                    item_8psk;
  logic           [         SLOT_BITS-1:0] item_symbol_last_slot;
  logic           [         SLOT_BITS-1:0] item_last_slot;
  logic                                    item_last_bit;
  logic                                    item_leave;
  logic                                    bit_fire;
  logic                                    burst_accept;
  logic                                    burst_first_bit;
  logic                                    burst_last_bit;

  assign item_carrier = CARRIER_INDEX_BITS'(item.tag.carrier);
  assign item_current  = regs_state[item_carrier].enable && !regs_restart[item_carrier] &&
                         !item_stale &&
                         (regs_state[item_carrier].epoch == item.tag.epoch);
  assign item_bpsk = (regs_config[item_carrier].modulation == MOD_BPSK);
  assign item_8psk = (regs_config[item_carrier].modulation == MOD_8PSK);
  assign item_symbol_last_slot = item_bpsk ? 2'd0 : item_8psk ? 2'd2 : 2'd1;
  assign item_last_bit = (item_slot == item_last_slot);
  assign item_live = item_current && burst_accept;
  assign bit_fire = item_valid && item_live && pipeline_advance;

  // A stale symbol leaves without a code bit, and the next one follows at once
  assign item_leave = !item_valid || !item_live || (bit_fire && item_last_bit);
  assign fifo_pop = fifo_valid && item_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
      item_stale <= 1'b0;
      item_slot  <= '0;
    end else if (item_leave) begin
      item_valid <= fifo_valid;
      item_stale <= pop_stale;
      item_slot  <= '0;
    end else if (bit_fire) begin
      item_slot <= item_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      item <= fifo_item;
    end
  end

  svk_resolver_burst #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_burst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_config          (regs_config),
      .regs_restart         (regs_restart),
      .item_carrier         (item_carrier),
      .item_burst_start     (item.burst_start),
      .item_burst_end       (item.burst_end),
      .item_slot            (item_slot),
      .item_symbol_last_slot(item_symbol_last_slot),
      .bit_fire             (bit_fire),
      .burst_accept         (burst_accept),
      .burst_last_slot      (item_last_slot),
      .burst_first_bit      (burst_first_bit),
      .burst_last_bit       (burst_last_bit)
  );

  // ==========================================================================
  // Per-carrier bit position and hard histories
  // ==========================================================================
  logic           [    NUM_CARRIERS-1:0][BIT_COUNT_BITS-1:0] bit_count;
  logic           [    NUM_CARRIERS-1:0][    PHASE_BITS-1:0] position_base;
  logic           [    NUM_CARRIERS-1:0][    CHECK_SPAN-1:0] history_direct;
  logic           [    NUM_CARRIERS-1:0][    CHECK_SPAN-1:0] history_swapped;
  logic           [    NUM_CARRIERS-1:0][    CHECK_SPAN-1:0] history_diagonal;
  logic           [    NUM_CARRIERS-1:0][    CHECK_SPAN-1:0] history_diagonal_swapped;
  logic           [    NUM_CARRIERS-1:0]                     history_full;
  logic           [    NUM_CARRIERS-1:0]                     window_complete;
  logic           [  BIT_COUNT_BITS-1:0]                     count_now;
  logic                                                      full_now;
  logic                                                      complete_now;

  svk_code_rate_e                                            rate;
  logic           [     LENGTH_BITS-1:0]                     length;
  logic           [                 3:0]                     window_log2;
  logic           [  BIT_COUNT_BITS-1:0]                     window_mask;
  logic           [  BIT_COUNT_BITS-1:0]                     window_position;
  logic           [      PHASE_BITS-1:0]                     position;
  logic           [      PHASE_BITS-1:0]                     position_next;
  logic           [      PHASE_BITS-1:0]                     phase;
  logic           [       SLOT_BITS-1:0]                     slot_swapped;
  logic                                                      direct_bit;
  logic                                                      swapped_bit;
  logic                                                      diagonal_bit;
  logic                                                      diagonal_swapped_bit;
  logic           [      CHECK_SPAN-1:0]                     direct_next;
  logic           [      CHECK_SPAN-1:0]                     swapped_next;
  logic           [      CHECK_SPAN-1:0]                     diagonal_next;
  logic           [      CHECK_SPAN-1:0]                     diagonal_swapped_next;
  logic           [      CHECK_SPAN-1:0]                     mask;
  logic                                                      rail_parity;
  logic                                                      syndrome_direct;
  logic                                                      syndrome_swapped;
  logic                                                      syndrome_diagonal;
  logic                                                      syndrome_diagonal_swapped;
  logic           [SLOTS_PER_TRIPLE-1:0]                     residue_parity;
  logic           [SLOTS_PER_TRIPLE-1:0]                     slot_parity;
  logic           [            MAPS-1:0]                     syndrome_qpsk;
  logic           [            MAPS-1:0]                     syndrome_8psk;
  logic           [            MAPS-1:0]                     syndrome;

  assign rate = regs_config[item_carrier].code_rate;
  assign length = period_length(rate);
  assign window_log2 = (regs_config[item_carrier].resolver_window_log2 < 4'(MIN_WINDOW_LOG2)) ?
                       4'(MIN_WINDOW_LOG2) : regs_config[item_carrier].resolver_window_log2;
  assign window_mask = BIT_COUNT_BITS'((16'd1 << window_log2) - 16'd1);
  // A burst restarts the count, windows and history at its first code bit
  assign count_now = burst_first_bit ? '0 : bit_count[item_carrier];
  assign full_now = !burst_first_bit && history_full[item_carrier];
  assign complete_now = !burst_first_bit && window_complete[item_carrier];
  assign window_position = count_now & window_mask;
  assign position = burst_first_bit ? '0 : position_base[item_carrier];
  assign position_next = (LENGTH_BITS'(position) == length - 1'b1) ? '0 : position + 1'b1;

  // The check ends on position 1, so phase p completes a period where (n + p) mod L = 1
  assign phase = (position <= PHASE_BITS'(CHECK_END)) ? PHASE_BITS'(CHECK_END) - position :
                 PHASE_BITS'(length + LENGTH_BITS'(CHECK_END) - LENGTH_BITS'(position));

  // BPSK fills the direct history from I alone. The swapped histories take
  // the first two slots of a triple in the other order. The diagonal ones
  // read T45 and stay unused except for 8PSK.
  assign slot_swapped = (item_slot == 2'd0) ? 2'd1 : (item_slot == 2'd1) ? 2'd0 : item_slot;
  assign direct_bit = item.soft_values[SOFT_SLOT_T0+32'(item_slot)][SOFT_WIDTH-1];
  assign swapped_bit = item.soft_values[SOFT_SLOT_T0+32'(slot_swapped)][SOFT_WIDTH-1];
  assign diagonal_bit = item.soft_values[SOFT_SLOT_T45+32'(item_slot)][SOFT_WIDTH-1];
  assign diagonal_swapped_bit = item.soft_values[SOFT_SLOT_T45+32'(slot_swapped)][SOFT_WIDTH-1];
  assign direct_next = {history_direct[item_carrier][CHECK_SPAN-2:0], direct_bit};
  assign swapped_next = {history_swapped[item_carrier][CHECK_SPAN-2:0], swapped_bit};
  assign diagonal_next = {history_diagonal[item_carrier][CHECK_SPAN-2:0], diagonal_bit};
  assign diagonal_swapped_next = {
    history_diagonal_swapped[item_carrier][CHECK_SPAN-2:0], diagonal_swapped_bit
  };

  assign mask = check_mask(rate);
  assign rail_parity = !item_bpsk && check_rail_parity(rate);
  assign syndrome_direct = ^(direct_next & mask);
  assign syndrome_swapped = ^(swapped_next & mask);
  assign syndrome_diagonal = ^(diagonal_next & mask);
  assign syndrome_diagonal_swapped = ^(diagonal_swapped_next & mask);

  always_comb begin
    syndrome_qpsk                  = '0;
    syndrome_qpsk[MAP_IDENTITY]    = syndrome_direct;
    syndrome_qpsk[MAP_ROTATE]      = syndrome_swapped ^ rail_parity;
    syndrome_qpsk[MAP_SWAP]        = syndrome_swapped;
    syndrome_qpsk[MAP_SWAP_ROTATE] = syndrome_direct ^ rail_parity;
  end

  // Slot k of an earlier symbol sits at tap distances of (slot - k) mod 3
  assign residue_parity = check_residue_parity(rate);

  always_comb begin
    unique case (item_slot)
      2'd0:    slot_parity = {residue_parity[1], residue_parity[2], residue_parity[0]};
      2'd1:    slot_parity = {residue_parity[2], residue_parity[0], residue_parity[1]};
      default: slot_parity = {residue_parity[0], residue_parity[1], residue_parity[2]};
    endcase
  end

  always_comb begin
    for (int map = 0; map < MAPS; map++) begin
      logic source;
      logic [MAP_BITS-1:0] symmetry;
      symmetry = MAP_BITS'(map);
      unique case ({
        symmetry[0], symmetry[1]
      })
        2'b00:   source = syndrome_direct;
        2'b01:   source = syndrome_swapped;
        2'b10:   source = syndrome_diagonal;
        default: source = syndrome_diagonal_swapped;
      endcase
      syndrome_8psk[map] = source ^
          (^(symmetry_inversion(symmetry[3], symmetry[2:1]) & slot_parity));
    end
  end

  assign syndrome = item_8psk ? syndrome_8psk : syndrome_qpsk;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic fire_here;

    assign fire_here = bit_fire && (item_carrier == CARRIER_INDEX_BITS'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bit_count[c]       <= '0;
        position_base[c]   <= '0;
        history_full[c]    <= 1'b0;
        window_complete[c] <= 1'b0;
      end else if (regs_restart[c]) begin
        bit_count[c]       <= '0;
        position_base[c]   <= '0;
        history_full[c]    <= 1'b0;
        window_complete[c] <= 1'b0;
      end else if (fire_here) begin
        bit_count[c]       <= count_now + 1'b1;
        position_base[c]   <= position_next;
        history_full[c]    <= full_now || (count_now >= BIT_COUNT_BITS'(CHECK_SPAN - 2));
        window_complete[c] <= complete_now || (window_position == window_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (fire_here) begin
        history_direct[c]           <= direct_next;
        history_swapped[c]          <= swapped_next;
        history_diagonal[c]         <= diagonal_next;
        history_diagonal_swapped[c] <= diagonal_swapped_next;
      end
    end
  end

  // ==========================================================================
  // Count word read and the bit into the select stages
  // ==========================================================================
  svk_resolver_bit_t bit_s0;

  always_comb begin
    bit_s0 = '0;
    bit_s0.valid = bit_fire;
    bit_s0.carrier = item.tag.carrier;
    bit_s0.epoch = item.tag.epoch;
    bit_s0.phase = phase;
    bit_s0.syndrome = syndrome;
    bit_s0.counted = full_now;
    bit_s0.sweep = (window_position < BIT_COUNT_BITS'(length));
    bit_s0.sweep_first = (window_position == '0);
    bit_s0.sweep_last = (window_position == BIT_COUNT_BITS'(length - 1'b1));
    bit_s0.decide = complete_now && (window_position == BIT_COUNT_BITS'(length - 1'b1));
    bit_s0.slot = item_slot;
    bit_s0.modulation = regs_config[item_carrier].modulation;
    // QPSK pairs bits on even offsets only, and a burst starts at phase 0
    bit_s0.phase_allowed = regs_config[item_carrier].burst_mode ? (phase == '0) :
                           ((regs_config[item_carrier].modulation != MOD_QPSK) ||
                            (rate == RATE_2_3) || !phase[0]);
    bit_s0.symbol_first = (item_slot == '0);
    bit_s0.second = (item_slot == 2'd1);
    bit_s0.carrier_lock = item.carrier_lock;
    bit_s0.preload_parity = item.preload_parity;
    bit_s0.quarter_turn = item.quarter_turn && (item_slot == '0);
    bit_s0.position_base = position;
    bit_s0.soft_values = item.soft_values;
    bit_s0.burst_first = burst_first_bit;
    bit_s0.burst_last = burst_last_bit;
  end

  assign front_count_read    = bit_fire;
  assign front_count_carrier = item_carrier;
  assign front_count_phase   = phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_select_bit_s1 <= '0;
    end else if (pipeline_advance) begin
      front_select_bit_s1 <= bit_s0;
    end
  end

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  // Entries queued at a restart turn stale in its clock but are counted only
  // from the next one, so the restart clock reports them from the queue count
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_idle
    logic register_old;
    logic queue_old;

    assign register_old = item_valid && (item_carrier == CARRIER_INDEX_BITS'(c)) &&
                          (item_stale || (item.tag.epoch != regs_state[c].epoch));
    assign queue_old = (stale_count[c] != '0) || (regs_restart[c] && (queued_count[c] != '0));
    assign front_regs_idle[c] = !register_old && !queue_old;
  end

endmodule

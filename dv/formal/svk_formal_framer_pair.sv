// ============================================================================
// svk_formal_framer_pair.sv : framer sync and hunt state of two carriers
// ============================================================================

module svk_formal_framer_pair
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] lone_other_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] lone_other_state,
    input logic                [NUM_CARRIERS-1:0] lone_other_restart,
    input logic                                   bit_valid,
    input svk_bit_item_t                          bit_item,
    input logic                                   queue_ready
);

  localparam int unsigned HUNT_WORDS = NUM_CARRIERS * HUNT_DEPTH;
  localparam int unsigned HUNT_ADDRESS_BITS = $clog2(HUNT_WORDS);
  localparam int unsigned HUNT_SLOT_BITS = $clog2(HUNT_DEPTH);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;
  typedef logic [HUNT_ADDRESS_BITS-1:0] hunt_address_t;

  function automatic hunt_address_t hunt_address(input carrier_index_t carrier, input int slot);
    return hunt_address_t'({carrier, HUNT_SLOT_BITS'(slot)});
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Registers without reset or update start at any value and keep it
  carrier_index_t watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Both copies power up with the same candidate words for the watched
  // carrier, and the other carrier's words are free in each
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
      for (int slot = 0; slot < HUNT_DEPTH; slot++) begin
        assume (u_lone.u_hunt.u_entries.g_flop.memory[hunt_address(watched, slot)] ==
                u_shared.u_hunt.u_entries.g_flop.memory[hunt_address(watched, slot)]);
      end
    end
    assume (int'(watched) < NUM_CARRIERS);
    assume (bit_item.tag.carrier < CARRIER_BITS'(NUM_CARRIERS));
  end

  // The lone copy sees the watched carrier's settings and nothing of the other
  svk_carrier_config_t [NUM_CARRIERS-1:0] lone_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] lone_state;
  logic                [NUM_CARRIERS-1:0] lone_restart;

  always_comb begin
    lone_config           = lone_other_config;
    lone_config[watched]  = regs_config[watched];
    lone_state            = lone_other_state;
    lone_state[watched]   = regs_state[watched];
    lone_restart          = lone_other_restart;
    lone_restart[watched] = regs_restart[watched];
  end

  // ==========================================================================
  // Shared copy, every carrier, and lone copy, the watched carrier only
  // ==========================================================================
  logic                                shared_ready;
  logic                                shared_queue_valid;
  svk_framer_byte_t                    shared_queue_item;
  logic             [NUM_CARRIERS-1:0] shared_flip;
  logic             [NUM_CARRIERS-1:0] shared_lock;
  logic             [NUM_CARRIERS-1:0] shared_sync_loss;
  logic             [NUM_CARRIERS-1:0] shared_polarity_slip;
  logic             [NUM_CARRIERS-1:0] shared_hunt_overflow;
  logic             [NUM_CARRIERS-1:0] shared_sync_error;

  logic                                lone_valid;
  logic                                lone_ready;
  logic                                lone_queue_valid;
  svk_framer_byte_t                    lone_queue_item;
  logic             [NUM_CARRIERS-1:0] lone_flip;
  logic             [NUM_CARRIERS-1:0] lone_lock;
  logic             [NUM_CARRIERS-1:0] lone_sync_loss;
  logic             [NUM_CARRIERS-1:0] lone_polarity_slip;
  logic             [NUM_CARRIERS-1:0] lone_hunt_overflow;
  logic             [NUM_CARRIERS-1:0] lone_sync_error;

  // The lone copy gets the watched carrier's bits when the shared copy takes them
  assign lone_valid = bit_valid && shared_ready && bit_item.tag.carrier == CARRIER_BITS'(watched);

  svk_framer_sync #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_shared (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_config              (regs_config),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .viterbi_framer_valid     (bit_valid),
      .viterbi_framer_ready     (shared_ready),
      .viterbi_framer_item      (bit_item),
      .sync_queue_valid         (shared_queue_valid),
      .sync_queue_ready         (queue_ready),
      .sync_queue_item          (shared_queue_item),
      .framer_resolver_flip     (shared_flip),
      .framer_regs_lock         (shared_lock),
      .framer_regs_sync_loss    (shared_sync_loss),
      .framer_regs_polarity_slip(shared_polarity_slip),
      .framer_regs_hunt_overflow(shared_hunt_overflow),
      .framer_regs_sync_error   (shared_sync_error),
      .sync_holding             (),
      .sync_holding_tag         ()
  );

  svk_framer_sync #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_lone (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_config              (lone_config),
      .regs_state               (lone_state),
      .regs_restart             (lone_restart),
      .viterbi_framer_valid     (lone_valid),
      .viterbi_framer_ready     (lone_ready),
      .viterbi_framer_item      (bit_item),
      .sync_queue_valid         (lone_queue_valid),
      .sync_queue_ready         (queue_ready),
      .sync_queue_item          (lone_queue_item),
      .framer_resolver_flip     (lone_flip),
      .framer_regs_lock         (lone_lock),
      .framer_regs_sync_loss    (lone_sync_loss),
      .framer_regs_polarity_slip(lone_polarity_slip),
      .framer_regs_hunt_overflow(lone_hunt_overflow),
      .framer_regs_sync_error   (lone_sync_error),
      .sync_holding             (),
      .sync_holding_tag         ()
  );

  // ==========================================================================
  // Watched carrier's bits give the same result in both copies
  // ==========================================================================
  logic watched_bit;

  assign watched_bit = u_shared.valid_s0 && u_shared.carrier_s0 == watched;

  always_comb begin
    if (rst_n) begin
      assert (u_lone.valid_s0 == watched_bit);
      if (watched_bit) begin
        assert (lone_ready == shared_ready);
        assert (lone_queue_valid == shared_queue_valid);
        if (shared_queue_valid) begin
          assert (lone_queue_item == shared_queue_item);
        end
      end
      assert (lone_flip[watched] == shared_flip[watched] &&
              lone_lock[watched] == shared_lock[watched] &&
              lone_sync_loss[watched] == shared_sync_loss[watched] &&
              lone_polarity_slip[watched] == shared_polarity_slip[watched] &&
              lone_hunt_overflow[watched] == shared_hunt_overflow[watched] &&
              lone_sync_error[watched] == shared_sync_error[watched]);

      // Sync context and candidate queue of the watched carrier
      assert (u_lone.contexts[watched] == u_shared.contexts[watched]);
      assert (u_lone.u_hunt.heads_valid[watched] == u_shared.u_hunt.heads_valid[watched] &&
              u_lone.u_hunt.fetching[watched] == u_shared.u_hunt.fetching[watched] &&
              u_lone.u_hunt.read_pointers[watched] == u_shared.u_hunt.read_pointers[watched] &&
              u_lone.u_hunt.write_pointers[watched] == u_shared.u_hunt.write_pointers[watched] &&
              u_lone.u_hunt.stored[watched] == u_shared.u_hunt.stored[watched]);
      if (u_shared.u_hunt.heads_valid[watched]) begin
        assert (u_lone.u_hunt.heads[watched] == u_shared.u_hunt.heads[watched]);
      end

      // Supporting invariants: the input register and the candidate RAM pipeline
      if (watched_bit) begin
        assert (u_lone.item_s0 == u_shared.item_s0);
      end
      assert (u_lone.u_hunt.write_valid_s1 ==
              (u_shared.u_hunt.write_valid_s1 &&
               u_shared.u_hunt.write_address_s1[HUNT_ADDRESS_BITS-1:HUNT_SLOT_BITS] == watched));
      if (u_lone.u_hunt.write_valid_s1) begin
        assert (u_lone.u_hunt.write_address_s1 == u_shared.u_hunt.write_address_s1 &&
                u_lone.u_hunt.write_entry_s1 == u_shared.u_hunt.write_entry_s1);
      end
      assert (u_lone.u_hunt.read_valid_s1 ==
              (u_shared.u_hunt.read_valid_s1 && u_shared.u_hunt.read_carrier_s1 == watched));
      if (u_lone.u_hunt.read_valid_s1) begin
        assert (u_lone.u_hunt.read_address_s1 == u_shared.u_hunt.read_address_s1 &&
                u_lone.u_hunt.read_carrier_s1 == watched &&
                u_shared.u_hunt.read_address_s1[HUNT_ADDRESS_BITS-1:HUNT_SLOT_BITS] == watched);
      end
      assert (u_lone.u_hunt.read_valid_s2 ==
              (u_shared.u_hunt.read_valid_s2 && u_shared.u_hunt.read_carrier_s2 == watched));
      if (u_lone.u_hunt.read_valid_s2) begin
        assert (u_lone.u_hunt.read_carrier_s2 == watched &&
                u_lone.u_hunt.read_entry_s2 == u_shared.u_hunt.read_entry_s2);
      end
      if (u_shared.u_hunt.write_valid_s1) begin
        assert (u_shared.u_hunt.write_address_s1[HUNT_ADDRESS_BITS-1:HUNT_SLOT_BITS] <
                NUM_CARRIERS);
      end
    end

    // Reset leaves the candidate RAM alone
    for (int slot = 0; slot < HUNT_DEPTH; slot++) begin
      assert (u_lone.u_hunt.u_entries.g_flop.memory[hunt_address(watched, slot)] ==
              u_shared.u_hunt.u_entries.g_flop.memory[hunt_address(watched, slot)]);
    end
  end

endmodule

// ============================================================================
// svk_framer_sync_checker.sv : per-carrier sync and search state invariants
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_framer_sync_checker
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned SLOT_BITS          = $clog2(HUNT_DEPTH),
    localparam int unsigned LEVEL_BITS         = $clog2(HUNT_DEPTH + 1),
    localparam int unsigned ADDRESS_BITS       = $clog2(NUM_CARRIERS * HUNT_DEPTH)
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                     [      NUM_CARRIERS-1:0]                 regs_restart,
    input logic                                                              context_write,
    input logic                     [CARRIER_INDEX_BITS-1:0]                 carrier,
    input svk_framer_sync_context_t [      NUM_CARRIERS-1:0]                 contexts,
    input logic                     [      NUM_CARRIERS-1:0]                 flush,
    input logic                     [      NUM_CARRIERS-1:0]                 heads_valid,
    input svk_framer_hunt_entry_t   [      NUM_CARRIERS-1:0]                 heads,
    input logic                     [      NUM_CARRIERS-1:0]                 fetching,
    input logic                     [      NUM_CARRIERS-1:0][ SLOT_BITS-1:0] read_pointers,
    input logic                     [      NUM_CARRIERS-1:0][ SLOT_BITS-1:0] write_pointers,
    input logic                     [      NUM_CARRIERS-1:0][LEVEL_BITS-1:0] stored,
    input logic                                                              push_memory,
    input logic                                                              entry_write,
    input logic                     [      ADDRESS_BITS-1:0]                 entry_address,
    input logic                                                              refill_done,
    input logic                     [CARRIER_INDEX_BITS-1:0]                 refill_carrier
);

  // One spare bit, so the shift stays inside the operand at one carrier
  localparam int unsigned WIDE_ADDRESS_BITS = ADDRESS_BITS + 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // State one clock earlier
  // ==========================================================================
  svk_framer_sync_context_t [      NUM_CARRIERS-1:0]                 contexts_past;
  logic                     [      NUM_CARRIERS-1:0]                 heads_valid_past;
  svk_framer_hunt_entry_t   [      NUM_CARRIERS-1:0]                 heads_past;
  logic                     [      NUM_CARRIERS-1:0]                 fetching_past;
  logic                     [      NUM_CARRIERS-1:0][ SLOT_BITS-1:0] read_pointers_past;
  logic                     [      NUM_CARRIERS-1:0][ SLOT_BITS-1:0] write_pointers_past;
  logic                     [      NUM_CARRIERS-1:0][LEVEL_BITS-1:0] stored_past;
  logic                     [CARRIER_INDEX_BITS-1:0]                 carrier_past;

  always_ff @(posedge clk) begin
    contexts_past       <= contexts;
    heads_valid_past    <= heads_valid;
    heads_past          <= heads;
    fetching_past       <= fetching;
    read_pointers_past  <= read_pointers;
    write_pointers_past <= write_pointers;
    stored_past         <= stored;
    carrier_past        <= carrier;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A carrier's sync context and candidate queue change only for its own
  // bits, its own refill or its own flush
  for (genvar lane = 0; lane < NUM_CARRIERS; lane++) begin : g_lane
    localparam logic [CARRIER_INDEX_BITS-1:0] LANE = CARRIER_INDEX_BITS'(lane);

    a_context_own :
    assert property (!(context_write && carrier == LANE) && !regs_restart[lane] |=>
                     contexts[lane] == contexts_past[lane]);

    a_queue_own :
    assert property (!(context_write && carrier == LANE) &&
                     !(refill_done && refill_carrier == LANE) && !flush[lane] |=>
                     heads_valid[lane] == heads_valid_past[lane] &&
                     fetching[lane] == fetching_past[lane] &&
                     read_pointers[lane] == read_pointers_past[lane] &&
                     write_pointers[lane] == write_pointers_past[lane] &&
                     stored[lane] == stored_past[lane]);

    a_head_own :
    assert property (!(context_write && carrier == LANE) &&
                     !(refill_done && refill_carrier == LANE) |=>
                     heads[lane] == heads_past[lane]);

    // A standby stands beside an unconfirmed lock that is proven or has not
    // missed, and a confirmed lock holds no candidate
    a_standby_lock :
    assert property (contexts[lane].standby.valid |->
                     contexts[lane].state == SYNC_LOCK &&
                     contexts[lane].confirm_count != CONFIRM_SCORES &&
                     (contexts[lane].proven || contexts[lane].miss_count == '0));

    a_proven_lock :
    assert property (contexts[lane].proven |-> contexts[lane].state == SYNC_LOCK);

    a_confirmed_empty :
    assert property (contexts[lane].state == SYNC_LOCK &&
                     contexts[lane].confirm_count == CONFIRM_SCORES |->
                     !heads_valid[lane] && !fetching[lane] && stored[lane] == '0);
  end

  // A candidate word is written into the writing carrier's own part of the RAM
  a_entry_own :
  assert property (push_memory |=>
                   entry_write && (WIDE_ADDRESS_BITS'(entry_address) >> SLOT_BITS) ==
                   WIDE_ADDRESS_BITS'(carrier_past));

endmodule

bind svk_framer_sync svk_framer_sync_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_sync_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_restart  (regs_restart),
    .context_write (context_write),
    .carrier       (carrier_s0),
    .contexts      (contexts),
    .flush         (hunt_flush),
    .heads_valid   (u_hunt.heads_valid),
    .heads         (u_hunt.heads),
    .fetching      (u_hunt.fetching),
    .read_pointers (u_hunt.read_pointers),
    .write_pointers(u_hunt.write_pointers),
    .stored        (u_hunt.stored),
    .push_memory   (u_hunt.push_memory),
    .entry_write   (u_hunt.write_valid_s1),
    .entry_address (u_hunt.write_address_s1),
    .refill_done   (u_hunt.read_valid_s2),
    .refill_carrier(u_hunt.read_carrier_s2)
);

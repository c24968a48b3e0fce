// ============================================================================
// svk_framer_checker_hunt.sv : candidate queue and standby assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_framer_checker_hunt
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                     [      NUM_CARRIERS-1:0] flush,
    input logic                                              operate,
    input logic                     [CARRIER_INDEX_BITS-1:0] carrier,
    input logic                                              pop,
    input logic                                              push,
    input svk_framer_hunt_entry_t                            push_entry,
    input logic                                              head_valid,
    input svk_framer_hunt_entry_t                            head_entry,
    input logic                                              full,
    input logic                                              push_head,
    input logic                                              push_memory,
    input logic                     [      NUM_CARRIERS-1:0] overflow,
    // The checker reads a few fields of the context
    /* verilator lint_off UNUSEDSIGNAL */
    input svk_framer_sync_context_t                          context_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     [                   3:0] hits_needed,
    input logic                     [                   3:0] misses_needed,
    input logic                                              confirmed,
    input logic                                              confirmed_next,
    input logic                                              flywheel_due,
    input logic                                              standby_due,
    input logic                                              scored,
    input logic                                              start,
    input logic                                              reach,
    input logic                                              enter,
    input logic                                              promote,
    input logic                                              demote,
    input logic                                              takeover,
    input logic                                              lock_lost,
    input logic                                              proven_next
);

  localparam int unsigned CAPACITY = HUNT_DEPTH + 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow queues
  // ==========================================================================
  // Every accepted push in order, with the carrier's bit number at the push
  svk_framer_hunt_entry_t shadow_entries[NUM_CARRIERS] [$];
  int unsigned            shadow_bits   [NUM_CARRIERS] [$];
  int unsigned            bits          [NUM_CARRIERS];

  logic                   shadow_valid;
  svk_framer_hunt_entry_t shadow_head;
  int unsigned            shadow_age;
  int unsigned            shadow_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CARRIERS; index++) begin
        shadow_entries[index].delete();
        shadow_bits[index].delete();
        bits[index] <= 0;
      end
    end else begin
      if (operate) begin
        if (pop && shadow_entries[carrier].size() != 0) begin
          void'(shadow_entries[carrier].pop_front());
          void'(shadow_bits[carrier].pop_front());
        end
        if (push_head || push_memory) begin
          shadow_entries[carrier].push_back(push_entry);
          shadow_bits[carrier].push_back(bits[carrier]);
        end
        bits[carrier] <= bits[carrier] + 1;
      end
      for (int index = 0; index < NUM_CARRIERS; index++) begin
        if (flush[index]) begin
          shadow_entries[index].delete();
          shadow_bits[index].delete();
        end
      end
    end
  end

  always_comb begin
    shadow_valid = shadow_entries[carrier].size() != 0;
    shadow_level = shadow_entries[carrier].size();
    shadow_head  = shadow_valid ? shadow_entries[carrier][0] : '0;
    shadow_age   = shadow_valid ? bits[carrier] - shadow_bits[carrier][0] : 0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Pops only a present head, the oldest candidate, exactly one period after its push
  a_no_pop_when_empty :
  assert property (operate && pop |-> head_valid);
  a_head_order :
  assert property (operate && pop |-> shadow_valid && head_entry == shadow_head);
  a_head_due :
  assert property (operate && pop |-> shadow_age == CODEWORD_BITS);
  a_head_never_late :
  assert property (operate && shadow_valid |-> shadow_age <= CODEWORD_BITS);
  a_head_present :
  assert property (operate && shadow_valid && shadow_age == CODEWORD_BITS |-> head_valid);

  // A push lands in the head or the memory unless the queue is full, and a
  // dropped push pulses the overflow output of its carrier
  a_push_taken :
  assert property (operate && push && !full |-> push_head != push_memory);
  a_no_push_when_full :
  assert property (operate && push && full |-> !push_head && !push_memory);
  a_full_level :
  assert property (operate |-> full == (shadow_level == CAPACITY && !pop));
  a_level_bound :
  assert property (shadow_level <= CAPACITY);
  a_overflow_pulse :
  assert property (operate && push && full |=> overflow[$past(carrier)]);
  a_overflow_cause :
  assert property (overflow != '0 |-> $past(operate && push && full));

  // The flywheel, the standby and the head never share a sync position
  a_one_due :
  assert property (operate |-> $onehot0({flywheel_due, standby_due, pop}));

  // No candidate and no standby in a confirmed lock
  a_confirmed_no_search :
  assert property (operate && confirmed |-> !pop && !push && !standby_due);

  // A queued candidate holds between one hit and framer_hits
  a_push_hits :
  assert property (operate && push |->
                   push_entry.candidate.hit_count != '0 &&
                   push_entry.candidate.hit_count <= hits_needed);

  // A candidate at framer_hits locks, becomes the standby or goes back to
  // the queue
  a_reach_one :
  assert property (operate && reach |-> $onehot({enter, promote, push}));
  a_reach_cause :
  assert property (operate && (enter || promote) |-> reach);

  // Beside a lock a candidate reaches framer_hits only by scoring at its own
  // sync position, so a new one at framer_hits 1 waits in the queue
  a_reach_scored :
  assert property (operate && reach && context_now.state == SYNC_LOCK |-> pop && scored);
  a_start_waits :
  assert property (operate && start && context_now.state == SYNC_LOCK |->
                   !reach && push && push_entry.candidate.hit_count == 4'd1);

  // A candidate at framer_hits takes over only a flywheel that is not
  // proven, and becomes the standby only beside a proven one
  a_enter_unproven :
  assert property (operate && enter && context_now.state == SYNC_LOCK |-> !context_now.proven);
  a_promote_proven :
  assert property (operate && promote |->
                   context_now.state == SYNC_LOCK && context_now.proven &&
                   !context_now.standby.valid);

  // A displaced flywheel waits as the standby exactly when it has reached no
  // sync position since its lock bit and no standby that has scored is held
  a_demote_fresh :
  assert property (operate && demote |->
                   enter && context_now.state == SYNC_LOCK && !context_now.proven &&
                   context_now.miss_count == '0 &&
                   (!context_now.standby.valid || context_now.standby.confirm_count == '0));
  a_demote_due :
  assert property (operate && enter && context_now.state == SYNC_LOCK &&
                   context_now.miss_count == '0 &&
                   (!context_now.standby.valid || context_now.standby.confirm_count == '0) |->
                   demote);

  // A checked count held at framer_hits goes back to the queue only beside a
  // proven flywheel with a standby
  a_held_push :
  assert property (operate && pop && push && push_entry.candidate.hit_count == hits_needed |->
                   context_now.state == SYNC_LOCK && context_now.proven &&
                   context_now.standby.valid);

  // The standby takes over at a miss of the flywheel that is unproven or
  // would reach framer_misses
  a_takeover_miss :
  assert property (operate && takeover |->
                   flywheel_due && !scored && context_now.standby.valid &&
                   (!context_now.proven || context_now.miss_count + 1'b1 >= misses_needed));
  a_takeover_due :
  assert property (operate && flywheel_due && !scored && context_now.standby.valid &&
                   (!context_now.proven || context_now.miss_count + 1'b1 >= misses_needed) |->
                   takeover);

  // A miss that would lose a lock hands it to the standby instead
  a_loss_no_standby :
  assert property (operate && lock_lost |-> !context_now.standby.valid);

  // The flywheel is proven by its own score or by the standby's at a takeover
  a_proven_cause :
  assert property (operate && !(context_now.state == SYNC_LOCK && context_now.proven) &&
                   proven_next |->
                   (flywheel_due && scored) ||
                   (takeover && context_now.standby.confirm_count != '0));

  // A takeover by a standby with two scores in a row confirms
  a_takeover_confirms :
  assert property (operate && takeover && context_now.standby.confirm_count == CONFIRM_SCORES |->
                   confirmed_next);

  // Hunt events for the coverage report
  c_deep_queue :
  cover property (operate && shadow_level >= 24);
  c_overflow :
  cover property (overflow != '0);
  c_standby_made :
  cover property (operate && promote);
  c_takeover_at_reach :
  cover property (operate && enter && context_now.state == SYNC_LOCK);
  c_displaced_standby :
  cover property (operate && demote);
  c_displaced_replaces :
  cover property (operate && demote && context_now.standby.valid);
  c_start_waits_at_one :
  cover property (operate && start && context_now.state == SYNC_LOCK && hits_needed == 4'd1);
  c_reach_beside_lock_at_one :
  cover property (operate && reach && context_now.state == SYNC_LOCK && hits_needed == 4'd1);
  c_takeover_unproven :
  cover property (operate && takeover && !context_now.proven);
  c_takeover_at_loss :
  cover property (operate && takeover && context_now.proven);
  c_takeover_confirms :
  cover property (operate && takeover && context_now.standby.confirm_count == CONFIRM_SCORES);
  c_held_push :
  cover property (operate && pop && push && context_now.state == SYNC_LOCK &&
                  push_entry.candidate.hit_count == hits_needed);
  c_loss_keeps_candidates :
  cover property (operate && lock_lost && shadow_valid);

endmodule

bind svk_framer_sync svk_framer_checker_hunt #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_hunt_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (hunt_flush),
    .operate       (context_write),
    .carrier       (carrier_s0),
    .pop           (head_due),
    .push          (hunt_push),
    .push_entry    (hunt_push_entry),
    .head_valid    (hunt_head_valid),
    .head_entry    (hunt_head),
    .full          (hunt_full),
    .push_head     (u_hunt.push_head),
    .push_memory   (u_hunt.push_memory),
    .overflow      (framer_regs_hunt_overflow),
    .context_now   (context_now),
    .hits_needed   (hits_needed),
    .misses_needed (misses_needed),
    .confirmed     (confirmed),
    .confirmed_next(confirmed_next),
    .flywheel_due  (flywheel_due),
    .standby_due   (standby_due),
    .scored        (scored),
    .start         (search_start),
    .reach         (reach),
    .enter         (enter),
    .promote       (promote),
    .demote        (demote),
    .takeover      (takeover),
    .lock_lost     (lock_lost),
    .proven_next   ((context_next.state == SYNC_LOCK) && context_next.proven)
);

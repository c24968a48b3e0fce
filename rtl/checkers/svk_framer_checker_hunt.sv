// ============================================================================
// svk_framer_checker_hunt.sv : sync candidate queue assertions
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
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                   [      NUM_CARRIERS-1:0] flush,
    input logic                                            operate,
    input logic                   [CARRIER_INDEX_BITS-1:0] carrier,
    input logic                                            pop,
    input logic                                            push,
    input svk_framer_hunt_entry_t                          push_entry,
    input logic                                            head_valid,
    input svk_framer_hunt_entry_t                          head_entry,
    input logic                                            full,
    input logic                                            push_head,
    input logic                                            push_memory,
    input logic                   [      NUM_CARRIERS-1:0] overflow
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

  // Hunt events for the coverage report
  c_deep_queue :
  cover property (operate && shadow_level >= 24);
  c_overflow :
  cover property (overflow != '0);

endmodule

bind svk_framer_sync svk_framer_checker_hunt #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_hunt_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (hunt_flush),
    .operate    (context_write),
    .carrier    (carrier_s0),
    .pop        (due),
    .push       (hunt_push),
    .push_entry (hunt_push_entry),
    .head_valid (hunt_head_valid),
    .head_entry (hunt_head),
    .full       (hunt_full),
    .push_head  (u_hunt.push_head),
    .push_memory(u_hunt.push_memory),
    .overflow   (framer_regs_hunt_overflow)
);

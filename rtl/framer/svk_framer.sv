// ============================================================================
// svk_framer.sv : frame sync, descrambler and deinterleaver
// ============================================================================

module svk_framer
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                   viterbi_framer_valid,
    output logic                                   viterbi_framer_ready,
    input  svk_bit_item_t                          viterbi_framer_item,
    output logic                [NUM_CARRIERS-1:0] framer_resolver_flip,
    output logic                                   framer_rs_valid,
    input  logic                                   framer_rs_ready,
    output svk_byte_item_t                         framer_rs_item,
    output logic                [NUM_CARRIERS-1:0] framer_regs_lock,
    output logic                [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    output logic                [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    output logic                [NUM_CARRIERS-1:0] framer_regs_hunt_overflow,
    output logic                [NUM_CARRIERS-1:0] framer_regs_sync_error,
    output logic                [NUM_CARRIERS-1:0] framer_regs_idle
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned BYTE_QUEUE_DEPTH = 4;
  localparam int unsigned OUTPUT_DEPTH = 2;

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  // ==========================================================================
  // Sync search
  // ==========================================================================
  logic             sync_valid;
  logic             sync_ready;
  svk_framer_byte_t sync_item;
  logic             sync_holding;
  svk_tag_t         sync_holding_tag;

  svk_framer_sync #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_sync (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_config              (regs_config),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .viterbi_framer_valid     (viterbi_framer_valid),
      .viterbi_framer_ready     (viterbi_framer_ready),
      .viterbi_framer_item      (viterbi_framer_item),
      .sync_queue_valid         (sync_valid),
      .sync_queue_ready         (sync_ready),
      .sync_queue_item          (sync_item),
      .framer_resolver_flip     (framer_resolver_flip),
      .framer_regs_lock         (framer_regs_lock),
      .framer_regs_sync_loss    (framer_regs_sync_loss),
      .framer_regs_polarity_slip(framer_regs_polarity_slip),
      .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
      .framer_regs_sync_error   (framer_regs_sync_error),
      .sync_holding             (sync_holding),
      .sync_holding_tag         (sync_holding_tag)
  );

  // ==========================================================================
  // Byte queue
  // ==========================================================================
  logic                                              byte_valid;
  logic                                              byte_ready;
  svk_framer_byte_t                                  byte_item;
  // The sync stage waits on push_ready, so the level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(BYTE_QUEUE_DEPTH+1)-1:0] byte_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [          BYTE_QUEUE_DEPTH-1:0] byte_entry_valid;
  svk_framer_byte_t [          BYTE_QUEUE_DEPTH-1:0] byte_entry;

  svk_framer_queue #(
      .WIDTH($bits(svk_framer_byte_t)),
      .DEPTH(BYTE_QUEUE_DEPTH)
  ) u_byte_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (sync_valid),
      .push_ready (sync_ready),
      .push_data  (sync_item),
      .pop_valid  (byte_valid),
      .pop_ready  (byte_ready),
      .pop_data   (byte_item),
      .level      (byte_level),
      .entry_valid(byte_entry_valid),
      .entry_data (byte_entry)
  );

  // ==========================================================================
  // Descrambler and deinterleaver
  // ==========================================================================
  logic                                        result_valid;
  logic                                        result_room;
  svk_byte_item_t                              result_item;
  logic                                        result_holding;
  svk_tag_t                                    result_holding_tag;

  // Output room is reserved at issue, so a push always finds a free entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        output_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [$clog2(OUTPUT_DEPTH+1)-1:0] output_level;
  logic           [          OUTPUT_DEPTH-1:0] output_entry_valid;
  svk_byte_item_t [          OUTPUT_DEPTH-1:0] output_entry;

  // Room for the byte being read and one still in flight
  assign result_room = (32'(output_level) + 32'(result_holding)) < OUTPUT_DEPTH;

  svk_framer_deinterleave #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_deinterleave (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .queue_deinterleave_valid (byte_valid),
      .queue_deinterleave_ready (byte_ready),
      .queue_deinterleave_item  (byte_item),
      .deinterleave_output_valid(result_valid),
      .deinterleave_output_room (result_room),
      .deinterleave_output_item (result_item),
      .deinterleave_holding     (result_holding),
      .deinterleave_holding_tag (result_holding_tag)
  );

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  // Stale bytes here still leave under the handshake, and the RS decoder drops them
  svk_framer_queue #(
      .WIDTH($bits(svk_byte_item_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (result_valid),
      .push_ready (output_push_ready),
      .push_data  (result_item),
      .pop_valid  (framer_rs_valid),
      .pop_ready  (framer_rs_ready),
      .pop_data   (framer_rs_item),
      .level      (output_level),
      .entry_valid(output_entry_valid),
      .entry_data (output_entry)
  );

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  function automatic logic stale(input svk_tag_t tag, input carrier_index_t carrier,
                                 input svk_epoch_t epoch);
    return (tag.carrier[CARRIER_INDEX_BITS-1:0] == carrier) && (tag.epoch != epoch);
  endfunction

  logic [NUM_CARRIERS-1:0] current_idle;
  logic [NUM_CARRIERS-1:0] idle_next;
  logic [NUM_CARRIERS-1:0] idle_q;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      logic held;
      held = sync_holding &&
          stale(sync_holding_tag, carrier_index_t'(carrier), regs_state[carrier].epoch);
      held = held || (result_holding && stale(result_holding_tag, carrier_index_t'(carrier),
                                              regs_state[carrier].epoch));
      for (int entry = 0; entry < BYTE_QUEUE_DEPTH; entry++) begin
        held = held || (byte_entry_valid[entry] && stale(byte_entry[entry].tag, carrier_index_t
                                                         '(carrier), regs_state[carrier].epoch));
      end
      for (int entry = 0; entry < OUTPUT_DEPTH; entry++) begin
        held = held || (output_entry_valid[entry] && stale(output_entry[entry].tag, carrier_index_t
                                                           '(carrier), regs_state[carrier].epoch));
      end
      current_idle[carrier] = !held;
    end
  end

  // Idle leaves a clock late, so a bit of an old run arriving at the input
  // is counted here before the sync search holds it
  always_comb begin
    idle_next = current_idle;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (viterbi_framer_valid && stale(
              viterbi_framer_item.tag, carrier_index_t'(carrier), regs_state[carrier].epoch
          )) begin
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

  assign framer_regs_idle = idle_q;

endmodule

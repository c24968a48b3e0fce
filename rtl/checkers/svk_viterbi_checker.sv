// ============================================================================
// svk_viterbi_checker.sv : Viterbi decoder handshake and block invariants
// ============================================================================

module svk_viterbi_checker
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                                                              resolver_viterbi_valid,
    input logic                                                              resolver_viterbi_ready,
    input svk_code_bit_item_t                                                resolver_viterbi_item,
    input logic                                                              viterbi_framer_valid,
    input logic                                                              viterbi_framer_ready,
    input svk_bit_item_t                                                     viterbi_framer_item,
    input logic                                                              schedule_issue,
    input logic               [CARRIER_INDEX_BITS-1:0]                       schedule_carrier,
    input logic                                                              acs_busy,
    input logic                                                              job_valid,
    input logic                                                              traceback_accept,
    input logic                                                              traceback_busy,
    input logic               [CARRIER_INDEX_BITS-1:0]                       traceback_carrier,
    input logic                                                              ring_write,
    input logic               [CARRIER_INDEX_BITS-1:0]                       ring_carrier,
    input logic               [         RING_BITS-1:0]                       ring_slot,
    input logic                                                              ring_last,
    input logic               [      NUM_CARRIERS-1:0][INPUT_LEVEL_BITS-1:0] input_level,
    input logic               [      NUM_CARRIERS-1:0][         RING_BITS:0] written_steps,
    input logic               [      NUM_CARRIERS-1:0]                       regs_restart,
    input logic               [      NUM_CARRIERS-1:0]                       viterbi_regs_idle,
    input logic               [      NUM_CARRIERS-1:0]                       current_idle,
    input logic               [      NUM_CARRIERS-1:0]                       burst_mode,
    input logic                                                              step_write,
    input logic               [CARRIER_INDEX_BITS-1:0]                       step_carrier,
    input logic                                                              step_start,
    input logic                                                              step_last,
    input logic               [      NUM_CARRIERS-1:0]                       end_pending,
    input logic               [      NUM_CARRIERS-1:0]                       start_pending,
    input logic                                                              job_valid_q,
    input logic                                                              job_last,
    input logic               [        STATE_BITS-1:0]                       job_state,
    input logic               [        TRACE_BITS-1:0]                       job_bits
);

  // Output stream holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
    viterbi_framer_valid && !viterbi_framer_ready |=> viterbi_framer_valid && $stable(
      viterbi_framer_item
  ))
  else $error("viterbi_framer item changed while stalled");

  // Input buffer head obeys the same rule
  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && !resolver_viterbi_ready |=> resolver_viterbi_valid && $stable(
      resolver_viterbi_item
  ))
  else $error("resolver_viterbi item changed while stalled");

  // Ready falls only for a current item whose carrier's buffer is full
  logic [CARRIER_INDEX_BITS-1:0] item_carrier;

  assign item_carrier = CARRIER_INDEX_BITS'(resolver_viterbi_item.tag.carrier);

  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && !resolver_viterbi_ready |->
      input_level[item_carrier] == INPUT_LEVEL_BITS'(INPUT_STEPS))
  else $error("resolver_viterbi stalled below a full buffer");

  // One block in the array and one traceback job waiting at most
  assert property (@(posedge clk) disable iff (!rst_n) schedule_issue |-> !acs_busy && !job_valid)
  else $error("block issued over a busy array");

  assert property (@(posedge clk) disable iff (!rst_n)
    traceback_accept |-> job_valid && !traceback_busy)
  else $error("traceback job accepted while busy");

  // A carrier never writes its ring while its own traceback reads it
  assert property (@(posedge clk) disable iff (!rst_n)
    schedule_issue && traceback_busy |-> schedule_carrier != traceback_carrier)
  else $error("block issued for the carrier in traceback");

  // Ring words hold an even and an odd step, so decisions arrive in pairs,
  // except for the lone last step of a flush block
  logic                          ring_write_q;
  logic [CARRIER_INDEX_BITS-1:0] ring_carrier_q;
  logic [         RING_BITS-1:0] ring_slot_q;
  logic                          ring_partner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= 1'b0;
    end else begin
      ring_write_q <= ring_write;
    end
  end

  always_ff @(posedge clk) begin
    ring_carrier_q <= ring_carrier;
    ring_slot_q    <= ring_slot;
  end

  assign ring_partner = ring_write && ring_write_q && (ring_carrier == ring_carrier_q) &&
                        (ring_slot == ring_slot_q + 1'b1);

  logic ring_last_q;

  always_ff @(posedge clk) begin
    ring_last_q <= ring_last;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    ring_write_q && !ring_slot_q[0] && !ring_last_q |-> ring_partner)
  else $error("even ring step without its odd partner");

  assert property (@(posedge clk) disable iff (!rst_n) ring_write && ring_slot[0] |-> ring_partner)
  else $error("odd ring step without its even partner");

  // ==========================================================================
  // Burst boundaries
  // ==========================================================================
  // A flush job starts from state 0, and no job releases more than a bank
  // holds
  assert property (@(posedge clk) disable iff (!rst_n) job_valid_q && job_last |-> job_state == '0)
  else $error("flush traceback from a state other than 0");

  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid_q |-> job_bits != '0 && job_bits <= TRACE_BITS'(RING_STEPS))
  else $error("traceback job of %0d bits", job_bits);

  assert property (@(posedge clk) disable iff (!rst_n)
    step_write && (step_start || step_last) |-> burst_mode[step_carrier])
  else $error("burst mark on a step of a continuous carrier");

  // The last code bit of a burst ends a puncturing period, so it forms a step
  assert property (@(posedge clk) disable iff (!rst_n)
    resolver_viterbi_valid && resolver_viterbi_item.burst_last &&
      burst_mode[item_carrier] |-> resolver_viterbi_item.position != '0)
  else $error("burst_last on a held X1 code bit");

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic step_here;
    logic in_burst;

    assign step_here = step_write && (step_carrier == CARRIER_INDEX_BITS'(c));

    // Between the last step of one burst and the first of the next there
    // is no step, as the resolver's stream guarantees
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_burst <= 1'b0;
      end else if (regs_restart[c]) begin
        in_burst <= 1'b0;
      end else if (step_here) begin
        in_burst <= !step_last;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      step_here && burst_mode[c] && !regs_restart[c] |-> in_burst != step_start)
    else $error("burst step of carrier %0d outside a burst, or a start inside one", c);

    // Bursts are longer than the buffer, so it holds at most one boundary of
    // each kind
    assert property (@(posedge clk) disable iff (!rst_n)
      step_here && step_last && !regs_restart[c] |-> !end_pending[c])
    else $error("second burst end of carrier %0d in the buffer", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      step_here && step_start && !regs_restart[c] |-> !start_pending[c])
    else $error("second burst start of carrier %0d in the buffer", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      input_level[c] <= INPUT_LEVEL_BITS'(INPUT_STEPS))
    else $error("input buffer of carrier %0d over capacity", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      written_steps[c] <= (RING_BITS + 1)'(RING_STEPS))
    else $error("written-step count of carrier %0d past the ring", c);

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(viterbi_regs_idle[c]))
    else $error("idle of carrier %0d unknown", c);

    // The epoch moves in the clock of the restart, which the idle flop sees a
    // clock late, so the report is checked from the next clock on
    a_idle_no_old_item :
    assert property (@(posedge clk) disable iff (!rst_n)
      viterbi_regs_idle[c] && !regs_restart[c] |-> current_idle[c])
    else $error("idle reported with an old item of carrier %0d inside", c);
  end

endmodule

bind svk_viterbi svk_viterbi_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .resolver_viterbi_valid(buffer_input_valid),
    .resolver_viterbi_ready(buffer_input_ready),
    .resolver_viterbi_item (buffer_input_item),
    .viterbi_framer_valid  (viterbi_framer_valid),
    .viterbi_framer_ready  (viterbi_framer_ready),
    .viterbi_framer_item   (viterbi_framer_item),
    .schedule_issue        (schedule_issue),
    .schedule_carrier      (schedule_carrier),
    .acs_busy              (acs_schedule_busy),
    .job_valid             (job_valid),
    .traceback_accept      (traceback_schedule_accept),
    .traceback_busy        (traceback_schedule_busy),
    .traceback_carrier     (traceback_schedule_carrier),
    .ring_write            (acs_ring_write),
    .ring_carrier          (acs_ring_carrier),
    .ring_slot             (acs_ring_slot),
    .ring_last             (acs_ring_last),
    .input_level           (u_input.level),
    .written_steps         (written_steps),
    .regs_restart          (regs_restart),
    .viterbi_regs_idle     (viterbi_regs_idle),
    .current_idle          (current_idle),
    .burst_mode            (u_input.burst_carrier),
    .step_write            (u_input.item_step),
    .step_carrier          (u_input.item_carrier),
    .step_start            (u_input.step_start),
    .step_last             (u_input.step_last),
    .end_pending           (u_input.end_pending),
    .start_pending         (u_input.start_pending),
    .job_valid_q           (job_valid),
    .job_last              (job_burst_last),
    .job_state             (job_state),
    .job_bits              (job_bits)
);

bind svk_viterbi svk_common_checker_input_buffer #(
    .WIDTH       ($bits(resolver_viterbi_item)),
    .SENDER_WIDTH($bits(resolver_viterbi_item))
) u_buffer_checker (
    .clk        (u_buffer.clk),
    .rst_n      (u_buffer.rst_n),
    .push_valid (u_buffer.push_valid),
    .push_ready (u_buffer.push_ready),
    .push_item  (u_buffer.push_item),
    .sender_item(resolver_viterbi_item),
    .pop_valid  (u_buffer.pop_valid),
    .pop_ready  (u_buffer.pop_ready),
    .pop_item   (u_buffer.pop_item),
    .slot_valid (u_buffer.slot_valid)
);

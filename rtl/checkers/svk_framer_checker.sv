// ============================================================================
// svk_framer_checker.sv : framer handshake and invariant assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_framer_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    // A checker looks at a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk,
    input logic                              rst_n,
    input logic           [NUM_CARRIERS-1:0] regs_restart,
    input logic           [NUM_CARRIERS-1:0] framer_regs_idle,
    input logic           [NUM_CARRIERS-1:0] current_idle,
    input logic                              viterbi_framer_valid,
    input svk_bit_item_t                     viterbi_framer_item,
    input logic                              framer_rs_valid,
    input logic                              framer_rs_ready,
    input svk_byte_item_t                    framer_rs_item,
    input logic           [NUM_CARRIERS-1:0] framer_resolver_flip,
    input logic           [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    input logic           [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    input logic                              byte_push_valid,
    input logic                              byte_push_ready,
    input logic                              output_push_valid,
    input logic                              output_push_ready,
    input logic                              memory_write_phase,
    input logic                              memory_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output stream
  a_output_stable :
  assert property (framer_rs_valid && !framer_rs_ready |=> framer_rs_valid && $stable(
      framer_rs_item
  ));
  a_output_carrier :
  assert property (framer_rs_valid |-> 32'(framer_rs_item.tag.carrier) < NUM_CARRIERS);
  a_input_carrier :
  assert property (viterbi_framer_valid |-> 32'(viterbi_framer_item.tag.carrier) < NUM_CARRIERS);

  // Queues never see a push they cannot take
  a_output_room :
  assert property (output_push_valid |-> output_push_ready);
  a_byte_hold :
  assert property (byte_push_valid && !byte_push_ready |=> byte_push_valid);

  // One port access per clock: a read never lands in a write clock
  a_memory_port :
  assert property (memory_write_phase |-> !memory_issue);

  // One bit per clock, so one carrier per event clock
  a_events_onehot :
  assert property ($onehot0(
      framer_resolver_flip | framer_regs_sync_loss | framer_regs_polarity_slip
  ));

  // The epoch moves in the clock of the restart, which the idle flop sees a
  // clock late, so the report is checked from the next clock on
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_idle
    a_idle_no_old_item :
    assert property (framer_regs_idle[carrier] && !regs_restart[carrier] |-> current_idle[carrier]);
  end

endmodule

bind svk_framer svk_framer_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_restart             (regs_restart),
    .framer_regs_idle         (framer_regs_idle),
    .current_idle             (current_idle),
    .viterbi_framer_valid     (viterbi_framer_valid),
    .viterbi_framer_item      (viterbi_framer_item),
    .framer_rs_valid          (framer_rs_valid),
    .framer_rs_ready          (framer_rs_ready),
    .framer_rs_item           (framer_rs_item),
    .framer_resolver_flip     (framer_resolver_flip),
    .framer_regs_sync_loss    (framer_regs_sync_loss),
    .framer_regs_polarity_slip(framer_regs_polarity_slip),
    .byte_push_valid          (sync_valid),
    .byte_push_ready          (sync_ready),
    .output_push_valid        (result_valid),
    .output_push_ready        (output_push_ready),
    .memory_write_phase       (u_deinterleave.write_phase),
    .memory_issue             (u_deinterleave.issue)
);

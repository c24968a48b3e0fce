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
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                [NUM_CARRIERS-1:0] framer_regs_idle,
    input logic                [NUM_CARRIERS-1:0] current_idle,
    input logic                                   viterbi_framer_valid,
    input svk_bit_item_t                          viterbi_framer_item,
    input logic                                   framer_rs_valid,
    input logic                                   framer_rs_ready,
    input svk_byte_item_t                         framer_rs_item,
    input logic                [NUM_CARRIERS-1:0] framer_resolver_flip,
    input logic                [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    input logic                [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    input logic                [NUM_CARRIERS-1:0] framer_regs_hunt_overflow,
    input logic                [NUM_CARRIERS-1:0] framer_regs_sync_error,
    input logic                [NUM_CARRIERS-1:0] framer_regs_lock,
    input logic                                   context_write,
    input svk_bit_item_t                          context_item,
    input logic                                   memory_uses,
    input logic                                   memory_burst,
    input logic                                   byte_push_valid,
    input logic                                   byte_push_ready,
    input logic                                   output_push_valid,
    input logic                                   output_push_ready,
    input logic                                   memory_write_phase,
    input logic                                   memory_issue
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
      framer_resolver_flip | framer_regs_sync_loss | framer_regs_polarity_slip |
      framer_regs_sync_error
  ));

  // Burst events
  logic [NUM_CARRIERS-1:0] burst_carriers;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_burst_carriers
    assign burst_carriers[carrier] = regs_config[carrier].burst_mode;
  end

  c_burst_sync_error :
  cover property (framer_regs_sync_error != '0);
  c_burst_polarity_slip :
  cover property ((framer_regs_polarity_slip & burst_carriers) != '0);
  c_burst_bypass :
  cover property (memory_issue && memory_burst);

  // Burst bytes skip the deinterleaver memory
  a_burst_no_memory :
  assert property (memory_issue && memory_burst |-> !memory_uses);

  // A burst carrier has no hunt, flywheel or flip, and its lock follows the
  // burst flags of its own bits. Events report the bit of the clock before,
  // whose configuration is the one in force then.
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_burst
    logic burst;
    logic written;
    logic opened_q;
    logic closed_q;

    assign burst   = regs_config[carrier].burst_mode;
    assign written = context_write && (32'(context_item.tag.carrier) == carrier);

    // Flops keep the bit of the clock before off the sampling order of the
    // combinational write enable
    always_ff @(posedge clk) begin
      opened_q <= written && context_item.burst_start;
      closed_q <= written && context_item.burst_last;
    end

    a_burst_no_hunt_events :
    assert property (framer_resolver_flip[carrier] || framer_regs_sync_loss[carrier] ||
                     framer_regs_hunt_overflow[carrier] |-> !$past(
        burst
    ));

    a_sync_error_burst_lock :
    assert property (framer_regs_sync_error[carrier] |-> $past(burst && framer_regs_lock[carrier]));

    a_burst_lock_rise :
    assert property (burst && !$past(
        regs_restart[carrier]
    ) && $rose(
        framer_regs_lock[carrier]
    ) |-> opened_q);

    a_burst_lock_fall :
    assert property (burst && !$past(
        regs_restart[carrier]
    ) && $fell(
        framer_regs_lock[carrier]
    ) |-> closed_q);
  end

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
    .regs_config              (regs_config),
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
    .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
    .framer_regs_sync_error   (framer_regs_sync_error),
    .framer_regs_lock         (framer_regs_lock),
    .context_write            (u_sync.context_write),
    .context_item             (u_sync.item_s0),
    .memory_uses              (u_deinterleave.uses_memory),
    .memory_burst             (u_deinterleave.item.burst),
    .byte_push_valid          (sync_valid),
    .byte_push_ready          (sync_ready),
    .output_push_valid        (result_valid),
    .output_push_ready        (output_push_ready),
    .memory_write_phase       (u_deinterleave.write_phase),
    .memory_issue             (u_deinterleave.issue)
);

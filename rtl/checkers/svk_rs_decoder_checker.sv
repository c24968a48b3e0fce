// ============================================================================
// svk_rs_decoder_checker.sv : RS decoder handshake and invariant assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_rs_decoder_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    // A checker looks at a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                clk,
    input logic                                rst_n,
    input logic             [NUM_CARRIERS-1:0] regs_restart,
    input logic                                framer_rs_valid,
    input logic                                framer_rs_ready,
    input svk_byte_item_t                      framer_rs_item,
    input logic                                input_current,
    input logic                                input_needs_half,
    input logic                                input_halves_full,
    input logic                                rs_output_valid,
    input svk_packet_byte_t                    rs_output_item,
    input logic                                rs_regs_corrected_valid,
    input svk_count_event_t                    rs_regs_corrected,
    input logic             [NUM_CARRIERS-1:0] rs_regs_uncorrectable,
    input logic             [NUM_CARRIERS-1:0] rs_regs_idle,
    input logic             [NUM_CARRIERS-1:0] current_idle,
    input logic                                queue_push,
    input logic                                queue_full
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Back-pressure only for a new codeword of a carrier with both buffers taken
  a_ready_cause :
  assert property (
    framer_rs_valid && !framer_rs_ready |->
      framer_rs_item.first && input_current && input_needs_half && input_halves_full);
  a_input_carrier :
  assert property (framer_rs_valid |-> 32'(framer_rs_item.tag.carrier) < NUM_CARRIERS);

  // The queue holds one entry per buffer half, so it cannot overflow
  a_queue_room :
  assert property (queue_push |-> !queue_full);

  // Packets leave whole at one byte per clock unless their carrier restarts
  a_packet_runs :
  assert property (
    rs_output_valid && !rs_output_item.last &&
      !regs_restart[rs_output_item.tag.carrier[CARRIER_INDEX_BITS-1:0]] |=>
      rs_output_valid && !rs_output_item.first);
  a_sync_restored :
  assert property (rs_output_valid && rs_output_item.first |-> rs_output_item.data == SYNC_BYTE);

  // Counts and events
  a_corrected_range :
  assert property (rs_regs_corrected_valid |-> rs_regs_corrected.count inside {[4'd1 : 4'd8]});
  a_events_with_first :
  assert property (
    rs_regs_corrected_valid || (rs_regs_uncorrectable != '0) |->
      rs_output_valid && rs_output_item.first);
  a_event_exclusive :
  assert property (!(rs_regs_corrected_valid && (rs_regs_uncorrectable != '0)));

  // The epoch moves in the clock of the restart, which the idle flop sees a
  // clock late, so the report is checked from the next clock on
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_idle
    a_idle_no_old_item :
    assert property (rs_regs_idle[carrier] && !regs_restart[carrier] |-> current_idle[carrier]);
  end

endmodule

bind svk_rs_decoder svk_rs_decoder_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_restart           (regs_restart),
    .framer_rs_valid        (buffer_input_valid),
    .framer_rs_ready        (buffer_input_ready),
    .framer_rs_item         (buffer_input_item),
    .input_current          (input_current),
    .input_needs_half       (input_needs_half),
    .input_halves_full      (&half_busy[input_carrier]),
    .rs_output_valid        (rs_output_valid),
    .rs_output_item         (rs_output_item),
    .rs_regs_corrected_valid(rs_regs_corrected_valid),
    .rs_regs_corrected      (rs_regs_corrected),
    .rs_regs_uncorrectable  (rs_regs_uncorrectable),
    .rs_regs_idle           (rs_regs_idle),
    .current_idle           (current_idle),
    .queue_push             (last_a),
    .queue_full             (32'(u_queue.level) == SLOT_COUNT)
);

bind svk_rs_decoder svk_common_checker_input_buffer #(
    .WIDTH       ($bits(framer_rs_item)),
    .SENDER_WIDTH($bits(framer_rs_item))
) u_buffer_checker (
    .clk        (u_buffer.clk),
    .rst_n      (u_buffer.rst_n),
    .push_valid (u_buffer.push_valid),
    .push_ready (u_buffer.push_ready),
    .push_item  (u_buffer.push_item),
    .sender_item(framer_rs_item),
    .pop_valid  (u_buffer.pop_valid),
    .pop_ready  (u_buffer.pop_ready),
    .pop_item   (u_buffer.pop_item),
    .slot_valid (u_buffer.slot_valid)
);

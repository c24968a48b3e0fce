// ============================================================================
// svk_output_checker.sv : output stage AXI4-Stream and buffer assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_output_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    // A checker looks at a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         axis_tvalid,
    input logic                         axis_tready,
    input logic [             7:0]      axis_tdata,
    input logic                         axis_tlast,
    input logic [CARRIER_BITS-1:0]      axis_tid,
    input logic                         axis_tuser,
    input logic [NUM_CARRIERS-1:0]      output_regs_delivered,
    input logic [NUM_CARRIERS-1:0]      output_regs_dropped,
    input logic                         stream_push,
    input logic                         stream_push_ready,
    input logic [NUM_CARRIERS-1:0][1:0] used_slots,
    input logic [NUM_CARRIERS-1:0][1:0] complete_slots
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                    in_packet;
  logic [CARRIER_BITS-1:0] packet_id;
  logic                    packet_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (axis_tvalid && axis_tready) begin
      in_packet   <= !axis_tlast;
      packet_id   <= axis_tid;
      packet_user <= axis_tuser;
    end
  end

  // AXI4-Stream: a presented beat holds until taken
  a_beat_stable :
  assert property (axis_tvalid && !axis_tready |=> axis_tvalid && $stable(
      {axis_tdata, axis_tlast, axis_tid, axis_tuser}
  ));
  a_packet_id :
  assert property (axis_tvalid && in_packet |-> axis_tid == packet_id && axis_tuser == packet_user);
  a_sync_first :
  assert property (axis_tvalid && !in_packet |-> axis_tdata == SYNC_BYTE);

  // Buffers
  a_stream_room :
  assert property (stream_push |-> stream_push_ready);
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_slots
    a_used_range :
    assert property (used_slots[carrier] <= 2'd2);
    a_complete_range :
    assert property (complete_slots[carrier] <= used_slots[carrier]);
  end

  a_events_onehot :
  assert property ($onehot0(output_regs_delivered) && $onehot0(output_regs_dropped));

  // Observation for the unit testbench
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      svk_output_checker_pkg::complete_slots[carrier] = complete_slots[carrier];
    end
  end

endmodule

bind svk_output svk_output_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .axis_tvalid          (axis_tvalid),
    .axis_tready          (axis_tready),
    .axis_tdata           (axis_tdata),
    .axis_tlast           (axis_tlast),
    .axis_tid             (axis_tid),
    .axis_tuser           (axis_tuser),
    .output_regs_delivered(output_regs_delivered),
    .output_regs_dropped  (output_regs_dropped),
    .stream_push          (read_inflight),
    .stream_push_ready    (stream_push_ready),
    .used_slots           (used_slots),
    .complete_slots       (complete_slots)
);

// ============================================================================
// svk_output_checker.sv : output stage AXI4-Stream and buffer assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_output_checker
  import svk_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    // A checker looks at a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             axis_tvalid,
    input logic                                             axis_tready,
    input logic               [                   7:0]      axis_tdata,
    input logic                                             axis_tlast,
    input logic               [      CARRIER_BITS-1:0]      axis_tid,
    input logic                                             axis_tuser,
    input logic               [      NUM_CARRIERS-1:0]      output_regs_delivered,
    input logic               [      NUM_CARRIERS-1:0]      output_regs_dropped,
    input logic                                             stream_push,
    input logic                                             stream_push_ready,
    input logic               [      NUM_CARRIERS-1:0][1:0] used_slots,
    input logic               [      NUM_CARRIERS-1:0][1:0] complete_slots,
    input logic               [      NUM_CARRIERS-1:0]      regs_restart,
    input logic                                             input_write,
    input logic                                             input_complete,
    input logic               [CARRIER_INDEX_BITS-1:0]      input_carrier,
    input svk_packet_byte_t                                 input_item,
    input logic                                             send_start,
    input logic               [CARRIER_INDEX_BITS-1:0]      send_carrier,
    input logic                                             send_handover,
    input logic                                             bus_active,
    input logic                                             drain_active,
    input logic               [CARRIER_INDEX_BITS-1:0]      bus_carrier,
    input svk_epoch_t                                       bus_epoch,
    input logic               [CARRIER_INDEX_BITS-1:0]      drain_carrier,
    input svk_epoch_t                                       drain_epoch,
    input logic                                             input_valid,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0]      regs_state,
    input logic               [      NUM_CARRIERS-1:0]      output_regs_idle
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

  // Registered events and idle
  logic [NUM_CARRIERS-1:0] delivered_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_expected <= '0;
    end else begin
      delivered_expected <= '0;
      if (axis_tvalid && axis_tready && axis_tlast) begin
        delivered_expected[axis_tid[CARRIER_INDEX_BITS-1:0]] <= 1'b1;
      end
    end
  end

  a_delivered_after_last :
  assert property (output_regs_delivered == delivered_expected);

  // The epoch moves in the clock of the restart, which the idle flop sees a
  // clock late, so the report is checked from the next clock on
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_idle
    a_idle_no_old_packet :
    assert property (output_regs_idle[carrier] && !regs_restart[carrier] |->
        !(bus_active && bus_carrier == CARRIER_INDEX_BITS'(carrier) &&
          bus_epoch != regs_state[carrier].epoch) &&
        !(drain_active && drain_carrier == CARRIER_INDEX_BITS'(carrier) &&
          drain_epoch != regs_state[carrier].epoch));
    a_idle_no_old_item :
    assert property (output_regs_idle[carrier] && !regs_restart[carrier] |->
        !(input_valid && input_carrier == CARRIER_INDEX_BITS'(carrier) &&
          input_item.tag.epoch != regs_state[carrier].epoch));
  end

  // Back-to-back sending: at most one packet drains behind the one being read
  a_drain_behind_bus :
  assert property (drain_active |-> bus_active);
  a_handover_drain_free :
  assert property (send_handover |-> !drain_active);

  // ==========================================================================
  // Byte order
  // ==========================================================================
  // Every stored packet is kept byte by byte at the index it was accepted at,
  // counted here from its first byte. A send takes the carrier's oldest, and
  // each beat must carry the byte of that index in the packet on the stream.
  typedef logic [PACKET_BYTES-1:0][7:0] packet_t;
  typedef logic [$clog2(PACKET_BYTES)-1:0] byte_index_t;

  packet_t           assembling    [NUM_CARRIERS];
  byte_index_t       input_index   [NUM_CARRIERS];
  packet_t           accepted      [NUM_CARRIERS] [$];
  packet_t           sending       [           $];
  byte_index_t       beat_index;
  byte_index_t       item_index;
  logic              beat_known;
  logic        [7:0] beat_expected;

  assign item_index = input_item.first ? '0 : input_index[input_carrier] + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        accepted[carrier].delete();
      end
      sending.delete();
      beat_index <= '0;
    end else begin
      if (input_write) begin
        input_index[input_carrier]            <= item_index;
        assembling[input_carrier][item_index] <= input_item.data;
      end
      if (input_complete) begin
        packet_t complete;
        complete             = assembling[input_carrier];
        complete[item_index] = input_item.data;
        accepted[input_carrier].push_back(complete);
      end
      if (axis_tvalid && axis_tready) begin
        beat_index <= axis_tlast ? '0 : beat_index + 1'b1;
        if (axis_tlast && sending.size() != 0) begin
          void'(sending.pop_front());
        end
      end
      if (send_start && accepted[send_carrier].size() != 0) begin
        sending.push_back(accepted[send_carrier].pop_front());
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          accepted[carrier].delete();
        end
      end
    end
  end

  always_comb begin
    beat_known    = (sending.size() != 0);
    beat_expected = beat_known ? sending[0][beat_index] : 8'h00;
  end

  a_byte_at_index :
  assert property (axis_tvalid |-> beat_known && axis_tdata == beat_expected);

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
    .complete_slots       (complete_slots),
    .regs_restart         (regs_restart),
    .input_write          (input_write),
    .input_complete       (input_complete),
    .input_carrier        (carrier_in),
    .input_item           (item_in),
    .send_start           (send_start),
    .send_carrier         (grant_carrier),
    .send_handover        (send_handover),
    .bus_active           (bus_active),
    .drain_active         (drain_active),
    .bus_carrier          (bus_carrier),
    .bus_epoch            (bus_epoch),
    .drain_carrier        (drain_carrier),
    .drain_epoch          (drain_epoch),
    .input_valid          (valid_in),
    .regs_state           (regs_state),
    .output_regs_idle     (output_regs_idle)
);

// ============================================================================
// svk_formal_output.sv : output slot, packet and byte order proofs
// ============================================================================

module svk_formal_output
  import svk_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                                   rs_output_valid,
    input svk_packet_byte_t                       rs_output_item,
    input logic                                   axis_tready,
    input logic                [NUM_CARRIERS-1:0] axis_carrier_ready
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned CARRIER_BYTES = SLOTS * PACKET_BYTES;
  localparam int unsigned INDEX_BITS = $clog2(PACKET_BYTES);
  localparam int unsigned LAST_INDEX = PACKET_BYTES - 1;
  localparam int unsigned STREAM_DEPTH = 3;

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_WRITING  = 2'd1,
    SLOT_COMPLETE = 2'd2,
    SLOT_SENDING  = 2'd3
  } slot_state_e;

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The decoder delivers whole packets of running carriers in their current
  // epochs and abandons the packet in flight at a restart. The register file
  // changes a carrier's state only in the clock after its restart, and then
  // always advances the epoch.
  typedef logic [$clog2(PACKET_BYTES+1)-1:0] position_t;

  carrier_index_t                                 rs_carrier;
  logic                                           rs_current;
  position_t           [NUM_CARRIERS-1:0]         position;
  svk_carrier_state_t  [NUM_CARRIERS-1:0]         past_state;
  svk_carrier_config_t [NUM_CARRIERS-1:0]         past_config;
  logic                [NUM_CARRIERS-1:0]         past_restart;

  assign rs_carrier = rs_output_item.tag.carrier[CARRIER_INDEX_BITS-1:0];
  assign rs_current = rs_output_valid && regs_state[rs_carrier].enable &&
                      rs_output_item.tag.epoch == regs_state[rs_carrier].epoch;

  // Position of the registered input item in its packet
  position_t item_position;

  always @(posedge clk) begin
    if (rs_output_valid) begin
      item_position <= position[rs_carrier];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      position     <= '0;
      past_restart <= '1;
    end else begin
      past_restart <= regs_restart;
      if (rs_current) begin
        position[rs_carrier] <= rs_output_item.last ? '0 : position[rs_carrier] + 1'b1;
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          position[lane] <= '0;
        end
      end
    end
    past_state  <= regs_state;
    past_config <= regs_config;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (rs_output_item.tag.carrier < CARRIER_BITS'(NUM_CARRIERS));
    if (rs_output_valid) begin
      assume (rs_current);
      assume (rs_output_item.last == (position[rs_carrier] == position_t'(PACKET_BYTES - 1)));
      assume ((position[rs_carrier] == '0) == rs_output_item.first);
    end
    if (!first_cycle) begin
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (!past_restart[lane]) begin
          assume (regs_state[lane] == past_state[lane] &&
                  regs_config[lane].drop_uncorrectable == past_config[lane].drop_uncorrectable);
        end else begin
          assume (regs_state[lane].epoch == past_state[lane].epoch + 1'b1);
        end
      end
    end
  end

  svk_output #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_config          (regs_config),
      .regs_state           (regs_state),
      .regs_restart         (regs_restart),
      .rs_output_valid      (rs_output_valid),
      .rs_output_item       (rs_output_item),
      .axis_tvalid          (),
      .axis_tready          (axis_tready),
      .axis_tdata           (),
      .axis_tlast           (),
      .axis_tid             (),
      .axis_tuser           (),
      .axis_carrier_ready   (axis_carrier_ready),
      .output_regs_delivered(),
      .output_regs_dropped  (),
      .output_regs_idle     ()
  );

  // ==========================================================================
  // Slot life of every carrier
  // ==========================================================================
  // A slot is free, being written, holding a complete packet or being sent.
  // The model follows the unit's own slot choices and checks that each one
  // is legal: a new packet takes a free slot, a send takes the oldest
  // complete packet, and a slot is free again only after its packet is sent.
  slot_state_e [NUM_CARRIERS-1:0][SLOTS-1:0] slot_state;
  logic        [NUM_CARRIERS-1:0]            older;

  carrier_index_t input_carrier;
  carrier_index_t send_carrier;
  carrier_index_t end_carrier;
  carrier_index_t bus_carrier;
  logic           input_slot;
  logic           send_slot;
  logic           end_slot;
  logic           bus_slot;
  logic           drain_slot;
  logic           drain_uncorrectable;

  // The unit keeps no slot for the draining packet, so it is recorded here
  always @(posedge clk) begin
    if (u_dut.send_handover) begin
      drain_slot          <= u_dut.bus_slot;
      drain_uncorrectable <= u_dut.bus_uncorrectable;
    end
  end

  assign input_carrier = u_dut.carrier_in;
  assign input_slot    = u_dut.input_slot;
  assign send_carrier  = u_dut.grant_carrier;
  assign send_slot     = u_dut.head_slot[send_carrier];
  assign bus_carrier   = u_dut.bus_carrier;
  assign bus_slot      = u_dut.bus_slot;
  assign end_carrier   = u_dut.drain_active ? u_dut.drain_carrier : bus_carrier;
  assign end_slot      = u_dut.drain_active ? drain_slot : bus_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= '0;
      older      <= '0;
    end else begin
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        slot_state_e [SLOTS-1:0] next_state;
        next_state = slot_state[lane];
        if (u_dut.input_write && int'(input_carrier) == lane) begin
          next_state[input_slot] = u_dut.input_complete ? SLOT_COMPLETE : SLOT_WRITING;
          if (u_dut.input_complete && next_state[!input_slot] == SLOT_COMPLETE) begin
            older[lane] <= !input_slot;
          end else if (u_dut.input_complete) begin
            older[lane] <= input_slot;
          end
        end
        if (u_dut.send_start && int'(send_carrier) == lane) begin
          next_state[send_slot] = SLOT_SENDING;
          older[lane] <= !send_slot;
        end
        if (u_dut.send_end && int'(end_carrier) == lane) begin
          next_state[end_slot] = SLOT_FREE;
        end
        if (regs_restart[lane]) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (next_state[slot] != SLOT_SENDING) begin
              next_state[slot] = SLOT_FREE;
            end
          end
        end
        slot_state[lane] <= next_state;
      end
    end
  end

  // Beats taken of the packet at the head of the stream
  logic [INDEX_BITS:0] sent_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_beats <= '0;
    end else if (u_dut.axis_tvalid && axis_tready) begin
      sent_beats <= u_dut.axis_tlast ? '0 : sent_beats + 1'b1;
    end
  end

  // ==========================================================================
  // Byte order
  // ==========================================================================
  // One byte index is tracked, chosen freely. The byte accepted at that
  // position of each stored packet is kept per slot, and the beat of that
  // index must carry it when the slot's packet is sent.
  logic [  INDEX_BITS-1:0]                 tracked_index;
  logic [NUM_CARRIERS-1:0][SLOTS-1:0][7:0] tracked_byte;

  // A flop that only holds itself starts at any value and keeps it
  always @(posedge clk) begin
    tracked_index <= tracked_index;
  end

  always_comb begin
    assume (tracked_index < INDEX_BITS'(PACKET_BYTES));
  end

  always @(posedge clk) begin
    if (u_dut.input_write && item_position == position_t'(tracked_index)) begin
      tracked_byte[input_carrier][input_slot] <= u_dut.item_in.data;
    end
  end

  localparam int unsigned ADDRESS_BITS = $clog2(NUM_CARRIERS * SLOTS * PACKET_BYTES);
  localparam int unsigned BEAT_BITS = 8 + CARRIER_BITS + 2;

  function automatic logic [7:0] stored_byte(input carrier_index_t carrier, input logic slot);
    logic [ADDRESS_BITS-1:0] address;
    address = ADDRESS_BITS'(({carrier, slot} * PACKET_BYTES) + tracked_index);
    return u_dut.u_packet_buffer.g_flop.memory[address];
  endfunction

  // Packet at the head of the stream, draining or being read
  carrier_index_t stream_carrier;
  logic           stream_slot;
  logic           stream_uncorrectable;

  assign stream_carrier       = end_carrier;
  assign stream_slot          = end_slot;
  assign stream_uncorrectable = u_dut.drain_active ? drain_uncorrectable : u_dut.bus_uncorrectable;

  // A beat some places behind the head belongs to the next packet once the
  // count passes index 187
  function automatic logic beat_is_tracked(input int unsigned behind);
    int unsigned index;
    index = int'(sent_beats) + behind;
    if (index > LAST_INDEX) begin
      index = index - PACKET_BYTES;
    end
    return index == int'(tracked_index);
  endfunction

  function automatic logic [7:0] beat_expected(input int unsigned behind);
    if (int'(sent_beats) + behind > LAST_INDEX) begin
      return tracked_byte[bus_carrier][bus_slot];
    end
    return tracked_byte[stream_carrier][stream_slot];
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][1:0] used_count;
  logic [NUM_CARRIERS-1:0][1:0] complete_count;
  logic [2:0]                   sending_count;

  always_comb begin
    sending_count = '0;
    for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
      used_count[lane]     = '0;
      complete_count[lane] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        used_count[lane]     = used_count[lane] + (slot_state[lane][slot] != SLOT_FREE);
        complete_count[lane] = complete_count[lane] + (slot_state[lane][slot] == SLOT_COMPLETE);
        sending_count        = sending_count + (slot_state[lane][slot] == SLOT_SENDING);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Every write of carrier c lands in c's own slots, every read in the
      // slots of the carrier on the bus
      if (u_dut.input_write) begin
        assert (int'(u_dut.u_packet_buffer.write_address) >= int'(input_carrier) * CARRIER_BYTES &&
                int'(u_dut.u_packet_buffer.write_address) <
                (int'(input_carrier) + 1) * CARRIER_BYTES);
      end
      if (u_dut.buffer_read) begin
        assert (int'(u_dut.buffer_read_address) >= int'(bus_carrier) * CARRIER_BYTES &&
                int'(u_dut.buffer_read_address) < (int'(bus_carrier) + 1) * CARRIER_BYTES);
      end

      // A new packet never overwrites a stored one, and a continued packet
      // stays in its own slot
      if (u_dut.input_new_slot) begin
        assert (slot_state[input_carrier][input_slot] == SLOT_FREE);
      end else if (u_dut.input_write) begin
        assert (slot_state[input_carrier][input_slot] == SLOT_WRITING);
      end

      // A send takes the oldest complete packet, once
      if (u_dut.send_start) begin
        assert (slot_state[send_carrier][send_slot] == SLOT_COMPLETE);
        if (complete_count[send_carrier] == 2'd2) begin
          assert (send_slot == older[send_carrier]);
        end
      end
      if (u_dut.send_end) begin
        assert (slot_state[end_carrier][end_slot] == SLOT_SENDING);
      end

      // Read side: every beat read is in the beat buffer, in flight or
      // sent. A draining packet holds its last beats ahead of the first
      // beats of the packet being read.
      if (!u_dut.bus_active) begin
        assert (u_dut.u_stream.level == '0 && !u_dut.read_inflight && !u_dut.drain_active);
        assert (sent_beats == '0);
      end else if (!u_dut.drain_active) begin
        assert ((u_dut.reads_done ? (INDEX_BITS + 1)'(PACKET_BYTES) :
                                    (INDEX_BITS + 1)'(u_dut.read_index)) ==
                sent_beats + (INDEX_BITS + 1)'(u_dut.u_stream.level) +
                (INDEX_BITS + 1)'(u_dut.read_inflight));
      end else begin
        assert (!u_dut.reads_done);
        assert ((INDEX_BITS + 1)'(PACKET_BYTES) - sent_beats + (INDEX_BITS + 1)'(u_dut.read_index) ==
                (INDEX_BITS + 1)'(u_dut.u_stream.level) + (INDEX_BITS + 1)'(u_dut.read_inflight));
      end
      if (u_dut.bus_active) begin
        assert (u_dut.read_index < INDEX_BITS'(PACKET_BYTES) || u_dut.reads_done);
      end
      assert (sent_beats < (INDEX_BITS + 1)'(PACKET_BYTES));

      // Tags of the beats read: only index 187 carries TLAST, and TID and
      // TUSER are those of the beat's packet
      if (u_dut.read_inflight) begin
        assert (u_dut.read_tag_inflight.last ==
                (int'(sent_beats) + int'(u_dut.u_stream.level) == LAST_INDEX));
        if (int'(sent_beats) + int'(u_dut.u_stream.level) > LAST_INDEX) begin
          assert (u_dut.read_tag_inflight.id == CARRIER_BITS'(bus_carrier) &&
                  u_dut.read_tag_inflight.user == u_dut.bus_uncorrectable);
        end else begin
          assert (u_dut.read_tag_inflight.id == CARRIER_BITS'(stream_carrier) &&
                  u_dut.read_tag_inflight.user == stream_uncorrectable);
        end
        if (beat_is_tracked(int'(u_dut.u_stream.level))) begin
          assert (u_dut.buffer_read_data == beat_expected(int'(u_dut.u_stream.level)));
        end
      end
      for (int entry = 0; entry < STREAM_DEPTH; entry++) begin
        if (entry < int'(u_dut.u_stream.level)) begin
          logic [BEAT_BITS-1:0] beat;
          beat = u_dut.u_stream.storage[(int'(u_dut.u_stream.read_pointer) + entry) % STREAM_DEPTH];
          assert (beat[CARRIER_BITS+1] == (int'(sent_beats) + entry == LAST_INDEX));
          if (int'(sent_beats) + entry > LAST_INDEX) begin
            assert (beat[CARRIER_BITS:1] == CARRIER_BITS'(bus_carrier) &&
                    beat[0] == u_dut.bus_uncorrectable);
          end else begin
            assert (beat[CARRIER_BITS:1] == CARRIER_BITS'(stream_carrier) &&
                    beat[0] == stream_uncorrectable);
          end
          if (beat_is_tracked(entry)) begin
            assert (beat[CARRIER_BITS+9:CARRIER_BITS+2] == beat_expected(entry));
          end
        end
      end
      assert (u_dut.u_stream.level <= 2'd3 && u_dut.u_stream.read_pointer <= 2'd2 &&
              u_dut.u_stream.write_pointer <= 2'd2);
      assert ((u_dut.u_stream.read_pointer + u_dut.u_stream.level) % 3 == u_dut.u_stream.write_pointer);

      // Byte order: the beat at the tracked index carries the byte accepted
      // at that index of the packet on the stream
      if (u_dut.axis_tvalid && sent_beats == (INDEX_BITS + 1)'(tracked_index)) begin
        assert (u_dut.axis_tdata == tracked_byte[stream_carrier][stream_slot]);
      end

      // Every stored byte at the tracked index stays in its slot until sent
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_state[lane][slot] == SLOT_COMPLETE || slot_state[lane][slot] == SLOT_SENDING ||
              (slot_state[lane][slot] == SLOT_WRITING &&
               u_dut.write_index[lane] >= tracked_index)) begin
            assert (stored_byte(carrier_index_t'(lane), slot[0]) == tracked_byte[lane][slot]);
          end
        end
      end
      if (u_dut.input_write) begin
        assert (position_t'(u_dut.input_index) == item_position);
      end

      // The unit's counters agree with the slots
      assert (sending_count == 3'(u_dut.bus_active) + 3'(u_dut.drain_active));
      if (u_dut.bus_active) begin
        assert (slot_state[bus_carrier][bus_slot] == SLOT_SENDING);
      end
      if (u_dut.drain_active) begin
        assert (slot_state[u_dut.drain_carrier][drain_slot] == SLOT_SENDING);
        assert (u_dut.drain_carrier != bus_carrier || drain_slot != bus_slot);
      end
      // Slot pointers: the head follows the packets on the bus, the tail
      // follows the newest stored packet
      if (u_dut.bus_active) begin
        assert (u_dut.head_slot[bus_carrier] != bus_slot);
      end
      if (u_dut.drain_active && u_dut.drain_carrier != bus_carrier) begin
        assert (u_dut.head_slot[u_dut.drain_carrier] != drain_slot);
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        logic [1:0] stored;
        stored = used_count[lane] - 2'(u_dut.bus_active && int'(bus_carrier) == lane) -
                 2'(u_dut.drain_active && int'(u_dut.drain_carrier) == lane);
        assert ((stored == 2'd1) == (u_dut.tail_slot[lane] != u_dut.head_slot[lane]));
        if (u_dut.write_active[lane]) begin
          assert (u_dut.write_slot[lane] != u_dut.tail_slot[lane]);
          assert (u_dut.write_index[lane] < INDEX_BITS'(PACKET_BYTES - 1));
          if (u_dut.valid_in && int'(input_carrier) == lane && u_dut.item_in.first) begin
            assert (position[lane] == position_t'(1));
          end else if (u_dut.valid_in && int'(input_carrier) == lane) begin
            assert (position[lane] == position_t'(u_dut.write_index[lane]) + 2'd2 ||
                    position[lane] == '0 && u_dut.write_index[lane] == INDEX_BITS'(PACKET_BYTES - 2));
          end else begin
            assert (position[lane] == position_t'(u_dut.write_index[lane]) + 1'b1);
          end
        end
        assert (u_dut.used_slots[lane] == used_count[lane]);
        assert (u_dut.complete_slots[lane] == complete_count[lane]);
        if (u_dut.write_active[lane]) begin
          assert (slot_state[lane][u_dut.write_slot[lane]] == SLOT_WRITING);
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_state[lane][slot] == SLOT_WRITING) begin
            assert (u_dut.write_active[lane] && u_dut.write_slot[lane] == slot);
          end
        end
        if (complete_count[lane] != 2'd0) begin
          assert (slot_state[lane][u_dut.head_slot[lane]] == SLOT_COMPLETE);
        end
        if (complete_count[lane] == 2'd2) begin
          assert (u_dut.head_slot[lane] == older[lane]);
        end
      end
    end
  end

endmodule

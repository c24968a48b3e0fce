// ============================================================================
// svk_formal_output.sv : output slot ownership and packet bookkeeping proofs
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
  logic           input_slot;
  logic           send_slot;
  logic           end_slot;

  assign input_carrier = u_dut.carrier_in;
  assign input_slot    = u_dut.input_slot;
  assign send_carrier  = u_dut.grant_carrier;
  assign send_slot     = u_dut.head_slot[send_carrier];
  assign end_carrier   = u_dut.bus_carrier;
  assign end_slot      = u_dut.bus_slot;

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

  // Beats of the packet on the bus taken so far
  logic [INDEX_BITS:0] sent_beats;

  always @(posedge clk) begin
    if (!rst_n || u_dut.send_start) begin
      sent_beats <= '0;
    end else if (u_dut.axis_tvalid && axis_tready) begin
      sent_beats <= sent_beats + 1'b1;
    end
  end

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
        assert (int'(u_dut.buffer_read_address) >= int'(end_carrier) * CARRIER_BYTES &&
                int'(u_dut.buffer_read_address) < (int'(end_carrier) + 1) * CARRIER_BYTES);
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

      // Read side: every beat read is in the beat buffer, in flight or sent,
      // and only the beat of index 187 carries TLAST
      if (!u_dut.bus_active) begin
        assert (u_dut.u_stream.level == '0 && !u_dut.read_inflight);
      end else begin
        assert ((u_dut.reads_done ? (INDEX_BITS + 1)'(PACKET_BYTES) :
                                    (INDEX_BITS + 1)'(u_dut.read_index)) ==
                sent_beats + (INDEX_BITS + 1)'(u_dut.u_stream.level) +
                (INDEX_BITS + 1)'(u_dut.read_inflight));
        assert (u_dut.read_index < INDEX_BITS'(PACKET_BYTES) || u_dut.reads_done);
        if (u_dut.read_inflight) begin
          assert (u_dut.read_last_inflight ==
                  (sent_beats + (INDEX_BITS + 1)'(u_dut.u_stream.level) ==
                   (INDEX_BITS + 1)'(PACKET_BYTES - 1)));
        end
        for (int entry = 0; entry < 3; entry++) begin
          if (entry < int'(u_dut.u_stream.level)) begin
            assert (u_dut.u_stream.storage[(int'(u_dut.u_stream.read_pointer) + entry) % 3][CARRIER_BITS+1] ==
                    (sent_beats + (INDEX_BITS + 1)'(entry) == (INDEX_BITS + 1)'(PACKET_BYTES - 1)));
          end
        end
      end
      assert (u_dut.u_stream.level <= 2'd3 && u_dut.u_stream.read_pointer <= 2'd2 &&
              u_dut.u_stream.write_pointer <= 2'd2);
      assert ((u_dut.u_stream.read_pointer + u_dut.u_stream.level) % 3 == u_dut.u_stream.write_pointer);

      // The unit's counters agree with the slots
      assert (sending_count == 3'(u_dut.bus_active));
      if (u_dut.bus_active) begin
        assert (slot_state[end_carrier][end_slot] == SLOT_SENDING);
      end
      // Slot pointers: the head follows the packet on the bus, the tail
      // follows the newest stored packet
      if (u_dut.bus_active) begin
        assert (u_dut.head_slot[end_carrier] != end_slot);
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        logic [1:0] stored;
        stored = used_count[lane] - 2'(u_dut.bus_active && int'(end_carrier) == lane);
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

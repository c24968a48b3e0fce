// ============================================================================
// svk_output.sv : per-carrier packet buffers and AXI4-Stream master
// ============================================================================

module svk_output
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                   rs_output_valid,
    input  svk_packet_byte_t                       rs_output_item,
    output logic                                   axis_tvalid,
    input  logic                                   axis_tready,
    output logic                [             7:0] axis_tdata,
    output logic                                   axis_tlast,
    output logic                [CARRIER_BITS-1:0] axis_tid,
    output logic                                   axis_tuser,
    input  logic                [NUM_CARRIERS-1:0] axis_carrier_ready,
    output logic                [NUM_CARRIERS-1:0] output_regs_delivered,
    output logic                [NUM_CARRIERS-1:0] output_regs_dropped,
    output logic                [NUM_CARRIERS-1:0] output_regs_idle
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned PACKET_SLOTS = 2;
  localparam int unsigned SLOT_BITS = $clog2(PACKET_SLOTS);
  localparam int unsigned COUNT_BITS = $clog2(PACKET_SLOTS + 1);
  localparam int unsigned INDEX_BITS = $clog2(PACKET_BYTES);
  localparam int unsigned BUFFER_DEPTH = NUM_CARRIERS * PACKET_SLOTS * PACKET_BYTES;
  localparam int unsigned BUFFER_ADDRESS_BITS = $clog2(BUFFER_DEPTH);
  localparam int unsigned LAST_INDEX = PACKET_BYTES - 1;
  localparam int unsigned STREAM_DEPTH = 3;
  localparam int unsigned STREAM_LEVEL_BITS = $clog2(STREAM_DEPTH + 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [INDEX_BITS-1:0] byte_index_t;

  typedef struct packed {
    logic                    last;
    logic [CARRIER_BITS-1:0] id;
    logic                    user;
  } svk_output_tag_t;

  typedef struct packed {
    logic [7:0]      data;
    svk_output_tag_t tag;
  } svk_output_beat_t;

  function automatic logic [BUFFER_ADDRESS_BITS-1:0] buffer_address(
      input carrier_index_t carrier, input slot_t slot, input byte_index_t index);
    return BUFFER_ADDRESS_BITS'(({carrier, slot} * PACKET_BYTES) + index);
  endfunction

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic             valid_in;
  svk_packet_byte_t item_in;
  carrier_index_t   carrier_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_in <= 1'b0;
    end else begin
      valid_in <= rs_output_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rs_output_valid) begin
      item_in <= rs_output_item;
    end
  end

  assign carrier_in = item_in.tag.carrier[CARRIER_INDEX_BITS-1:0];

  // ==========================================================================
  // Per-carrier slot bookkeeping
  // ==========================================================================
  logic        [NUM_CARRIERS-1:0]                   write_active;
  slot_t       [NUM_CARRIERS-1:0]                   write_slot;
  byte_index_t [NUM_CARRIERS-1:0]                   write_index;
  slot_t       [NUM_CARRIERS-1:0]                   head_slot;
  slot_t       [NUM_CARRIERS-1:0]                   tail_slot;
  count_t      [NUM_CARRIERS-1:0]                   used_slots;
  count_t      [NUM_CARRIERS-1:0]                   complete_slots;
  logic        [NUM_CARRIERS-1:0][PACKET_SLOTS-1:0] slot_uncorrectable;

  logic                                             input_current;
  logic                                             input_discarded;
  logic                                             input_first;
  logic                                             input_continue;
  logic                                             input_new_slot;
  logic                                             input_drop_full;
  logic                                             input_write;
  logic                                             input_complete;
  slot_t                                            input_slot;
  byte_index_t                                      input_index;

  assign input_current   = valid_in && regs_state[carrier_in].enable &&
                           (regs_state[carrier_in].epoch == item_in.tag.epoch) &&
                           !regs_restart[carrier_in];
  assign input_discarded = item_in.uncorrectable && regs_config[carrier_in].drop_uncorrectable;
  assign input_first = input_current && item_in.first && !input_discarded;
  assign input_continue = input_current && !item_in.first && write_active[carrier_in];

  // A packet that restarts over a truncated one keeps the truncated one's slot
  assign input_new_slot  = input_first && !write_active[carrier_in] &&
                           (used_slots[carrier_in] != COUNT_BITS'(PACKET_SLOTS));
  assign input_drop_full = input_first && !write_active[carrier_in] &&
                           (used_slots[carrier_in] == COUNT_BITS'(PACKET_SLOTS));
  assign input_write     = input_new_slot || (input_first && write_active[carrier_in]) ||
                           input_continue;
  assign input_slot = write_active[carrier_in] ? write_slot[carrier_in] : tail_slot[carrier_in];
  assign input_index = item_in.first ? '0 : write_index[carrier_in] + 1'b1;
  assign input_complete = input_write && item_in.last && (input_index == INDEX_BITS'(LAST_INDEX));

  // ==========================================================================
  // Packet buffer
  // ==========================================================================
  logic                           buffer_read;
  logic [BUFFER_ADDRESS_BITS-1:0] buffer_read_address;
  logic [                    7:0] buffer_read_data;

  svk_ram_1r1w #(
      .DEPTH (BUFFER_DEPTH),
      .WIDTH (8),
      .BYPASS(1'b0)
  ) u_packet_buffer (
      .clk          (clk),
      .write_enable (input_write),
      .write_address(buffer_address(carrier_in, input_slot, input_index)),
      .write_data   (item_in.data),
      .read_enable  (buffer_read),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  // ==========================================================================
  // Arbiter and read issue
  // ==========================================================================
  logic                                     bus_active;
  carrier_index_t                           bus_carrier;
  slot_t                                    bus_slot;
  svk_epoch_t                               bus_epoch;
  logic                                     bus_uncorrectable;
  byte_index_t                              read_index;
  logic                                     reads_done;
  logic                                     read_last;
  logic                                     read_inflight;
  svk_output_tag_t                          read_tag_inflight;
  carrier_index_t                           last_grant;

  logic                                     drain_active;
  carrier_index_t                           drain_carrier;
  svk_epoch_t                               drain_epoch;

  logic             [     NUM_CARRIERS-1:0] candidates;
  logic                                     grant_valid;
  carrier_index_t                           grant_carrier;
  logic                                     send_start;
  logic                                     send_handover;
  logic                                     send_end;
  logic                                     bus_end;
  logic                                     drain_end;
  carrier_index_t                           end_carrier;

  // Read credits keep the stream buffer from overflowing, which the checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     stream_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     stream_pop_valid;
  svk_output_beat_t                         stream_push_beat;
  svk_output_beat_t                         stream_pop_beat;
  logic             [STREAM_LEVEL_BITS-1:0] stream_level;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      candidates[carrier] = (complete_slots[carrier] != '0) && axis_carrier_ready[carrier] &&
                            regs_state[carrier].enable && !regs_restart[carrier];
    end
  end

  // Round robin, starting after the last carrier granted
  always_comb begin
    grant_valid   = 1'b0;
    grant_carrier = '0;
    for (int offset = NUM_CARRIERS; offset >= 1; offset--) begin
      int unsigned candidate;
      candidate = int'(last_grant) + offset;
      if (candidate >= NUM_CARRIERS) begin
        candidate = candidate - NUM_CARRIERS;
      end
      if (candidates[candidate]) begin
        grant_valid   = 1'b1;
        grant_carrier = carrier_index_t'(candidate);
      end
    end
  end

  // A packet is granted as soon as the one on the bus has its last byte read,
  // so its beats follow in the stream buffer without an idle clock. The older
  // packet then moves to the drain registers until its TLAST is taken.
  assign read_last = buffer_read && (read_index == INDEX_BITS'(LAST_INDEX));
  assign send_start = grant_valid && (!bus_active || reads_done || read_last);
  assign send_end = axis_tvalid && axis_tready && axis_tlast;
  assign drain_end = send_end && drain_active;
  assign bus_end = send_end && !drain_active;
  assign send_handover = send_start && bus_active && !bus_end;
  assign end_carrier = drain_active ? drain_carrier : bus_carrier;
  assign buffer_read = bus_active && !reads_done &&
                       ((STREAM_LEVEL_BITS + 1)'(stream_level) + read_inflight <
                        (STREAM_LEVEL_BITS + 1)'(STREAM_DEPTH));
  assign buffer_read_address = buffer_address(bus_carrier, bus_slot, read_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_active    <= 1'b0;
      reads_done    <= 1'b0;
      read_inflight <= 1'b0;
      last_grant    <= '0;
      drain_active  <= 1'b0;
    end else begin
      read_inflight <= buffer_read;
      if (read_last) begin
        reads_done <= 1'b1;
      end
      if (send_start) begin
        bus_active <= 1'b1;
        reads_done <= 1'b0;
        last_grant <= grant_carrier;
      end else if (bus_end) begin
        bus_active <= 1'b0;
      end
      if (send_handover) begin
        drain_active <= 1'b1;
      end else if (drain_end) begin
        drain_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_start) begin
      bus_carrier       <= grant_carrier;
      bus_slot          <= head_slot[grant_carrier];
      bus_epoch         <= regs_state[grant_carrier].epoch;
      bus_uncorrectable <= slot_uncorrectable[grant_carrier][head_slot[grant_carrier]];
      read_index        <= '0;
    end else if (buffer_read) begin
      read_index <= read_index + 1'b1;
    end
    if (send_handover) begin
      drain_carrier <= bus_carrier;
      drain_epoch   <= bus_epoch;
    end
    if (buffer_read) begin
      read_tag_inflight.last <= (read_index == INDEX_BITS'(LAST_INDEX));
      read_tag_inflight.id   <= CARRIER_BITS'(bus_carrier);
      read_tag_inflight.user <= bus_uncorrectable;
    end
  end

  // ==========================================================================
  // Slot state update
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active   <= '0;
      head_slot      <= '0;
      tail_slot      <= '0;
      used_slots     <= '0;
      complete_slots <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        logic   here;
        logic   starts;
        logic   ends;
        count_t used_next;
        count_t complete_next;
        here          = (carrier_in == carrier_index_t'(carrier));
        starts        = send_start && (grant_carrier == carrier_index_t'(carrier));
        ends          = send_end && (end_carrier == carrier_index_t'(carrier));
        used_next     = used_slots[carrier];
        complete_next = complete_slots[carrier];
        if (here && input_new_slot) begin
          used_next = used_next + 1'b1;
          tail_slot[carrier] <= tail_slot[carrier] + 1'b1;
        end
        if (ends) begin
          used_next = used_next - 1'b1;
        end
        if (here && input_complete) begin
          complete_next = complete_next + 1'b1;
        end
        if (starts) begin
          complete_next = complete_next - 1'b1;
          head_slot[carrier] <= head_slot[carrier] + 1'b1;
        end
        if (here && input_write) begin
          write_active[carrier] <= !input_complete;
        end

        // Restart keeps only the packets on the bus
        if (regs_restart[carrier]) begin
          write_active[carrier] <= 1'b0;
          tail_slot[carrier]    <= head_slot[carrier];
          complete_next = '0;
          used_next = COUNT_BITS'(bus_active && bus_carrier == carrier_index_t'(carrier) &&
                                  !bus_end) +
                      COUNT_BITS'(drain_active && drain_carrier == carrier_index_t'(carrier) &&
                                  !drain_end);
        end
        used_slots[carrier]     <= used_next;
        complete_slots[carrier] <= complete_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_write) begin
      write_slot[carrier_in]  <= input_slot;
      write_index[carrier_in] <= input_index;
    end
    if (input_write && item_in.first) begin
      slot_uncorrectable[carrier_in][input_slot] <= item_in.uncorrectable;
    end
  end

  // ==========================================================================
  // Stream buffer and AXI4-Stream
  // ==========================================================================
  always_comb begin
    stream_push_beat.data = buffer_read_data;
    stream_push_beat.tag  = read_tag_inflight;
  end

  svk_fifo #(
      .WIDTH($bits(svk_output_beat_t)),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(read_inflight),
      .push_ready(stream_push_ready),
      .push_data (stream_push_beat),
      .pop_valid (stream_pop_valid),
      .pop_ready (axis_tready),
      .pop_data  (stream_pop_beat),
      .level     (stream_level)
  );

  assign axis_tvalid = stream_pop_valid;
  assign axis_tdata  = stream_pop_beat.data;
  // The stream FIFO's data has no reset, so TLAST is gated to stay known while
  // TVALID is low.
  assign axis_tlast  = stream_pop_valid && stream_pop_beat.tag.last;
  assign axis_tid    = stream_pop_beat.tag.id;
  assign axis_tuser  = stream_pop_beat.tag.user;

  // ==========================================================================
  // Events and idle
  // ==========================================================================
  logic           [NUM_CARRIERS-1:0] delivered_next;
  logic           [NUM_CARRIERS-1:0] dropped_next;
  logic           [NUM_CARRIERS-1:0] idle_next;
  logic           [NUM_CARRIERS-1:0] delivered_q;
  logic           [NUM_CARRIERS-1:0] dropped_q;
  logic           [NUM_CARRIERS-1:0] idle_q;
  carrier_index_t                    arriving_carrier;

  assign arriving_carrier = rs_output_item.tag.carrier[CARRIER_INDEX_BITS-1:0];

  always_comb begin
    delivered_next = '0;
    dropped_next   = '0;
    idle_next      = '1;
    if (send_end) begin
      delivered_next[end_carrier] = 1'b1;
    end
    if (input_drop_full) begin
      dropped_next[carrier_in] = 1'b1;
    end
    if (bus_active && bus_epoch != regs_state[bus_carrier].epoch) begin
      idle_next[bus_carrier] = 1'b0;
    end
    if (drain_active && drain_epoch != regs_state[drain_carrier].epoch) begin
      idle_next[drain_carrier] = 1'b0;
    end
    if (valid_in && item_in.tag.epoch != regs_state[carrier_in].epoch) begin
      idle_next[carrier_in] = 1'b0;
    end

    // Idle leaves a clock late, so an item of an old run crossing into the
    // input register is counted here while the decoder no longer reports it
    if (rs_output_valid && rs_output_item.tag.epoch != regs_state[arriving_carrier].epoch) begin
      idle_next[arriving_carrier] = 1'b0;
    end

    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (regs_restart[carrier] && (write_active[carrier] || complete_slots[carrier] != '0)) begin
        idle_next[carrier] = 1'b0;
      end
    end
  end

  // Registered so that no path runs from a unit input to a unit output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
      dropped_q   <= '0;
      idle_q      <= '1;
    end else begin
      delivered_q <= delivered_next;
      dropped_q   <= dropped_next;
      idle_q      <= idle_next;
    end
  end

  assign output_regs_delivered = delivered_q;
  assign output_regs_dropped   = dropped_q;
  assign output_regs_idle      = idle_q;

endmodule

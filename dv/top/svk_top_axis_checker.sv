// ============================================================================
// svk_top_axis_checker.sv : AXI4-Stream packet assertions at the top
// ============================================================================

module svk_top_axis_checker #(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned CARRIER_BITS = 4,
  parameter int unsigned PACKET_BYTES = 188
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    axis_tvalid,
  input logic                    axis_tready,
  input logic [7:0]              axis_tdata,
  input logic                    axis_tlast,
  input logic [CARRIER_BITS-1:0] axis_tid,
  input logic                    axis_tuser,
  input logic [NUM_CARRIERS-1:0] axis_carrier_ready
);

  localparam int unsigned BEAT_BITS      = $clog2(PACKET_BYTES + 1);
  localparam int unsigned READY_AGE_BITS = 4;
  localparam int unsigned READY_AGE_MAX  = 8;

  logic                    beat_accepted;
  logic                    in_packet_q;
  logic [BEAT_BITS-1:0]    beat_count_q;
  logic [CARRIER_BITS-1:0] packet_tid_q;
  logic                    packet_tuser_q;
  logic                    first_waiting_q;
  logic                    first_presented;
  logic [READY_AGE_BITS-1:0] ready_age_q[NUM_CARRIERS];

  assign beat_accepted   = axis_tvalid && axis_tready;
  assign first_presented = axis_tvalid && !in_packet_q && !first_waiting_q;

  // --------------------------------------------------------------------------
  // Packet tracking
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q    <= 1'b0;
      beat_count_q   <= '0;
      packet_tid_q   <= '0;
      packet_tuser_q <= 1'b0;
    end else if (beat_accepted) begin
      in_packet_q    <= !axis_tlast;
      beat_count_q   <= axis_tlast ? '0 : beat_count_q + 1'b1;
      packet_tid_q   <= axis_tid;
      packet_tuser_q <= axis_tuser;
    end
  end

  // first byte offered but not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_waiting_q <= 1'b0;
    end else begin
      first_waiting_q <= axis_tvalid && !in_packet_q && !axis_tready;
    end
  end

  // Clocks since each carrier-ready bit was last seen high. The clock at which
  // the arbiter samples the bit is not visible, so a start is accepted when the
  // bit was high at one of the last READY_AGE_MAX edges.
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_ready_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_age_q[c] <= READY_AGE_BITS'(READY_AGE_MAX);
      end else if (axis_carrier_ready[c]) begin
        ready_age_q[c] <= '0;
      end else if (ready_age_q[c] != READY_AGE_BITS'(READY_AGE_MAX)) begin
        ready_age_q[c] <= ready_age_q[c] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset behaviour
  // --------------------------------------------------------------------------
  a_tvalid_low_in_reset: assert property (@(posedge clk) !rst_n |-> !axis_tvalid)
    else $error("axis: TVALID high in reset");

  a_tvalid_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(axis_tvalid))
    else $error("axis: TVALID unknown");

  a_tready_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({axis_tready, axis_carrier_ready}))
    else $error("axis: TREADY or carrier ready unknown");

  a_payload_known: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid |-> !$isunknown({axis_tdata, axis_tlast, axis_tid, axis_tuser}))
    else $error("axis: payload unknown while TVALID");

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  a_hold_until_ready: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && !axis_tready |=> axis_tvalid &&
      $stable({axis_tdata, axis_tlast, axis_tid, axis_tuser}))
    else $error("axis: payload changed or TVALID dropped before TREADY");

  // --------------------------------------------------------------------------
  // Whole packets
  // --------------------------------------------------------------------------
  a_last_on_final_byte: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid |-> axis_tlast == (beat_count_q == BEAT_BITS'(PACKET_BYTES - 1)))
    else $error("axis: TLAST not on byte %0d of the packet", PACKET_BYTES);

  a_first_byte_sync: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && !in_packet_q |-> axis_tdata == 8'h47)
    else $error("axis: packet does not start with 0x47");

  a_tid_constant: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && in_packet_q |-> axis_tid == packet_tid_q)
    else $error("axis: TID changed inside a packet");

  a_tuser_constant: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && in_packet_q |-> axis_tuser == packet_tuser_q)
    else $error("axis: TUSER changed inside a packet");

  a_tid_in_range: assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid |-> 32'(axis_tid) < NUM_CARRIERS)
    else $error("axis: TID %0d outside the build", axis_tid);

  a_valid_held_in_packet: assert property (@(posedge clk) disable iff (!rst_n)
    in_packet_q |-> axis_tvalid)
    else $error("axis: TVALID dropped inside a packet");

  a_start_needs_carrier_ready: assert property (@(posedge clk) disable iff (!rst_n)
    first_presented |-> ready_age_q[axis_tid] < READY_AGE_BITS'(READY_AGE_MAX))
    else $error("axis: packet of carrier %0d started while its sink was not ready", axis_tid);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_stall_in_packet: cover property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && !axis_tready && in_packet_q);
  c_back_to_back: cover property (@(posedge clk) disable iff (!rst_n)
    beat_accepted && axis_tlast ##1 axis_tvalid);
  c_tuser_packet: cover property (@(posedge clk) disable iff (!rst_n)
    beat_accepted && axis_tlast && axis_tuser);

endmodule

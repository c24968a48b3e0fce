// ============================================================================
// svk_output_packet_checker.sv : slot ownership and packet order
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_output_packet_checker
  import svk_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned ADDRESS_BITS       = $clog2(NUM_CARRIERS * 2 * PACKET_BYTES)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input logic             [    NUM_CARRIERS-1:0]  regs_restart,
    input logic                                     input_write,
    input logic                                     input_complete,
    input logic             [CARRIER_INDEX_BITS-1:0] input_carrier,
    input svk_packet_byte_t                         input_item,
    input logic             [    ADDRESS_BITS-1:0]  write_address,
    input logic                                     read_enable,
    input logic             [    ADDRESS_BITS-1:0]  read_address,
    input logic                                     send_start,
    input logic             [CARRIER_INDEX_BITS-1:0] send_carrier,
    input logic             [CARRIER_INDEX_BITS-1:0] bus_carrier,
    input logic                                     axis_tvalid,
    input logic                                     axis_tready,
    input logic             [                 7:0]  axis_tdata,
    input logic                                     axis_tlast,
    input logic                                     axis_tuser
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned CARRIER_BYTES = 2 * PACKET_BYTES;

  // ==========================================================================
  // Slot ownership
  // ==========================================================================
  a_write_in_own_slots :
  assert property (input_write |->
      int'(write_address) >= int'(input_carrier) * CARRIER_BYTES &&
      int'(write_address) < (int'(input_carrier) + 1) * CARRIER_BYTES);

  a_read_in_own_slots :
  assert property (read_enable |->
      int'(read_address) >= int'(bus_carrier) * CARRIER_BYTES &&
      int'(read_address) < (int'(bus_carrier) + 1) * CARRIER_BYTES);

  // ==========================================================================
  // Packet order
  // ==========================================================================
  // Each stored packet leaves a signature of its flag and bytes in its
  // carrier's queue. A send takes the oldest, and the packets on the stream
  // must match the sends in order, so a lost, repeated, reordered or altered
  // packet fails.
  typedef logic [31:0] signature_t;

  function automatic signature_t next_signature(input signature_t signature,
                                                input logic [7:0] data);
    return {signature[30:0], signature[31]} ^ {signature[7:0], 16'h0, data};
  endfunction

  signature_t                         stored_signature[NUM_CARRIERS];
  signature_t                         accepted        [NUM_CARRIERS][$];
  signature_t                         expected        [$];
  signature_t                         sent_signature;
  signature_t                         sent_next;
  logic                               in_packet;
  logic                               send_unaccepted;
  int unsigned                        accepted_count  [NUM_CARRIERS];

  assign sent_next = next_signature(in_packet ? sent_signature : signature_t'(axis_tuser),
                                    axis_tdata);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        accepted[lane].delete();
        accepted_count[lane] <= 0;
      end
      expected.delete();
      in_packet       <= 1'b0;
      send_unaccepted <= 1'b0;
    end else begin
      send_unaccepted <= 1'b0;
      if (input_write) begin
        stored_signature[input_carrier] <= next_signature(
            input_item.first ? signature_t'(input_item.uncorrectable) :
                               stored_signature[input_carrier], input_item.data);
      end
      if (input_complete) begin
        accepted[input_carrier].push_back(next_signature(stored_signature[input_carrier],
                                                         input_item.data));
      end
      if (send_start) begin
        if (accepted[send_carrier].size() == 0) begin
          send_unaccepted <= 1'b1;
        end else begin
          expected.push_back(accepted[send_carrier].pop_front());
        end
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          accepted[lane].delete();
        end
        accepted_count[lane] <= accepted[lane].size();
      end
      if (axis_tvalid && axis_tready) begin
        in_packet      <= !axis_tlast;
        sent_signature <= sent_next;
        if (axis_tlast && expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
    end
  end

  a_send_accepted :
  assert property (!send_unaccepted);

  a_packet_in_order :
  assert property (axis_tvalid && axis_tready && axis_tlast |->
      expected.size() != 0 && sent_next == expected[0]);

  for (genvar lane = 0; lane < NUM_CARRIERS; lane++) begin : g_lane
    a_accepted_in_slots :
    assert property (accepted_count[lane] <= 2);
  end

endmodule

bind svk_output svk_output_packet_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_packet_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_restart  (regs_restart),
    .input_write   (input_write),
    .input_complete(input_complete),
    .input_carrier (carrier_in),
    .input_item    (item_in),
    .write_address (u_packet_buffer.write_address),
    .read_enable   (buffer_read),
    .read_address  (buffer_read_address),
    .send_start    (send_start),
    .send_carrier  (grant_carrier),
    .bus_carrier   (bus_carrier),
    .axis_tvalid   (axis_tvalid),
    .axis_tready   (axis_tready),
    .axis_tdata    (axis_tdata),
    .axis_tlast    (axis_tlast),
    .axis_tuser    (axis_tuser)
);

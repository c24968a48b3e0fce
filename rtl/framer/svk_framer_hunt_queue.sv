// ============================================================================
// svk_framer_hunt_queue.sv : per-carrier sync candidate queues
// ============================================================================

module svk_framer_hunt_queue
  import svk_framer_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    parameter  int unsigned DEPTH              = HUNT_DEPTH,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned SLOT_BITS          = $clog2(DEPTH),
    localparam int unsigned LEVEL_BITS         = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CARRIERS-1:0] flush,

    input  logic                                            operate,
    input  logic                   [CARRIER_INDEX_BITS-1:0] carrier,
    input  logic                                            pop,
    input  logic                                            push,
    input  svk_framer_hunt_entry_t                          push_entry,
    output logic                                            head_valid,
    output svk_framer_hunt_entry_t                          head_entry,
    output logic                                            full
);

  localparam int unsigned RAM_DEPTH = NUM_CARRIERS * DEPTH;
  localparam int unsigned ADDRESS_BITS = $clog2(RAM_DEPTH);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [LEVEL_BITS-1:0] level_t;
  typedef logic [ADDRESS_BITS-1:0] address_t;

  // Pointers wrap by overflow
  if (DEPTH != (1 << SLOT_BITS)) begin : g_depth_check
    $error("svk_framer_hunt_queue: DEPTH must be a power of two");
  end

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  // The head of every queue sits in flops, so the sync stage compares it in
  // the clock of the bit. The rest waits in RAM and refills the head two
  // clocks after a pop, well before the next candidate can fall due.
  logic                   [NUM_CARRIERS-1:0] heads_valid;
  svk_framer_hunt_entry_t [NUM_CARRIERS-1:0] heads;
  logic                   [NUM_CARRIERS-1:0] fetching;
  slot_t                  [NUM_CARRIERS-1:0] read_pointers;
  slot_t                  [NUM_CARRIERS-1:0] write_pointers;
  level_t                 [NUM_CARRIERS-1:0] stored;

  // ==========================================================================
  // Operation of one carrier
  // ==========================================================================
  logic                                      head_free;
  logic                                      refill;
  logic                                      push_head;
  logic                                      push_memory;

  assign head_valid = heads_valid[carrier];
  assign head_entry = heads[carrier];

  assign head_free = !heads_valid[carrier] || pop;
  assign refill = operate && head_free && !fetching[carrier] && (stored[carrier] != '0);
  assign full = (stored[carrier] == level_t'(DEPTH)) && !(head_free && !fetching[carrier]);
  assign push_head = operate && push && head_free && !fetching[carrier] && (stored[carrier] == '0);
  assign push_memory = operate && push && !push_head && !full;

  // ==========================================================================
  // Memory stage
  // ==========================================================================
  logic                   write_valid_s1;
  address_t               write_address_s1;
  svk_framer_hunt_entry_t write_entry_s1;
  logic                   read_valid_s1;
  address_t               read_address_s1;
  carrier_index_t         read_carrier_s1;
  logic                   read_valid_s2;
  carrier_index_t         read_carrier_s2;
  svk_framer_hunt_entry_t read_entry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      read_valid_s1  <= 1'b0;
      read_valid_s2  <= 1'b0;
    end else begin
      write_valid_s1 <= push_memory;
      read_valid_s1  <= refill;
      read_valid_s2  <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_memory) begin
      write_address_s1 <= address_t'({carrier, write_pointers[carrier]});
      write_entry_s1   <= push_entry;
    end
    if (refill) begin
      read_address_s1 <= address_t'({carrier, read_pointers[carrier]});
      read_carrier_s1 <= carrier;
    end
    if (read_valid_s1) begin
      read_carrier_s2 <= read_carrier_s1;
    end
  end

  // A full queue can refill and push in one clock, which writes and reads
  // the same word, and the wrapper then returns the old word as needed.
  svk_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH ($bits(svk_framer_hunt_entry_t)),
      .BYPASS(1'b0)
  ) u_entries (
      .clk          (clk),
      .write_enable (write_valid_s1),
      .write_address(write_address_s1),
      .write_data   (write_entry_s1),
      .read_enable  (read_valid_s1),
      .read_address (read_address_s1),
      .read_data    (read_entry_s2)
  );

  // ==========================================================================
  // Pointers and heads
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heads_valid    <= '0;
      fetching       <= '0;
      read_pointers  <= '0;
      write_pointers <= '0;
      stored         <= '0;
    end else begin
      if (operate && pop) begin
        heads_valid[carrier] <= 1'b0;
      end
      if (push_head) begin
        heads_valid[carrier] <= 1'b1;
      end
      if (refill) begin
        fetching[carrier]      <= 1'b1;
        read_pointers[carrier] <= read_pointers[carrier] + 1'b1;
      end
      if (push_memory) begin
        write_pointers[carrier] <= write_pointers[carrier] + 1'b1;
      end
      if (refill != push_memory) begin
        stored[carrier] <= push_memory ? stored[carrier] + 1'b1 : stored[carrier] - 1'b1;
      end

      // A flushed carrier ignores the read still in flight
      if (read_valid_s2 && fetching[read_carrier_s2]) begin
        heads_valid[read_carrier_s2] <= 1'b1;
        fetching[read_carrier_s2]    <= 1'b0;
      end

      for (int index = 0; index < NUM_CARRIERS; index++) begin
        if (flush[index]) begin
          heads_valid[index]    <= 1'b0;
          fetching[index]       <= 1'b0;
          read_pointers[index]  <= '0;
          write_pointers[index] <= '0;
          stored[index]         <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_head) begin
      heads[carrier] <= push_entry;
    end
    if (read_valid_s2 && fetching[read_carrier_s2]) begin
      heads[read_carrier_s2] <= read_entry_s2;
    end
  end

endmodule

// ============================================================================
// svk_common_checker_context_store.sv : context ownership assertions
// ============================================================================

module svk_common_checker_context_store #(
    parameter  int unsigned             NUM_CARRIERS = 16,
    parameter  int unsigned             WIDTH        = 32,
    parameter  logic        [WIDTH-1:0] INITIAL      = '0,
    parameter  int unsigned             READ_LATENCY = 1,
    localparam int unsigned             INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,
    input logic                    read_enable,
    input logic [  INDEX_BITS-1:0] read_carrier,
    input logic [       WIDTH-1:0] read_data,
    input logic                    write_enable,
    input logic [  INDEX_BITS-1:0] write_carrier,
    input logic [       WIDTH-1:0] write_data
);

  // ==========================================================================
  // Shadow contexts
  // ==========================================================================
  // One word per carrier, written by its own writes alone and set back to
  // INITIAL by its restart
  logic [NUM_CARRIERS-1:0][WIDTH-1:0] shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= {NUM_CARRIERS{INITIAL}};
    end else begin
      if (write_enable) begin
        shadow[write_carrier] <= write_data;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          shadow[carrier] <= INITIAL;
        end
      end
    end
  end

  // ==========================================================================
  // Reads in flight
  // ==========================================================================
  logic [READ_LATENCY-1:0]                 read_pending;
  logic [READ_LATENCY-1:0][INDEX_BITS-1:0] read_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= '0;
      read_owner   <= '0;
    end else begin
      read_pending[0] <= read_enable;
      read_owner[0]   <= read_carrier;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        read_pending[stage] <= read_pending[stage-1];
        read_owner[stage]   <= read_owner[stage-1];
      end
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // A read returns its own carrier's word as it stands in the clock before
  // the data, whatever the other carriers read and write meanwhile
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending[READ_LATENCY-1] |-> read_data == shadow[read_owner[READ_LATENCY-1]]);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable |-> 32'(read_carrier) < NUM_CARRIERS);

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> 32'(write_carrier) < NUM_CARRIERS);

endmodule

bind svk_context_store svk_common_checker_context_store #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .WIDTH       (WIDTH),
    .INITIAL     (INITIAL),
    .READ_LATENCY(READ_LATENCY)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_restart (regs_restart),
    .read_enable  (read_enable),
    .read_carrier (read_carrier),
    .read_data    (read_data),
    .write_enable (write_enable),
    .write_carrier(write_carrier),
    .write_data   (write_data)
);

// ============================================================================
// svk_timing_context.sv : per-carrier history store with write forwarding
// ============================================================================

module svk_timing_context #(
    parameter  int unsigned NUM_CARRIERS = 16,
    parameter  int unsigned WIDTH        = 32,
    localparam int unsigned INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [NUM_CARRIERS-1:0] regs_restart,
    input  logic                    read_enable,
    input  logic [  INDEX_BITS-1:0] read_carrier,
    output logic [       WIDTH-1:0] read_data,
    input  logic                    write_enable,
    input  logic [  INDEX_BITS-1:0] write_carrier,
    input  logic [       WIDTH-1:0] write_data
);

  // ==========================================================================
  // Valid flags
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] valid_q;
  logic                    read_valid_q;
  logic [       WIDTH-1:0] read_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (write_enable) begin
        valid_q[write_carrier] <= 1'b1;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          valid_q[carrier] <= 1'b0;
        end
      end
    end
  end

  // The write of the clock of the read is forwarded, as the RAM bypass does
  always_ff @(posedge clk) begin
    read_valid_q <= !regs_restart[read_carrier] &&
                    (valid_q[read_carrier] || (write_enable && (write_carrier == read_carrier)));
  end

  // ==========================================================================
  // Store
  // ==========================================================================
  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH (WIDTH),
      .BYPASS(1'b1)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_carrier),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_carrier),
      .read_data    (read_word)
  );

  assign read_data = read_valid_q ? read_word : '0;

endmodule

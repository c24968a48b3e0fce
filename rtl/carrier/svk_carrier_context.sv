// ============================================================================
// svk_carrier_context.sv : per-carrier loop and estimator context store
// ============================================================================

module svk_carrier_context
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,

    input  logic                                        front_read_c0,
    input  logic               [CARRIER_INDEX_BITS-1:0] front_carrier_c0,
    output svk_carrier_front_t                          context_front_c1,
    input  logic                                        back_read_c2,
    input  logic               [CARRIER_INDEX_BITS-1:0] back_carrier_c2,
    output svk_carrier_back_t                           context_back_c3,

    input logic                                        write_c6,
    input logic               [CARRIER_INDEX_BITS-1:0] write_carrier_c6,
    input svk_carrier_front_t                          write_front_c6,
    input svk_carrier_back_t                           write_back_c6
);

  // A context is valid from its first write after a restart. An unwritten
  // context reads as its start value, and a write in the clock of the read is
  // seen through the RAM bypass.
  logic               [NUM_CARRIERS-1:0] context_valid;
  logic                                  front_valid_c1;
  logic                                  back_valid_c3;
  svk_carrier_front_t                    front_read_c1;
  svk_carrier_back_t                     back_read_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_valid <= '0;
    end else begin
      if (write_c6) begin
        context_valid[write_carrier_c6] <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          context_valid[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    front_valid_c1 <= !regs_restart[front_carrier_c0] &&
                      (context_valid[front_carrier_c0] || (write_c6 && (write_carrier_c6 == front_carrier_c0)));
    back_valid_c3  <= !regs_restart[back_carrier_c2] &&
                      (context_valid[back_carrier_c2] || (write_c6 && (write_carrier_c6 == back_carrier_c2)));
  end

  // ==========================================================================
  // Context RAMs, written together at retire
  // ==========================================================================
  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH ($bits(svk_carrier_front_t)),
      .BYPASS(1'b1)
  ) u_front_ram (
      .clk          (clk),
      .write_enable (write_c6),
      .write_address(write_carrier_c6),
      .write_data   (write_front_c6),
      .read_enable  (front_read_c0),
      .read_address (front_carrier_c0),
      .read_data    (front_read_c1)
  );

  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS),
      .WIDTH ($bits(svk_carrier_back_t)),
      .BYPASS(1'b1)
  ) u_back_ram (
      .clk          (clk),
      .write_enable (write_c6),
      .write_address(write_carrier_c6),
      .write_data   (write_back_c6),
      .read_enable  (back_read_c2),
      .read_address (back_carrier_c2),
      .read_data    (back_read_c3)
  );

  assign context_front_c1 = front_valid_c1 ? front_read_c1 : FRONT_INITIAL;
  assign context_back_c3  = back_valid_c3 ? back_read_c3 : '0;

endmodule

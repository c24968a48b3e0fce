// ============================================================================
// svk_framer_queue.sv : small flop queue with visible entries
// ============================================================================

module svk_framer_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned LEVEL_BITS = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [LEVEL_BITS-1:0]            level,
    output logic [     DEPTH-1:0]            entry_valid,
    output logic [     DEPTH-1:0][WIDTH-1:0] entry_data
);

  logic [POINTER_BITS-1:0] write_pointer;
  logic [POINTER_BITS-1:0] read_pointer;
  logic                    push_fire;
  logic                    pop_fire;

  assign push_ready = (level != LEVEL_BITS'(DEPTH));
  assign pop_valid  = (level != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign pop_data   = entry_data[read_pointer];

  function automatic logic [POINTER_BITS-1:0] next_pointer(input logic [POINTER_BITS-1:0] pointer);
    return (pointer == POINTER_BITS'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      level         <= '0;
      entry_valid   <= '0;
    end else begin
      if (pop_fire) begin
        read_pointer              <= next_pointer(read_pointer);
        entry_valid[read_pointer] <= 1'b0;
      end
      if (push_fire) begin
        write_pointer              <= next_pointer(write_pointer);
        entry_valid[write_pointer] <= 1'b1;
      end
      if (push_fire != pop_fire) begin
        level <= push_fire ? level + 1'b1 : level - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_data[write_pointer] <= push_data;
    end
  end

endmodule

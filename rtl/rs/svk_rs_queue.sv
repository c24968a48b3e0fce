// ============================================================================
// svk_rs_queue.sv : completed-codeword queue with per-carrier purge
// ============================================================================

module svk_rs_queue
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned DEPTH        = 2 * NUM_CARRIERS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] purge,

    input logic        push_valid,
    input svk_rs_job_t push_job,

    output logic        pop_valid,
    input  logic        pop_ready,
    output svk_rs_job_t pop_job,

    output logic        [DEPTH-1:0] entry_valid,
    output svk_rs_job_t [DEPTH-1:0] entry_job
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned POINTER_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_BITS = $clog2(DEPTH + 1);

  logic [POINTER_BITS-1:0] write_pointer;
  logic [POINTER_BITS-1:0] read_pointer;
  logic [  LEVEL_BITS-1:0] level;
  logic                    head_present;
  logic                    head_live;
  logic                    advance;

  function automatic logic [POINTER_BITS-1:0] next_pointer(input logic [POINTER_BITS-1:0] pointer);
    return (pointer == POINTER_BITS'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Purged entries stay as holes and are skipped at the head
  assign head_present = (level != '0);
  assign head_live    = head_present && entry_valid[read_pointer];
  assign advance      = head_present && (!head_live || pop_ready);
  assign pop_valid    = head_live;
  assign pop_job      = entry_job[read_pointer];

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      level         <= '0;
    end else begin
      if (push_valid) begin
        write_pointer <= next_pointer(write_pointer);
      end
      if (advance) begin
        read_pointer <= next_pointer(read_pointer);
      end
      if (push_valid != advance) begin
        level <= push_valid ? level + 1'b1 : level - 1'b1;
      end
    end
  end

  // Entry valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (purge[entry_job[entry].tag.carrier[CARRIER_INDEX_BITS-1:0]]) begin
          entry_valid[entry] <= 1'b0;
        end else if (advance && read_pointer == POINTER_BITS'(entry)) begin
          entry_valid[entry] <= 1'b0;
        end
      end
      if (push_valid && !purge[push_job.tag.carrier[CARRIER_INDEX_BITS-1:0]]) begin
        entry_valid[write_pointer] <= 1'b1;
      end
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_job[write_pointer] <= push_job;
    end
  end

endmodule

// ============================================================================
// svk_rs_emit.sv : corrected packet read-out at one byte per clock
// ============================================================================

module svk_rs_emit
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    localparam int unsigned SLOT_COUNT = HALVES * NUM_CARRIERS,
    localparam int unsigned BUFFER_DEPTH = SLOT_COUNT * CODEWORD_BYTES,
    localparam int unsigned BUFFER_ADDRESS_BITS = $clog2(BUFFER_DEPTH)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,

    input  logic                                     chien_emit_valid,
    output logic                                     chien_emit_ready,
    input  svk_rs_job_t                              chien_emit_job,
    input  logic                                     chien_emit_uncorrectable,
    input  logic                    [COUNT_BITS-1:0] chien_emit_count,
    input  svk_rs_correction_list_t                  chien_emit_corrections,

    output logic                           emit_buffer_read,
    output logic [BUFFER_ADDRESS_BITS-1:0] emit_buffer_address,
    input  logic [                    7:0] buffer_emit_data,

    output logic        emit_release_valid,
    output svk_rs_job_t emit_release_job,

    output logic                                rs_output_valid,
    output svk_packet_byte_t                    rs_output_item,
    output logic                                rs_regs_corrected_valid,
    output svk_count_event_t                    rs_regs_corrected,
    output logic             [NUM_CARRIERS-1:0] rs_regs_uncorrectable,

    output logic     emit_busy,
    output svk_tag_t emit_tag
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned LAST_INDEX = PACKET_BYTES - 1;
  localparam int unsigned LIST_BITS = $clog2(MAX_ERRORS);

  // Read side
  logic                                     reading;
  svk_rs_job_t                              job;
  logic                                     uncorrectable;
  logic                    [COUNT_BITS-1:0] count;
  svk_rs_correction_list_t                  corrections;
  svk_rs_position_t                         read_index;
  logic                                     job_killed;
  logic                                     job_start;
  logic                                     read_last;

  // Data side, one clock behind the read
  logic                                     valid_d1;
  logic                                     first_d1;
  logic                                     last_d1;
  svk_rs_position_t                         index_d1;
  logic                    [COUNT_BITS-1:0] list_pointer;
  svk_rs_correction_t                       next_correction;
  logic                                     correct_here;
  logic                    [           7:0] corrected_byte;

  assign job_killed = reading && regs_restart[job.tag.carrier[CARRIER_INDEX_BITS-1:0]];
  assign read_last = reading && (read_index == POSITION_BITS'(LAST_INDEX));
  // The data side still reads the job fields in the clock after the last
  // read, so a new job starts one clock after the previous one ends.
  assign job_start  = chien_emit_valid && !reading &&
                      !regs_restart[chien_emit_job.tag.carrier[CARRIER_INDEX_BITS-1:0]];

  assign chien_emit_ready = !reading;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
    end else if (job_start) begin
      reading <= 1'b1;
    end else if (job_killed || read_last) begin
      reading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job           <= chien_emit_job;
      uncorrectable <= chien_emit_uncorrectable;
      count         <= chien_emit_count;
      corrections   <= chien_emit_corrections;
      read_index    <= '0;
    end else if (reading) begin
      read_index <= read_index + 1'b1;
    end
  end

  assign emit_buffer_read = reading && !job_killed;
  assign emit_buffer_address = BUFFER_ADDRESS_BITS'(
      ({job.tag.carrier[CARRIER_INDEX_BITS-1:0], job.half} * CODEWORD_BYTES) + read_index);

  assign emit_release_valid = read_last && !job_killed;
  assign emit_release_job = job;

  // ==========================================================================
  // Correction and output
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else begin
      valid_d1 <= reading && !job_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      first_d1 <= (read_index == '0);
      last_d1  <= read_last;
      index_d1 <= read_index;
    end
  end

  // Corrections arrive sorted by position, so one pointer walks the list
  always_ff @(posedge clk) begin
    if (reading && read_index == '0) begin
      list_pointer <= '0;
    end else if (valid_d1 && correct_here) begin
      list_pointer <= list_pointer + 1'b1;
    end
  end

  assign next_correction = corrections[list_pointer[LIST_BITS-1:0]];
  assign correct_here    = !uncorrectable && (list_pointer < count) &&
                           (next_correction.position == index_d1);
  assign corrected_byte = buffer_emit_data ^ (correct_here ? next_correction.value : 8'h00);

  always_comb begin
    rs_output_item               = '0;
    rs_output_item.tag           = job.tag;
    rs_output_item.data          = first_d1 ? SYNC_BYTE : corrected_byte;
    rs_output_item.first         = first_d1;
    rs_output_item.last          = last_d1;
    rs_output_item.uncorrectable = uncorrectable;
  end

  assign rs_output_valid = valid_d1;

  // Events with the first byte
  always_comb begin
    rs_regs_uncorrectable = '0;
    if (valid_d1 && first_d1 && uncorrectable) begin
      rs_regs_uncorrectable[job.tag.carrier[CARRIER_INDEX_BITS-1:0]] = 1'b1;
    end
  end

  assign rs_regs_corrected_valid = valid_d1 && first_d1 && !uncorrectable && (count != '0);
  assign rs_regs_corrected.carrier = job.tag.carrier;
  assign rs_regs_corrected.count = count;

  assign emit_busy = reading || valid_d1;
  assign emit_tag = job.tag;

endmodule

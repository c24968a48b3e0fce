// ============================================================================
// svk_acq_collect.sv : settle, symbol collection and frame buffer
// ============================================================================

module svk_acq_collect
  import svk_pkg::*;
  import svk_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                        job_start,
    input logic                        job_active,
    input logic                        job_abort,
    input svk_tag_t                    job_tag,
    input logic     [SETTLE_WIDTH-1:0] job_settle,
    input logic     [FRAMES_WIDTH-1:0] job_frames,

    // Interpolant stream
    input logic             timing_acq_valid,
    input svk_interp_item_t timing_acq_item,

    // Completed frame
    output logic                        frame_done,
    output logic                        frame_first,
    output logic                        frame_last,
    output logic [BLOCK_SHIFT_BITS-1:0] frame_shift,
    output logic [     MOMENT_BITS-1:0] frame_moment,

    // Frame buffer read port
    input  logic                       frame_read_enable,
    input  logic        [FFT_BITS-1:0] frame_read_address,
    output frame_word_t                frame_read_data
);

  typedef enum logic [1:0] {
    COLLECT_SETTLE  = 2'd0,
    COLLECT_PRIME   = 2'd1,
    COLLECT_SYMBOLS = 2'd2,
    COLLECT_DONE    = 2'd3
  } collect_state_e;

  collect_state_e                          state_q;
  logic           [      SETTLE_WIDTH-1:0] settle_count_q;
  logic           [          FFT_BITS-1:0] symbol_count_q;
  logic           [      FRAMES_WIDTH-1:0] frame_count_q;
  logic                                    item_valid_q;
  svk_symbol_t                             item_on_time_q;
  svk_symbol_t                             item_mid_q;
  svk_symbol_t                             previous_on_time_q;
  logic           [MAGNITUDE_SUM_BITS-1:0] magnitude_sum_q;
  logic           [    MAGNITUDE_BITS+1:0] symbol_magnitude;
  logic           [    MAGNITUDE_BITS-1:0] mean_magnitude;
  logic                                    write_enable;
  frame_word_t                             write_word;
  logic                                    frame_end;
  logic                                    job_end;
  logic                                    frame_done_q;
  logic                                    frame_first_q;
  logic                                    frame_last_q;

  // ==========================================================================
  // Item filter
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
    end else begin
      item_valid_q <= timing_acq_valid & job_active & ~job_abort & (timing_acq_item.tag == job_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (timing_acq_valid) begin
      item_on_time_q <= timing_acq_item.on_time;
      item_mid_q     <= timing_acq_item.mid;
    end
  end

  // ==========================================================================
  // Symbol formation
  // ==========================================================================
  // Every modulation uses the unstaggered interpolants. The fourth power of a
  // raw OQPSK interpolant has a data-independent mean, whereas a realigned
  // OQPSK symbol mixes its rails under a frequency offset and splits the line.
  assign write_word.on_time = previous_on_time_q;
  assign write_word.mid     = item_mid_q;
  assign write_enable       = item_valid_q & (state_q == COLLECT_SYMBOLS);
  assign frame_end          = write_enable & (symbol_count_q == FFT_BITS'(FFT_POINTS - 1));
  assign job_end            = frame_end & (frame_count_q == job_frames - 1'b1);

  // Ones' complement magnitudes
  function automatic logic [MAGNITUDE_BITS-1:0] magnitude(
      input logic signed [SYMBOL_WIDTH-1:0] rail);
    return rail[SYMBOL_WIDTH-1] ? ~rail[MAGNITUDE_BITS-1:0] : rail[MAGNITUDE_BITS-1:0];
  endfunction

  assign symbol_magnitude = (MAGNITUDE_BITS + 2)'(magnitude(
      write_word.on_time.i
  )) + (MAGNITUDE_BITS + 2)'(magnitude(
      write_word.on_time.q
  )) + (MAGNITUDE_BITS + 2)'(magnitude(
      write_word.mid.i
  )) + (MAGNITUDE_BITS + 2)'(magnitude(
      write_word.mid.q
  ));

  // ==========================================================================
  // Collection state
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= COLLECT_DONE;
      settle_count_q <= '0;
      symbol_count_q <= '0;
      frame_count_q  <= '0;
    end else if (job_abort) begin
      state_q <= COLLECT_DONE;
    end else if (job_start) begin
      state_q        <= (job_settle == '0) ? COLLECT_PRIME : COLLECT_SETTLE;
      settle_count_q <= job_settle;
      symbol_count_q <= '0;
      frame_count_q  <= '0;
    end else if (item_valid_q) begin
      unique case (state_q)
        COLLECT_SETTLE: begin
          settle_count_q <= settle_count_q - 1'b1;
          if (settle_count_q == SETTLE_WIDTH'(1)) begin
            state_q <= COLLECT_PRIME;
          end
        end
        COLLECT_PRIME: begin
          state_q <= COLLECT_SYMBOLS;
        end
        COLLECT_SYMBOLS: begin
          symbol_count_q <= symbol_count_q + 1'b1;
          if (frame_end) begin
            frame_count_q <= frame_count_q + 1'b1;
          end
          if (job_end) begin
            state_q <= COLLECT_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Previous on-time symbol and frame magnitude, data path only
  always_ff @(posedge clk) begin
    if (item_valid_q && (state_q == COLLECT_PRIME || state_q == COLLECT_SYMBOLS)) begin
      previous_on_time_q <= item_on_time_q;
    end
    if (write_enable) begin
      magnitude_sum_q <= ((symbol_count_q == '0) ? '0 : magnitude_sum_q) +
                         MAGNITUDE_SUM_BITS'(symbol_magnitude);
    end
  end

  // ==========================================================================
  // Frame completion
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q <= 1'b0;
    end else begin
      frame_done_q <= frame_end & ~job_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      frame_first_q <= (frame_count_q == '0);
      frame_last_q  <= job_end;
    end
  end

  // Block exponent: left shift that brings the mean rail magnitude to bit 12.
  // The mean rather than the largest magnitude sets the shift because the
  // fourth power turns a single large item into a frame of zeros otherwise.
  assign mean_magnitude = magnitude_sum_q[MAGNITUDE_SUM_BITS-1:MEAN_SHIFT];

  always_comb begin
    frame_shift = BLOCK_SHIFT_BITS'(MEAN_TARGET_BITS);
    for (int bit_index = 0; bit_index < MAGNITUDE_BITS; bit_index++) begin
      if (mean_magnitude[bit_index]) begin
        frame_shift = (bit_index + 1 >= MEAN_TARGET_BITS) ? '0
                                                          : BLOCK_SHIFT_BITS'(MEAN_TARGET_BITS - 1 - bit_index);
      end
    end
  end

  // ==========================================================================
  // Fourth moment of the on-time symbols, for the eighth-power exponent
  // ==========================================================================
  // The moment of a frame is complete in the fourth clock after its end, which
  // is pass clock 2, where the pass takes it.
  typedef logic [2*SYMBOL_WIDTH-1:0] square_t;

  logic                       moment_valid_1_q;
  logic                       moment_first_1_q;
  logic                       moment_last_1_q;
  square_t                    square_i_1_q;
  square_t                    square_q_1_q;
  logic                       moment_valid_2_q;
  logic                       moment_first_2_q;
  logic                       moment_last_2_q;
  logic    [  LEVEL_BITS-1:0] level_2_q;
  logic                       moment_valid_3_q;
  logic                       moment_first_3_q;
  logic                       moment_last_3_q;
  logic    [2*LEVEL_BITS-1:0] level_square_3_q;
  logic    [ MOMENT_BITS-1:0] moment_sum;
  logic    [ MOMENT_BITS-1:0] moment_sum_q;
  logic    [ MOMENT_BITS-1:0] frame_moment_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moment_valid_1_q <= 1'b0;
      moment_valid_2_q <= 1'b0;
      moment_valid_3_q <= 1'b0;
    end else begin
      moment_valid_1_q <= write_enable;
      moment_valid_2_q <= moment_valid_1_q;
      moment_valid_3_q <= moment_valid_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      square_i_1_q     <= write_word.on_time.i * write_word.on_time.i;
      square_q_1_q     <= write_word.on_time.q * write_word.on_time.q;
      moment_first_1_q <= (symbol_count_q == '0);
      moment_last_1_q  <= frame_end;
    end
    if (moment_valid_1_q) begin
      level_2_q        <= LEVEL_BITS'(({1'b0, square_i_1_q} + {1'b0, square_q_1_q}) >> 15);
      moment_first_2_q <= moment_first_1_q;
      moment_last_2_q  <= moment_last_1_q;
    end
    if (moment_valid_2_q) begin
      level_square_3_q <= level_2_q * level_2_q;
      moment_first_3_q <= moment_first_2_q;
      moment_last_3_q  <= moment_last_2_q;
    end
    if (moment_valid_3_q) begin
      moment_sum_q <= moment_sum;
    end
    if (moment_valid_3_q && moment_last_3_q) begin
      frame_moment_q <= moment_sum;
    end
  end

  assign moment_sum   = (moment_first_3_q ? '0 : moment_sum_q) + MOMENT_BITS'(level_square_3_q);
  assign frame_moment = frame_moment_q;

  assign frame_done   = frame_done_q;
  assign frame_first  = frame_first_q;
  assign frame_last   = frame_last_q;

  // ==========================================================================
  // Frame buffer
  // ==========================================================================
  svk_ram_1r1w #(
      .DEPTH (FFT_POINTS),
      .WIDTH ($bits(frame_word_t)),
      .BYPASS(1'b0)
  ) u_frame_buffer (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(symbol_count_q),
      .write_data   (write_word),
      .read_enable  (frame_read_enable),
      .read_address (frame_read_address),
      .read_data    (frame_read_data)
  );

endmodule

// ============================================================================
// svk_rs_decoder.sv : RS(204,188) decoder shared by all carriers
// ============================================================================

module svk_rs_decoder
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The decoder has no per-carrier parameter
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                   framer_rs_valid,
    output logic                                   framer_rs_ready,
    input  svk_byte_item_t                         framer_rs_item,
    output logic                                   rs_output_valid,
    output svk_packet_byte_t                       rs_output_item,
    output logic                                   rs_regs_corrected_valid,
    output svk_count_event_t                       rs_regs_corrected,
    output logic                [NUM_CARRIERS-1:0] rs_regs_uncorrectable,
    output logic                [NUM_CARRIERS-1:0] rs_regs_idle
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned SLOT_COUNT = HALVES * NUM_CARRIERS;
  localparam int unsigned SLOT_BITS = $clog2(SLOT_COUNT);
  localparam int unsigned BUFFER_DEPTH = SLOT_COUNT * CODEWORD_BYTES;
  localparam int unsigned BUFFER_ADDRESS_BITS = $clog2(BUFFER_DEPTH);
  localparam int unsigned LAST_INDEX = CODEWORD_BYTES - 1;
  localparam int unsigned BUFFER_SLOTS = 2;

  // Syndrome storage goes on macros from half the flop limit up. Flops cost
  // about 0.8 um^2 a bit against 629 um^2 for the three register-file macros
  // with their halo. The default build holds 2,048 running and exactly 4,096
  // final syndrome bits.
  localparam int unsigned SYNDROME_BITS = $bits(svk_rs_syndromes_t);
  localparam int unsigned MACRO_MIN_BITS = svk_ram_pkg::FLOP_LIMIT_BITS / 2;
  localparam bit RUNNING_MACROS = (NUM_CARRIERS * SYNDROME_BITS >= MACRO_MIN_BITS);
  localparam bit SYNDROME_MACROS = (SLOT_COUNT * SYNDROME_BITS >= MACRO_MIN_BITS);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  // Carrier numbers above the build's count never occur
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic carrier_index_t carrier_index(input svk_carrier_t carrier);
    return carrier[CARRIER_INDEX_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SLOT_BITS-1:0] slot_of(input carrier_index_t carrier, input logic half);
    return SLOT_BITS'({carrier, half});
  endfunction

  function automatic svk_rs_syndromes_t syndrome_roots();
    svk_rs_syndromes_t roots;
    for (int unsigned root = 0; root < PARITY_BYTES; root++) begin
      roots[root] = gf_alpha_power(root);
    end
    return roots;
  endfunction

  localparam svk_rs_syndromes_t SYNDROME_ROOTS = syndrome_roots();

  // ==========================================================================
  // Input buffer
  // ==========================================================================
  logic                              buffer_input_valid;
  logic                              buffer_input_ready;
  svk_byte_item_t                    buffer_input_item;
  logic           [BUFFER_SLOTS-1:0] buffer_slot_valid;
  svk_byte_item_t [BUFFER_SLOTS-1:0] buffer_slot_item;

  svk_input_buffer #(
      .item_t(svk_byte_item_t)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(framer_rs_valid),
      .push_ready(framer_rs_ready),
      .push_item (framer_rs_item),
      .pop_valid (buffer_input_valid),
      .pop_ready (buffer_input_ready),
      .pop_item  (buffer_input_item),
      .slot_valid(buffer_slot_valid),
      .slot_item (buffer_slot_item)
  );

  // ==========================================================================
  // Input acceptance and per-carrier receive control
  // ==========================================================================
  carrier_index_t                                  input_carrier;
  logic                                            input_current;
  logic                                            input_needs_half;
  logic                                            input_blocked;
  logic                                            input_accept;
  logic                                            input_take;
  logic                                            input_half;
  svk_rs_position_t                                input_index;

  logic             [NUM_CARRIERS-1:0]             receive_active;
  logic             [NUM_CARRIERS-1:0]             receive_half;
  svk_rs_position_t [NUM_CARRIERS-1:0]             receive_index;
  logic             [NUM_CARRIERS-1:0][HALVES-1:0] half_busy;

  logic                                            release_valid;
  svk_rs_job_t                                     release_job;

  assign input_carrier = carrier_index(buffer_input_item.tag.carrier);
  assign input_current    = regs_state[input_carrier].enable &&
                            (regs_state[input_carrier].epoch == buffer_input_item.tag.epoch) &&
                            !regs_restart[input_carrier];
  assign input_needs_half = buffer_input_item.first && !receive_active[input_carrier];

  // Stall only a new codeword of a carrier whose two buffers are both taken
  assign input_blocked = input_current && input_needs_half && (&half_busy[input_carrier]);
  assign buffer_input_ready = !(buffer_input_valid && input_blocked);
  assign input_accept = buffer_input_valid && buffer_input_ready;
  assign input_take       = input_accept && input_current &&
                            (buffer_input_item.first || receive_active[input_carrier]);

  always_comb begin
    if (!input_needs_half) begin
      input_half = receive_half[input_carrier];
    end else begin
      input_half = half_busy[input_carrier][0];
    end
    input_index = buffer_input_item.first ? '0 : receive_index[input_carrier] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_active <= '0;
      half_busy      <= '0;
    end else begin
      if (release_valid) begin
        half_busy[carrier_index(release_job.tag.carrier)][release_job.half] <= 1'b0;
      end
      if (input_take) begin
        receive_active[input_carrier] <= (input_index != POSITION_BITS'(LAST_INDEX));
        half_busy[input_carrier][input_half] <= 1'b1;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          receive_active[carrier] <= 1'b0;
          half_busy[carrier]      <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_take) begin
      receive_half[input_carrier]  <= input_half;
      receive_index[input_carrier] <= input_index;
    end
  end

  // ==========================================================================
  // Stage A: syndromes and codeword buffer write
  // ==========================================================================
  logic                    valid_a;
  svk_tag_t                tag_a;
  logic                    half_a;
  svk_rs_position_t        index_a;
  logic              [7:0] data_a;
  logic                    first_a;
  logic                    live_a;
  logic                    last_a;
  carrier_index_t          carrier_a;

  svk_rs_syndromes_t       syndromes_a;
  svk_rs_syndromes_t       syndromes_next_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= input_take;
    end
  end

  always_ff @(posedge clk) begin
    if (input_take) begin
      tag_a   <= buffer_input_item.tag;
      half_a  <= input_half;
      index_a <= input_index;
      data_a  <= buffer_input_item.data;
      first_a <= buffer_input_item.first;
    end
  end

  assign carrier_a = carrier_index(tag_a.carrier);
  assign live_a    = valid_a && !regs_restart[carrier_a];
  assign last_a    = live_a && (index_a == POSITION_BITS'(LAST_INDEX));

  // Horner step per syndrome, byte 0 is the highest power
  always_comb begin
    for (int root = 0; root < PARITY_BYTES; root++) begin
      if (first_a) begin
        syndromes_next_a[root] = data_a;
      end else begin
        syndromes_next_a[root] = gf_multiply(syndromes_a[root], SYNDROME_ROOTS[root]) ^ data_a;
      end
    end
  end

  // Running syndromes per carrier, read when a byte is accepted and written
  // back in stage A. The next byte of the same carrier reads in the clock of
  // that write and takes the written word from the bypass.
  svk_ram_1r1w #(
      .DEPTH       (NUM_CARRIERS),
      .WIDTH       ($bits(svk_rs_syndromes_t)),
      .BYPASS      (1'b1),
      .FORCE_MACROS(RUNNING_MACROS)
  ) u_running_syndromes (
      .clk          (clk),
      .write_enable (live_a),
      .write_address(carrier_a),
      .write_data   (syndromes_next_a),
      .read_enable  (input_take),
      .read_address (input_carrier),
      .read_data    (syndromes_a)
  );

  logic                           buffer_write;
  logic [BUFFER_ADDRESS_BITS-1:0] buffer_write_address;
  logic                           buffer_read;
  logic [BUFFER_ADDRESS_BITS-1:0] buffer_read_address;
  logic [                    7:0] buffer_read_data;

  assign buffer_write = live_a;
  assign buffer_write_address = BUFFER_ADDRESS_BITS'(({carrier_a, half_a} * CODEWORD_BYTES) +
                                                     index_a);

  svk_ram_1r1w #(
      .DEPTH (BUFFER_DEPTH),
      .WIDTH (8),
      .BYPASS(1'b0)
  ) u_codeword_buffer (
      .clk          (clk),
      .write_enable (buffer_write),
      .write_address(buffer_write_address),
      .write_data   (data_a),
      .read_enable  (buffer_read),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  // Final syndromes per buffer half
  logic                              syndrome_read;
  logic              [SLOT_BITS-1:0] syndrome_read_address;
  svk_rs_syndromes_t                 syndrome_read_data;

  svk_ram_1r1w #(
      .DEPTH       (SLOT_COUNT),
      .WIDTH       ($bits(svk_rs_syndromes_t)),
      .BYPASS      (1'b0),
      .FORCE_MACROS(SYNDROME_MACROS)
  ) u_syndrome_store (
      .clk          (clk),
      .write_enable (last_a),
      .write_address(slot_of(carrier_a, half_a)),
      .write_data   (syndromes_next_a),
      .read_enable  (syndrome_read),
      .read_address (syndrome_read_address),
      .read_data    (syndrome_read_data)
  );

  // ==========================================================================
  // Codeword queue
  // ==========================================================================
  svk_rs_job_t                  push_job;
  logic                         queue_valid;
  logic                         queue_ready;
  svk_rs_job_t                  queue_job;
  logic        [SLOT_COUNT-1:0] queue_entry_valid;
  svk_rs_job_t [SLOT_COUNT-1:0] queue_entry_job;

  assign push_job.tag  = tag_a;
  assign push_job.half = half_a;

  svk_rs_queue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .DEPTH       (SLOT_COUNT)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .purge      (regs_restart),
      .push_valid (last_a),
      .push_job   (push_job),
      .pop_valid  (queue_valid),
      .pop_ready  (queue_ready),
      .pop_job    (queue_job),
      .entry_valid(queue_entry_valid),
      .entry_job  (queue_entry_job)
  );

  assign syndrome_read         = queue_valid && queue_ready;
  assign syndrome_read_address = slot_of(carrier_index(queue_job.tag.carrier), queue_job.half);

  // ==========================================================================
  // Decoding chain
  // ==========================================================================
  logic                                      berlekamp_valid;
  logic                                      berlekamp_ready;
  svk_rs_job_t                               berlekamp_job;
  svk_rs_locator_t                           berlekamp_locator;
  svk_rs_evaluator_t                         berlekamp_evaluator;
  logic                    [LENGTH_BITS-1:0] berlekamp_length;

  logic                                      chien_valid;
  logic                                      chien_ready;
  svk_rs_job_t                               chien_job;
  logic                                      chien_uncorrectable;
  logic                    [ COUNT_BITS-1:0] chien_count;
  svk_rs_correction_list_t                   chien_corrections;
  logic                                      chien_busy;

  logic                                      emit_busy;
  svk_tag_t                                  emit_tag;

  svk_rs_berlekamp #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_berlekamp (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_restart             (regs_restart),
      .queue_berlekamp_valid    (queue_valid),
      .queue_berlekamp_ready    (queue_ready),
      .queue_berlekamp_job      (queue_job),
      .syndrome_berlekamp_data  (syndrome_read_data),
      .berlekamp_chien_valid    (berlekamp_valid),
      .berlekamp_chien_ready    (berlekamp_ready),
      .berlekamp_chien_job      (berlekamp_job),
      .berlekamp_chien_locator  (berlekamp_locator),
      .berlekamp_chien_evaluator(berlekamp_evaluator),
      .berlekamp_chien_length   (berlekamp_length)
  );

  svk_rs_chien #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_chien (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_restart             (regs_restart),
      .berlekamp_chien_valid    (berlekamp_valid),
      .berlekamp_chien_ready    (berlekamp_ready),
      .berlekamp_chien_job      (berlekamp_job),
      .berlekamp_chien_locator  (berlekamp_locator),
      .berlekamp_chien_evaluator(berlekamp_evaluator),
      .berlekamp_chien_length   (berlekamp_length),
      .chien_emit_valid         (chien_valid),
      .chien_emit_ready         (chien_ready),
      .chien_emit_job           (chien_job),
      .chien_emit_uncorrectable (chien_uncorrectable),
      .chien_emit_count         (chien_count),
      .chien_emit_corrections   (chien_corrections),
      .chien_busy               (chien_busy)
  );

  svk_rs_emit #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_emit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_restart            (regs_restart),
      .chien_emit_valid        (chien_valid),
      .chien_emit_ready        (chien_ready),
      .chien_emit_job          (chien_job),
      .chien_emit_uncorrectable(chien_uncorrectable),
      .chien_emit_count        (chien_count),
      .chien_emit_corrections  (chien_corrections),
      .emit_buffer_read        (buffer_read),
      .emit_buffer_address     (buffer_read_address),
      .buffer_emit_data        (buffer_read_data),
      .emit_release_valid      (release_valid),
      .emit_release_job        (release_job),
      .rs_output_valid         (rs_output_valid),
      .rs_output_item          (rs_output_item),
      .rs_regs_corrected_valid (rs_regs_corrected_valid),
      .rs_regs_corrected       (rs_regs_corrected),
      .rs_regs_uncorrectable   (rs_regs_uncorrectable),
      .emit_busy               (emit_busy),
      .emit_tag                (emit_tag)
  );

  // ==========================================================================
  // Idle per carrier: no stored item of an earlier epoch
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] current_idle;
  logic [NUM_CARRIERS-1:0] idle_next;
  logic [NUM_CARRIERS-1:0] idle_q;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      logic stale;
      stale = valid_a && (carrier_a == carrier_index_t'(carrier)) &&
              (tag_a.epoch != regs_state[carrier].epoch);
      stale = stale || (receive_active[carrier] && regs_restart[carrier]);
      for (int slot = 0; slot < BUFFER_SLOTS; slot++) begin
        stale = stale || (buffer_slot_valid[slot] && carrier_index(
                          buffer_slot_item[slot].tag.carrier) == carrier_index_t'(carrier) &&
                          buffer_slot_item[slot].tag.epoch != regs_state[carrier].epoch);
      end
      for (int entry = 0; entry < SLOT_COUNT; entry++) begin
        stale = stale || (queue_entry_valid[entry] && carrier_index(
                          queue_entry_job[entry].tag.carrier) == carrier_index_t'(carrier) &&
                          queue_entry_job[entry].tag.epoch != regs_state[carrier].epoch);
      end
      stale = stale || (!queue_ready && carrier_index(berlekamp_job.tag.carrier) == carrier_index_t
                        '(carrier) && berlekamp_job.tag.epoch != regs_state[carrier].epoch);
      stale = stale || (chien_busy && carrier_index(chien_job.tag.carrier) == carrier_index_t
                        '(carrier) && chien_job.tag.epoch != regs_state[carrier].epoch);
      stale = stale || (emit_busy && carrier_index(emit_tag.carrier) == carrier_index_t'(carrier) &&
                        emit_tag.epoch != regs_state[carrier].epoch);
      current_idle[carrier] = !stale;
    end
  end

  carrier_index_t port_carrier;

  assign port_carrier = carrier_index(framer_rs_item.tag.carrier);

  // Idle leaves a clock late, so a byte of an old run arriving at the input
  // is counted here before the input buffer holds it
  always_comb begin
    idle_next = current_idle;
    if (framer_rs_valid && framer_rs_item.tag.epoch != regs_state[port_carrier].epoch) begin
      idle_next[port_carrier] = 1'b0;
    end
  end

  // Registered so that no path runs from a unit input to a unit output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '1;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign rs_regs_idle = idle_q;

endmodule

// ============================================================================
// svk_regs_status.sv : read multiplexer, acquisition and burst results, MER snapshot
// ============================================================================

module svk_regs_status
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    parameter  int unsigned INPUT_WIDTH  = 14,
    parameter  int unsigned SOFT_WIDTH   = 4,
    localparam int unsigned SLOT_BITS    = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic request_read,
    input svk_regs_target_e request_target,
    input svk_carrier_t request_carrier,
    input logic [SLOT_BITS-1:0] request_slot,
    input logic [OFFSET_BITS-1:0] request_word,
    input logic [2:0] request_global,
    output logic [31:0] request_read_data,
    input logic [31:0] shadow_read_data,
    input logic [NUM_CARRIERS-1:0] carrier_enable,
    input svk_epoch_t [NUM_CARRIERS-1:0] carrier_epoch,
    input logic [NUM_CARRIERS-1:0] carrier_starting,
    input logic [NUM_CARRIERS-1:0] carrier_busy,
    input logic [NUM_CARRIERS-1:0] norm_error,
    input logic [NUM_CARRIERS-1:0] norm_timeout,
    input logic [NUM_CARRIERS-1:0] restart_fire,
    input logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_status,
    input logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_enable,
    input logic [COUNTER_COUNT-1:0][NUM_CARRIERS-1:0][31:0] counter_value,
    input logic [NUM_CARRIERS-1:0] carrier_interrupt,
    input logic acq_regs_result_valid,
    input svk_acq_result_t acq_regs_result,
    input logic acq_regs_busy,
    input svk_carrier_t acq_regs_carrier,
    input logic [NUM_CARRIERS-1:0] carrier_regs_lock,
    input logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
    input logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
    input logic [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
    input logic [NUM_CARRIERS-1:0] resolver_regs_lock,
    input logic [NUM_CARRIERS-1:0] resolver_regs_held,
    input logic [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis,
    input logic [NUM_CARRIERS-1:0] framer_regs_lock,
    input logic burst_regs_status_valid,
    input svk_burst_status_t burst_regs_status,
    input svk_burst_state_e [NUM_CARRIERS-1:0] timing_regs_burst_state
);

  localparam int unsigned COUNTER_SELECT_BITS = $clog2(COUNTER_COUNT);

  // ==========================================================================
  // Acquisition result
  // ==========================================================================
  logic [NUM_CARRIERS-1:0]                  acq_store;
  logic [NUM_CARRIERS-1:0]                  acq_done_q;
  logic [NUM_CARRIERS-1:0][  BIN_WIDTH-1:0] acq_bin_q;
  logic [NUM_CARRIERS-1:0][PHASE_WIDTH-1:0] acq_frequency_q;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      acq_store[carrier] = acq_regs_result_valid &&
                           (acq_regs_result.carrier == svk_carrier_t'(carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_done_q      <= '0;
      acq_bin_q       <= '0;
      acq_frequency_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (acq_store[carrier]) begin
          acq_bin_q[carrier]       <= acq_regs_result.bin;
          acq_frequency_q[carrier] <= acq_regs_result.frequency;
        end
        if (restart_fire[carrier]) begin
          acq_done_q[carrier] <= 1'b0;
        end else if (acq_store[carrier]) begin
          acq_done_q[carrier] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Last burst detection, kept across restarts
  // ==========================================================================
  logic [NUM_CARRIERS-1:0]                         burst_store;
  logic [NUM_CARRIERS-1:0][BURST_METRIC_WIDTH-1:0] burst_metric_q;
  logic [NUM_CARRIERS-1:0][       PHASE_WIDTH-1:0] burst_frequency_q;
  logic [NUM_CARRIERS-1:0][BURST_OFFSET_WIDTH-1:0] burst_offset_q;
  logic [NUM_CARRIERS-1:0]                         burst_on_time_q;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      burst_store[carrier] = burst_regs_status_valid &&
                             (burst_regs_status.carrier == svk_carrier_t'(carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_metric_q    <= '0;
      burst_frequency_q <= '0;
      burst_offset_q    <= '0;
      burst_on_time_q   <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (burst_store[carrier]) begin
          burst_metric_q[carrier]    <= burst_regs_status.metric;
          burst_frequency_q[carrier] <= burst_regs_status.frequency;
          burst_offset_q[carrier]    <= burst_regs_status.offset;
          burst_on_time_q[carrier]   <= burst_regs_status.on_time;
        end
      end
    end
  end

  // ==========================================================================
  // MER snapshot
  // ==========================================================================
  // A read of MER_ERROR takes MER_SIGNAL of the same carrier in the same
  // clock, and the next read of MER_SIGNAL returns it, so the pair never
  // straddles a window end.
  logic [NUM_CARRIERS-1:0][31:0] mer_signal_q;
  logic [NUM_CARRIERS-1:0]       mer_held_q;
  logic                          mer_error_read;
  logic                          mer_signal_read;
  logic [            31:0]       mer_signal_word;

  assign mer_error_read  = request_read && (request_target == TARGET_CARRIER) &&
                           (request_word == WORD_MER_ERROR);
  assign mer_signal_read = request_read && (request_target == TARGET_CARRIER) &&
                           (request_word == WORD_MER_SIGNAL);
  assign mer_signal_word = mer_held_q[request_slot] ? mer_signal_q[request_slot] :
                           carrier_regs_mer_signal[request_slot];

  // A restart releases the snapshot, so a MER_SIGNAL read after it never
  // returns a sum of the previous run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_held_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (restart_fire[carrier]) begin
          mer_held_q[carrier] <= 1'b0;
        end else if (mer_error_read && (request_slot == SLOT_BITS'(carrier))) begin
          mer_held_q[carrier] <= 1'b1;
        end else if (mer_signal_read && (request_slot == SLOT_BITS'(carrier))) begin
          mer_held_q[carrier] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mer_error_read) begin
      mer_signal_q[request_slot] <= carrier_regs_mer_signal[request_slot];
    end
  end

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  logic [                   31:0] status_word;
  logic [                   31:0] burst_timing_word;
  logic [       NUM_CARRIERS-1:0] carrier_pending;
  logic [        OFFSET_BITS-1:0] counter_word;
  logic [COUNTER_SELECT_BITS-1:0] counter_select;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_pending[carrier] = |event_status[carrier];
    end
  end

  always_comb begin
    status_word        = '0;
    status_word[0]     = carrier_enable[request_slot];
    status_word[1]     = carrier_starting[request_slot];
    status_word[2]     = carrier_busy[request_slot];
    status_word[3]     = norm_error[request_slot];
    status_word[4]     = norm_timeout[request_slot];
    status_word[5]     = acq_done_q[request_slot];
    status_word[6]     = acq_regs_busy && (acq_regs_carrier == request_carrier);
    status_word[8]     = carrier_regs_lock[request_slot];
    status_word[9]     = resolver_regs_lock[request_slot];
    status_word[10]    = framer_regs_lock[request_slot];
    status_word[11]    = resolver_regs_held[request_slot];
    status_word[22:16] = resolver_regs_hypothesis[request_slot];
    status_word[25:24] = carrier_epoch[request_slot];
  end

  always_comb begin
    burst_timing_word                         = '0;
    burst_timing_word[BURST_OFFSET_WIDTH-1:0] = burst_offset_q[request_slot];
    burst_timing_word[24]                     = burst_on_time_q[request_slot];
  end

  assign counter_word   = request_word - WORD_COUNTER_FIRST;
  assign counter_select = counter_word[COUNTER_SELECT_BITS-1:0];

  always_comb begin
    request_read_data = '0;
    unique case (request_target)
      TARGET_GLOBAL: begin
        unique case (request_global)
          GLOBAL_ID:            request_read_data = BLOCK_ID;
          GLOBAL_VERSION:       request_read_data = BLOCK_VERSION;
          GLOBAL_BUILD: begin
            request_read_data[4:0]   = 5'(NUM_CARRIERS);
            request_read_data[12:8]  = 5'(INPUT_WIDTH);
            request_read_data[19:16] = 4'(SOFT_WIDTH);
          end
          GLOBAL_IRQ_STATUS:    request_read_data[NUM_CARRIERS-1:0] = carrier_interrupt;
          GLOBAL_EVENT_PENDING: request_read_data[NUM_CARRIERS-1:0] = carrier_pending;
          GLOBAL_ENABLE_STATUS: request_read_data[NUM_CARRIERS-1:0] = carrier_enable;
          GLOBAL_BUSY_STATUS:   request_read_data[NUM_CARRIERS-1:0] = carrier_busy;
          default:              request_read_data = '0;
        endcase
      end
      TARGET_CARRIER: begin
        unique case (request_word)
          WORD_STATUS:          request_read_data = status_word;
          WORD_ACQ_BIN:         request_read_data = 32'(signed'(acq_bin_q[request_slot]));
          WORD_ACQ_FREQUENCY:   request_read_data = acq_frequency_q[request_slot];
          WORD_MER_ERROR:       request_read_data = carrier_regs_mer_error[request_slot];
          WORD_MER_SIGNAL:      request_read_data = mer_signal_word;
          WORD_NOISE:           request_read_data[15:0] = carrier_regs_noise[request_slot];
          WORD_EVENT_STATUS:    request_read_data[EVENT_COUNT-1:0] = event_status[request_slot];
          WORD_EVENT_ENABLE:    request_read_data[EVENT_COUNT-1:0] = event_enable[request_slot];
          WORD_BURST_METRIC: begin
            request_read_data[BURST_METRIC_WIDTH-1:0] = burst_metric_q[request_slot];
          end
          WORD_BURST_FREQUENCY: request_read_data = burst_frequency_q[request_slot];
          WORD_BURST_TIMING:    request_read_data = burst_timing_word;
          WORD_BURST_STATE:     request_read_data[1:0] = timing_regs_burst_state[request_slot];
          default: begin
            if (32'(counter_word) < COUNTER_COUNT) begin
              request_read_data = counter_value[counter_select][request_slot];
            end else begin
              request_read_data = shadow_read_data;
            end
          end
        endcase
      end
      default: begin
        request_read_data = '0;
      end
    endcase
  end

endmodule

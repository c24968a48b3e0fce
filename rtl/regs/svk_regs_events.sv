// ============================================================================
// svk_regs_events.sv : event status, saturating counters and interrupt
// ============================================================================

module svk_regs_events
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned SLOT_BITS    = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] engine_regs_overrun,
    input logic [NUM_CARRIERS-1:0] carrier_regs_lock_lost,
    input logic [NUM_CARRIERS-1:0] resolver_regs_slip,
    input logic [NUM_CARRIERS-1:0] resolver_regs_timeout,
    input logic [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    input logic [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    input logic [NUM_CARRIERS-1:0] framer_regs_hunt_overflow,
    input logic rs_regs_corrected_valid,
    input svk_count_event_t rs_regs_corrected,
    input logic [NUM_CARRIERS-1:0] rs_regs_uncorrectable,
    input logic [NUM_CARRIERS-1:0] output_regs_delivered,
    input logic [NUM_CARRIERS-1:0] output_regs_dropped,
    input logic acq_regs_result_valid,
    input svk_carrier_t acq_regs_result_carrier,
    input logic [NUM_CARRIERS-1:0] norm_fail,
    input logic [NUM_CARRIERS-1:0] carrier_regs_burst_abandoned,
    input logic [NUM_CARRIERS-1:0] carrier_regs_burst_confirmed,
    input logic [NUM_CARRIERS-1:0] framer_regs_sync_error,
    input logic register_write,
    input logic [SLOT_BITS-1:0] register_slot,
    input logic [OFFSET_BITS-1:0] register_word,
    input logic [EVENT_COUNT-1:0] register_data,
    output logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_status,
    output logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_enable,
    output logic [COUNTER_COUNT-1:0][NUM_CARRIERS-1:0][COUNTER_WIDTH-1:0] counter_value,
    output logic [NUM_CARRIERS-1:0] carrier_interrupt,
    output logic irq
);

  // ==========================================================================
  // Event sources
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     event_set;
  logic [NUM_CARRIERS-1:0][COUNTER_COUNT-1:0][INCREMENT_BITS-1:0] counter_increment;
  logic [NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     status_clear;
  logic [NUM_CARRIERS-1:0][COUNTER_COUNT-1:0]                     counter_clear;
  logic [NUM_CARRIERS-1:0]                                        enable_write;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      counter_increment[carrier] = '0;
      counter_increment[carrier][EVENT_OVERRUN] = INCREMENT_BITS'(engine_regs_overrun[carrier]);
      counter_increment[carrier][EVENT_LOCK_LOSS] =
          INCREMENT_BITS'(carrier_regs_lock_lost[carrier]);
      counter_increment[carrier][EVENT_CYCLE_SLIP] = INCREMENT_BITS'(resolver_regs_slip[carrier]);
      counter_increment[carrier][EVENT_RESOLVER_TIMEOUT] =
          INCREMENT_BITS'(resolver_regs_timeout[carrier]);
      counter_increment[carrier][EVENT_POLARITY_SLIP] =
          INCREMENT_BITS'(framer_regs_polarity_slip[carrier]);
      counter_increment[carrier][EVENT_SYNC_LOSS] = INCREMENT_BITS'(framer_regs_sync_loss[carrier]);
      if (rs_regs_corrected_valid && (rs_regs_corrected.carrier == svk_carrier_t'(carrier))) begin
        counter_increment[carrier][EVENT_CORRECTED] = rs_regs_corrected.count;
      end
      counter_increment[carrier][EVENT_UNCORRECTABLE] =
          INCREMENT_BITS'(rs_regs_uncorrectable[carrier]);
      counter_increment[carrier][EVENT_DELIVERED] = INCREMENT_BITS'(output_regs_delivered[carrier]);
      counter_increment[carrier][EVENT_DROPPED] = INCREMENT_BITS'(output_regs_dropped[carrier]);
      counter_increment[carrier][COUNTER_HUNT_OVERFLOW] =
          INCREMENT_BITS'(framer_regs_hunt_overflow[carrier]);
      counter_increment[carrier][COUNTER_ACQ_DONE] =
          INCREMENT_BITS'(acq_regs_result_valid && (acq_regs_result_carrier == svk_carrier_t'(carrier)));
      counter_increment[carrier][COUNTER_BURST_CONFIRMED] =
          INCREMENT_BITS'(carrier_regs_burst_confirmed[carrier]);
      counter_increment[carrier][COUNTER_BURST_ABANDONED] =
          INCREMENT_BITS'(carrier_regs_burst_abandoned[carrier]);
      counter_increment[carrier][COUNTER_SYNC_ERROR] = INCREMENT_BITS'(framer_regs_sync_error[carrier]);

      event_set[carrier] = '0;
      for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
        event_set[carrier][counter_event(counter)] = (counter_increment[carrier][counter] != '0);
      end
      event_set[carrier][EVENT_NORM_ERROR] = norm_fail[carrier];

      status_clear[carrier] = '0;
      counter_clear[carrier] = '0;
      enable_write[carrier] = 1'b0;
      if (register_write && (register_slot == SLOT_BITS'(carrier))) begin
        if (register_word == WORD_EVENT_STATUS) begin
          status_clear[carrier] = register_data[EVENT_COUNT-1:0];
        end
        if (register_word == WORD_COUNTER_CLEAR) begin
          counter_clear[carrier] = register_data[COUNTER_COUNT-1:0];
        end
        enable_write[carrier] = (register_word == WORD_EVENT_ENABLE);
      end
    end
  end

  // ==========================================================================
  // Event status and enables
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] status_q;
  logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] enable_q;
  logic                                     irq_q;

  // A new event wins over a clear of the same bit in the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        status_q[carrier] <= (status_q[carrier] & ~status_clear[carrier]) | event_set[carrier];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (enable_write[carrier]) begin
          enable_q[carrier] <= register_data[EVENT_COUNT-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_interrupt[carrier] = |(status_q[carrier] & enable_q[carrier]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |carrier_interrupt;
    end
  end

  assign event_status = status_q;
  assign event_enable = enable_q;
  assign irq          = irq_q;

  // ==========================================================================
  // Counters, one flop array of NUM_CARRIERS x 32 bits per counter
  // ==========================================================================
  for (genvar counter = 0; counter < COUNTER_COUNT; counter++) begin : g_counter
    logic [NUM_CARRIERS-1:0][COUNTER_WIDTH-1:0] count_q;
    logic [NUM_CARRIERS-1:0][  COUNTER_WIDTH:0] count_sum;
    logic [NUM_CARRIERS-1:0]                    count_update;

    // A clear in the same clock as an event leaves just that event counted
    always_comb begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        count_update[carrier] = counter_clear[carrier][counter] ||
                                (counter_increment[carrier][counter] != '0);
        count_sum[carrier]    = (counter_clear[carrier][counter] ? '0 :
                                 {1'b0, count_q[carrier]}) +
                                (COUNTER_WIDTH + 1)'(counter_increment[carrier][counter]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
          if (count_update[carrier]) begin
            count_q[carrier] <= count_sum[carrier][COUNTER_WIDTH] ? '1 :
                                count_sum[carrier][COUNTER_WIDTH-1:0];
          end
        end
      end
    end

    assign counter_value[counter] = count_q;
  end

endmodule

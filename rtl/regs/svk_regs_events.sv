// ============================================================================
// svk_regs_events.sv : event status, saturating counters and interrupt
// ============================================================================

module svk_regs_events
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic [ NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     event_set,
    input  logic [ NUM_CARRIERS-1:0][COUNTER_COUNT-1:0][INCREMENT_BITS-1:0] counter_increment,
    input  logic [ NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     status_clear,
    input  logic [ NUM_CARRIERS-1:0][COUNTER_COUNT-1:0]                     counter_clear,
    input  logic [ NUM_CARRIERS-1:0]                                        enable_write,
    input  logic [  EVENT_COUNT-1:0]                                        enable_data,
    output logic [ NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     event_status,
    output logic [ NUM_CARRIERS-1:0][  EVENT_COUNT-1:0]                     event_enable,
    output logic [COUNTER_COUNT-1:0][ NUM_CARRIERS-1:0][ COUNTER_WIDTH-1:0] counter_value,
    output logic [ NUM_CARRIERS-1:0]                                        carrier_interrupt,
    output logic                                                            irq
);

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
          enable_q[carrier] <= enable_data;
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

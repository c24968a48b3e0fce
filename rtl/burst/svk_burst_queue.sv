// ============================================================================
// svk_burst_queue.sv : pending detections served by symbol rate
// ============================================================================

module svk_burst_queue
  import svk_pkg::*;
  import svk_burst_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic clk,
    input logic rst_n,

    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input logic                 correlator_queue_valid,
    input svk_burst_detection_t correlator_queue_detection,

    output logic                 detection_valid,
    output svk_burst_detection_t detection,

    output logic       [NUM_CARRIERS-1:0] queue_pending,
    output svk_epoch_t [NUM_CARRIERS-1:0] queue_epoch
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned ISSUE_SPACING = 4;

  typedef logic [INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Entries
  // ==========================================================================
  svk_burst_detection_t [NUM_CARRIERS-1:0] entry;
  logic                 [NUM_CARRIERS-1:0] pending;
  logic                 [NUM_CARRIERS-1:0] issue;
  index_t                                  arrival;

  assign arrival = carrier_index(correlator_queue_detection.tag.carrier);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier] || issue[carrier]) begin
          pending[carrier] <= 1'b0;
        end else if (correlator_queue_valid && (arrival == index_t'(carrier))) begin
          pending[carrier] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (correlator_queue_valid) begin
      entry[arrival] <= correlator_queue_detection;
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      queue_epoch[carrier] = entry[carrier].tag.epoch;
    end
  end

  assign queue_pending = pending;

  // ==========================================================================
  // Order
  // ==========================================================================
  // faster[a][b]: carrier a has the higher burst_rate. The rates change only
  // at a restart, so the comparisons are registered.
  // older[a][b]: the entry of a arrived before that of b.
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] faster;
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] older;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faster <= '0;
    end else begin
      for (int a = 0; a < NUM_CARRIERS; a++) begin
        for (int b = 0; b < NUM_CARRIERS; b++) begin
          faster[a][b] <= regs_config[a].burst_rate > regs_config[b].burst_rate;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= '0;
    end else if (correlator_queue_valid) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (index_t'(carrier) != arrival) begin
          older[arrival][carrier] <= 1'b0;
          older[carrier][arrival] <= pending[carrier] && !issue[carrier];
        end
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] eligible;
  logic [             1:0] spacing;

  always_comb begin
    eligible = pending & ~regs_restart;
    issue    = '0;
    if (spacing == '0) begin
      for (int a = 0; a < NUM_CARRIERS; a++) begin
        issue[a] = eligible[a];
        for (int b = 0; b < NUM_CARRIERS; b++) begin
          if (b != a && eligible[b] && !faster[a][b] && (faster[b][a] || !older[a][b])) begin
            issue[a] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing         <= '0;
      detection_valid <= 1'b0;
    end else begin
      detection_valid <= |issue;
      if (|issue) begin
        spacing <= 2'(ISSUE_SPACING - 1);
      end else if (spacing != '0) begin
        spacing <= spacing - 1'b1;
      end
    end
  end

  svk_burst_detection_t selected;

  always_comb begin
    selected = '0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      selected = selected | (entry[carrier] & {$bits(svk_burst_detection_t) {issue[carrier]}});
    end
  end

  always_ff @(posedge clk) begin
    if (|issue) begin
      detection <= selected;
    end
  end

endmodule

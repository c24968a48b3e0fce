// ============================================================================
// svk_top_acq_monitor.sv : stale acquisition requests at the engine
// ============================================================================

module svk_top_acq_monitor #(
  parameter int unsigned NUM_CARRIERS = 16
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [NUM_CARRIERS-1:0] regs_restart,
  input logic [NUM_CARRIERS-1:0] carrier_acq_request,
  input logic [NUM_CARRIERS-1:0] carrier_acq_request_parity,
  input logic [NUM_CARRIERS-1:0] resolver_acq_request,
  input logic [NUM_CARRIERS-1:0] resolver_acq_request_parity,
  input logic [NUM_CARRIERS-1:0] carrier_acq_preloaded
);

  int                      records_fd;
  longint unsigned         cycle;
  logic [NUM_CARRIERS-1:0] parity_q;
  longint unsigned         preloaded_at[NUM_CARRIERS];
  int unsigned             preloads[NUM_CARRIERS];
  int unsigned             stale[NUM_CARRIERS];

  initial begin
    string test_dir;
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    records_fd = $fopen({test_dir, "/acq_requests.txt"}, "w");
    cycle = 0;
    foreach (preloads[c]) begin
      preloads[c]     = 0;
      stale[c]        = 0;
      preloaded_at[c] = 0;
    end
  end

  // same count as the testbench's cycle
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Preload parity as the engine keeps it
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parity_q <= '0;
    else        parity_q <= (parity_q ^ carrier_acq_preloaded) & ~regs_restart;
  end

  // --------------------------------------------------------------------------
  // Requests of an earlier preload
  // --------------------------------------------------------------------------
  task automatic record(int unsigned carrier, string source);
    stale[carrier]++;
    $fdisplay(records_fd, "stale_request %0d %s %0d %0d", carrier, source, cycle,
              cycle - preloaded_at[carrier]);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (resolver_acq_request[c] && resolver_acq_request_parity[c] != parity_q[c])
          record(c, "resolver");
        if (carrier_acq_request[c] && carrier_acq_request_parity[c] != parity_q[c])
          record(c, "carrier");
        if (carrier_acq_preloaded[c]) begin
          preloads[c]++;
          preloaded_at[c] = cycle;
        end
      end
    end
  end

  final begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (preloads[c] != 0)
        $fdisplay(records_fd, "preloads %0d %0d stale %0d", c, preloads[c], stale[c]);
    end
    $fclose(records_fd);
  end

endmodule

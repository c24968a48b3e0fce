// ============================================================================
// svk_formal_context_store.sv : context store ownership proof
// ============================================================================

module svk_formal_context_store #(
    parameter  int unsigned             NUM_CARRIERS = 2,
    parameter  int unsigned             WIDTH        = 8,
    parameter  int unsigned             READ_LATENCY = 1,
    localparam logic        [WIDTH-1:0] INITIAL      = WIDTH'('h5a),
    localparam int unsigned             INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,
    input logic                    read_enable,
    input logic [  INDEX_BITS-1:0] read_carrier,
    input logic                    write_enable,
    input logic [  INDEX_BITS-1:0] write_carrier,
    input logic [       WIDTH-1:0] write_data
);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [WIDTH-1:0] word_t;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Registers without reset or update start at any value and keep it
  index_t watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (int'(watched) < NUM_CARRIERS);
    assume (int'(read_carrier) < NUM_CARRIERS);
    assume (int'(write_carrier) < NUM_CARRIERS);
  end

  word_t read_data;

  svk_context_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .WIDTH       (WIDTH),
      .INITIAL     (INITIAL),
      .READ_LATENCY(READ_LATENCY)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_restart (regs_restart),
      .read_enable  (read_enable),
      .read_carrier (read_carrier),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_carrier(write_carrier),
      .write_data   (write_data)
  );

  // ==========================================================================
  // Shadow of the watched carrier
  // ==========================================================================
  // The watched carrier's last written word, or INITIAL after a reset or its
  // own restart. The other carrier's reads, writes and restarts are free.
  word_t                    shadow;
  logic  [READ_LATENCY-1:0] watched_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow       <= INITIAL;
      watched_read <= '0;
    end else begin
      if (regs_restart[watched]) begin
        shadow <= INITIAL;
      end else if (write_enable && write_carrier == watched) begin
        shadow <= write_data;
      end
      watched_read[0] <= read_enable && read_carrier == watched;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        watched_read[stage] <= watched_read[stage-1];
      end
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // Every read of the watched carrier returns the shadow as it stands in the
  // clock before the data, including a write forwarded while the read is in
  // flight. The stored word and every read stage are asserted too, so that
  // k-induction closes.
  word_t stored;
  word_t [READ_LATENCY:1] stage_context;

  assign stored = u_dut.u_ram.g_flop.memory[watched];

  always @(*) begin
    for (int stage = 1; stage <= READ_LATENCY; stage++) begin
      stage_context[stage] = u_dut.stage_written[stage] ? u_dut.stage_word[stage] : INITIAL;
    end
  end

  always @(*) begin
    if (!first_cycle && rst_n) begin
      if (watched_read[READ_LATENCY-1]) begin
        assert (read_data == shadow);
      end
      for (int stage = 1; stage <= READ_LATENCY; stage++) begin
        if (watched_read[stage-1]) begin
          assert (stage_context[stage] == shadow);
        end
      end
      if (u_dut.carrier_written[watched]) begin
        assert (stored == shadow);
      end else begin
        assert (shadow == INITIAL);
      end
    end
  end

endmodule

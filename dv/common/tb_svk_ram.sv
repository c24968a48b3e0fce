// ============================================================================
// tb_svk_ram.sv : RAM wrappers under random traffic, either view
// ============================================================================

module tb_svk_ram;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned AGENTS = 13;
  localparam int unsigned MIN_CHECKED_READS = 500;

  logic clk;
  int   trace_file;
  int   errors       [AGENTS];
  int   checked_reads[AGENTS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Shapes: macro-mapped, non-power-of-two and flop-sized arrays
  // ==========================================================================
  tb_ram_1r1w_agent #(
      .DEPTH (16),
      .WIDTH (2080),
      .BYPASS(1'b1),
      .SEED  (1)
  ) u_window (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[0]),
      .checked_reads(checked_reads[0])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (300),
      .WIDTH (70),
      .BYPASS(1'b0),
      .SEED  (2)
  ) u_deep (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[1]),
      .checked_reads(checked_reads[1])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (200),
      .WIDTH (24),
      .BYPASS(1'b1),
      .SEED  (3)
  ) u_narrow (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[2]),
      .checked_reads(checked_reads[2])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (64),
      .WIDTH (64),
      .BYPASS(1'b0),
      .SEED  (4)
  ) u_flop (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[3]),
      .checked_reads(checked_reads[3])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (1024),
      .WIDTH (32),
      .BYPASS(1'b1),
      .SEED  (5)
  ) u_square (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[4]),
      .checked_reads(checked_reads[4])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (1500),
      .WIDTH (8),
      .BYPASS(1'b1),
      .SEED  (10)
  ) u_bytes_folded (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[9]),
      .checked_reads(checked_reads[9])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (700),
      .WIDTH (11),
      .BYPASS(1'b0),
      .SEED  (11)
  ) u_odd_folded (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[10]),
      .checked_reads(checked_reads[10])
  );
  tb_ram_1r1w_agent #(
      .DEPTH (600),
      .WIDTH (65),
      .BYPASS(1'b1),
      .SEED  (12)
  ) u_split (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[11]),
      .checked_reads(checked_reads[11])
  );
  tb_ram_1r1w_agent #(
      .DEPTH       (32),
      .WIDTH       (128),
      .BYPASS      (1'b0),
      .FORCE_MACROS(1'b1),
      .SEED        (13)
  ) u_forced (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[12]),
      .checked_reads(checked_reads[12])
  );
  tb_ram_1rw_agent #(
      .DEPTH(2000),
      .WIDTH(8),
      .SEED (6)
  ) u_bytes (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[5]),
      .checked_reads(checked_reads[5])
  );
  tb_ram_1rw_agent #(
      .DEPTH(300),
      .WIDTH(70),
      .SEED (7)
  ) u_single_deep (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[6]),
      .checked_reads(checked_reads[6])
  );
  tb_ram_1rw_agent #(
      .DEPTH(100),
      .WIDTH(300),
      .SEED (8)
  ) u_single_wide (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[7]),
      .checked_reads(checked_reads[7])
  );
  tb_ram_1rw_agent #(
      .DEPTH(64),
      .WIDTH(64),
      .SEED (9)
  ) u_single_flop (
      .clk(clk),
      .trace_file(trace_file),
      .errors(errors[8]),
      .checked_reads(checked_reads[8])
  );

  // ==========================================================================
  // Run, summary and watchdog
  // ==========================================================================
  initial begin
    string trace_name;
    int    total_errors;
    if (!$value$plusargs("trace=%s", trace_name)) begin
      $display("TEST FAILED missing +trace");
      $fatal(1);
    end
    trace_file = $fopen(trace_name, "w");
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);
    $fclose(trace_file);
    total_errors = 0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      total_errors += errors[agent];
      if (checked_reads[agent] < MIN_CHECKED_READS) begin
        $display("TEST FAILED agent %0d checked only %0d reads", agent, checked_reads[agent]);
        total_errors++;
      end
    end
    $display("ram: %0d errors over %0d agents", total_errors, AGENTS);
    if (total_errors == 0) $display("view passed");
    $finish;
  end

  initial begin
    #(10 * CYCLES + 1000);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule

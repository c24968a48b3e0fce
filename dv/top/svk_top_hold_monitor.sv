// ============================================================================
// svk_top_hold_monitor.sv : held clocks of one internal handshake
// ============================================================================

module svk_top_hold_monitor #(
  parameter string NAME = "handshake"
) (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic ready
);

  longint unsigned cycle;
  longint unsigned transfers;
  longint unsigned held;
  longint unsigned holds;
  longint unsigned run;
  longint unsigned longest;
  longint unsigned first_held;
  longint unsigned last_held;

  initial begin
    cycle      = 0;
    transfers  = 0;
    held       = 0;
    holds      = 0;
    run        = 0;
    longest    = 0;
    first_held = 0;
    last_held  = 0;
  end

  // same count as the testbench's cycle
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Clocks with valid high and ready low
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && valid && !ready) begin
      if (held == 0) first_held = cycle;
      if (run == 0) holds++;
      held++;
      run++;
      last_held = cycle;
      if (run > longest) longest = run;
    end else begin
      run = 0;
    end
    if (rst_n && valid && ready) transfers++;
  end

  final begin
    string test_dir;
    int    records_fd;
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    records_fd = $fopen({test_dir, "/hold_", NAME, ".txt"}, "w");
    $fdisplay(records_fd, "hold %s transfers %0d held %0d holds %0d longest %0d first %0d last %0d",
              NAME, transfers, held, holds, longest, first_held, last_held);
    $fclose(records_fd);
  end

endmodule

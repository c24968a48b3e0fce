// ============================================================================
// tb_svk_resolver.sv : resolver unit testbench
// ============================================================================

module tb_svk_resolver;
  import svk_pkg::*;

  parameter int unsigned NUM_CARRIERS = 16;
  parameter int unsigned SOFT_WIDTH = 4;

  logic                                        clk;
  logic                                        rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0]      regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0]      regs_state;
  logic                [NUM_CARRIERS-1:0]      regs_restart;
  logic                                        carrier_resolver_valid;
  logic                                        carrier_resolver_ready;
  svk_soft_item_t                              carrier_resolver_item;
  logic                [NUM_CARRIERS-1:0]      framer_resolver_flip;
  logic                [NUM_CARRIERS-1:0]      carrier_lock;
  logic                                        resolver_viterbi_valid;
  logic                                        resolver_viterbi_ready;
  svk_code_bit_item_t                          resolver_viterbi_item;
  logic                [NUM_CARRIERS-1:0]      resolver_acq_request;
  logic                [NUM_CARRIERS-1:0]      resolver_carrier_lock;
  logic                [NUM_CARRIERS-1:0]      resolver_regs_lock;
  logic                [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis;
  logic                [NUM_CARRIERS-1:0]      resolver_regs_slip;
  logic                [NUM_CARRIERS-1:0]      resolver_regs_timeout;
  logic                [NUM_CARRIERS-1:0]      resolver_regs_idle;

  svk_resolver #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_config             (regs_config),
      .regs_state              (regs_state),
      .regs_restart            (regs_restart),
      .carrier_resolver_valid  (carrier_resolver_valid),
      .carrier_resolver_ready  (carrier_resolver_ready),
      .carrier_resolver_item   (carrier_resolver_item),
      .framer_resolver_flip    (framer_resolver_flip),
      .resolver_viterbi_valid  (resolver_viterbi_valid),
      .resolver_viterbi_ready  (resolver_viterbi_ready),
      .resolver_viterbi_item   (resolver_viterbi_item),
      .resolver_acq_request    (resolver_acq_request),
      .resolver_carrier_lock   (resolver_carrier_lock),
      .resolver_regs_lock      (resolver_regs_lock),
      .resolver_regs_hypothesis(resolver_regs_hypothesis),
      .resolver_regs_slip      (resolver_regs_slip),
      .resolver_regs_timeout   (resolver_regs_timeout),
      .resolver_regs_idle      (resolver_regs_idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Stimulus: kind carrier and seven fields per line
  //   1 symbol   c slot0 slot1 flags slot2 slot3 slot4 slot5, flags quarter_turn,
  //              burst_start and burst_end from bit 0
  //   2 restart  c modulation rate window_log2 threshold margin timeout lock_timeout
  //   3 flip     c
  //   4 carrier  c lock, carried by the symbols that follow
  //   5 burst    c burst_mode burst_fill, taken by the next restart of c
  //   6 gap      - clocks, no line taken for that many clocks
  // ==========================================================================
  int     line_kind     [           $];
  int     line_carrier  [           $];
  int     line_field    [           $] [7];
  int     line_index;
  int     gap_clocks;
  int     generation    [NUM_CARRIERS];
  int     burst_mode    [NUM_CARRIERS];
  int     burst_fill    [NUM_CARRIERS];
  longint cycle;
  longint max_cycles;
  int     ready_percent;
  int     valid_percent;
  int     seed;
  int     errors;
  int     log_fd;
  logic   stimulus_done;

  initial begin
    string path;
    int    fd;
    int    kind;
    int    c;
    int    f [7];
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5000000;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("valid_percent=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d %d", kind, c, f[0], f[1], f[2], f[3], f[4], f[5], f[6]
    ) == 9) begin
      line_kind.push_back(kind);
      line_carrier.push_back(c);
      line_field.push_back(f);
    end
    $fclose(fd);
    if (!$value$plusargs("log=%s", path)) $fatal(1, "no +log");
    log_fd      = $fopen(path, "w");
    errors      = 0;
    cycle       = 0;
    regs_config = '0;
    regs_state  = '0;
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      generation[k] = -1;
      burst_mode[k] = 0;
      burst_fill[k] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  assign stimulus_done = (line_index >= line_kind.size()) && !carrier_resolver_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_index             <= 0;
      gap_clocks             <= 0;
      carrier_resolver_valid <= 1'b0;
      regs_restart           <= '0;
      framer_resolver_flip   <= '0;
      carrier_lock           <= '1;
    end else begin
      regs_restart         <= '0;
      framer_resolver_flip <= '0;
      if (gap_clocks > 0) begin
        gap_clocks <= gap_clocks - 1;
        if (carrier_resolver_ready) carrier_resolver_valid <= 1'b0;
      end else if (!carrier_resolver_valid || carrier_resolver_ready) begin
        carrier_resolver_valid <= 1'b0;
        if (line_index < line_kind.size() && (($urandom % 100) < valid_percent)) begin
          int c;
          c = line_carrier[line_index];
          line_index <= line_index + 1;
          if (line_kind[line_index] == 2) begin
            if (generation[c] >= 0) begin
              $fdisplay(log_fd, "STATE %0d %0d %0d %0d %0d %0d", c, generation[c],
                        resolver_regs_lock[c], resolver_regs_hypothesis[c][6:3],
                        resolver_regs_hypothesis[c][2:0], resolver_carrier_lock[c]);
            end
            regs_config[c].modulation           <= svk_modulation_e'(line_field[line_index][0]);
            regs_config[c].code_rate            <= svk_code_rate_e'(line_field[line_index][1]);
            regs_config[c].resolver_window_log2 <= 4'(line_field[line_index][2]);
            regs_config[c].resolver_threshold   <= 8'(line_field[line_index][3]);
            regs_config[c].resolver_margin      <= 8'(line_field[line_index][4]);
            regs_config[c].resolver_timeout     <= 16'(line_field[line_index][5]);
            regs_config[c].carrier_lock_timeout <= 16'(line_field[line_index][6]);
            regs_config[c].burst_mode           <= burst_mode[c][0];
            regs_config[c].burst_fill           <= BURST_FILL_BITS'(burst_fill[c]);
            regs_state[c].enable                <= 1'b1;
            regs_state[c].epoch                 <= regs_state[c].epoch + 1'b1;
            regs_restart[c]                     <= 1'b1;
            generation[c]                       <= generation[c] + 1;
          end else if (line_kind[line_index] == 3) begin
            framer_resolver_flip[c] <= 1'b1;
            $fdisplay(log_fd, "FLIP %0d %0d", c, generation[c]);
          end else if (line_kind[line_index] == 4) begin
            carrier_lock[c] <= line_field[line_index][0][0];
          end else if (line_kind[line_index] == 5) begin
            burst_mode[c] = line_field[line_index][0];
            burst_fill[c] = line_field[line_index][1];
          end else if (line_kind[line_index] == 6) begin
            gap_clocks <= line_field[line_index][0] - 1;
          end else begin
            carrier_resolver_valid             <= 1'b1;
            carrier_resolver_item              <= '0;
            carrier_resolver_item.tag.carrier  <= svk_carrier_t'(c);
            carrier_resolver_item.tag.epoch    <= regs_state[c].epoch;
            carrier_resolver_item.soft_values[0] <= MAX_SOFT_WIDTH'(line_field[line_index][0]);
            carrier_resolver_item.soft_values[1] <= MAX_SOFT_WIDTH'(line_field[line_index][1]);
            for (int slot = 2; slot < SOFT_VALUES; slot++) begin
              carrier_resolver_item.soft_values[slot] <= MAX_SOFT_WIDTH'(line_field[line_index][slot+1]);
            end
            carrier_resolver_item.carrier_lock <= carrier_lock[c];
            carrier_resolver_item.quarter_turn <= line_field[line_index][2][0];
            carrier_resolver_item.burst_start  <= line_field[line_index][2][1];
            carrier_resolver_item.burst_end    <= line_field[line_index][2][2];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always_ff @(posedge clk) begin
    resolver_viterbi_ready <= (($urandom % 100) < ready_percent);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (resolver_viterbi_valid && resolver_viterbi_ready) begin
        int c;
        int age;
        c   = int'(resolver_viterbi_item.tag.carrier);
        age = int'(2'(regs_state[c].epoch - resolver_viterbi_item.tag.epoch));
        // Both locks as they stand after the bit, which the pipeline holds
        // back while the bit waits here
        $fdisplay(log_fd, "EMIT %0d %0d %0d %0d %0d %0d %0d %0d %0d", c, generation[c] - age,
                  int'(resolver_viterbi_item.value), resolver_viterbi_item.position,
                  resolver_viterbi_item.resolution_change, resolver_viterbi_item.burst_start,
                  resolver_viterbi_item.burst_last, resolver_carrier_lock[c], resolver_regs_lock[c]);
      end
      if (resolver_acq_request != resolver_regs_timeout) begin
        errors++;
        $display("acquisition request differs from the timeout event");
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if ((regs_config[c].modulation == MOD_BPSK) && !regs_restart[c] &&
            (resolver_regs_hypothesis[c][6:3] != 4'd0)) begin
          errors++;
          $display("carrier %0d: BPSK on map %0d", c, resolver_regs_hypothesis[c][6:3]);
        end
        if (resolver_regs_slip[c]) $fdisplay(log_fd, "SLIP %0d %0d", c, generation[c]);
        if (resolver_regs_timeout[c]) $fdisplay(log_fd, "TIMEOUT %0d %0d", c, generation[c]);
      end
    end
  end

  // ==========================================================================
  // Flow control and idle after a restart
  // ==========================================================================
  // Holds of carrier_resolver, the peak FIFO level, and the clocks after each
  // restart until the idle report rises
  longint holds;
  int     fifo_peak;
  logic   [NUM_CARRIERS-1:0] idle_watch;
  logic   [NUM_CARRIERS-1:0] idle_seen;
  int     idle_low      [NUM_CARRIERS];
  int     idle_generation[NUM_CARRIERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds      <= 0;
      fifo_peak  <= 0;
      idle_watch <= '0;
      idle_seen  <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        idle_low[c]        <= 0;
        idle_generation[c] <= 0;
      end
    end else begin
      if (carrier_resolver_valid && !carrier_resolver_ready) holds <= holds + 1;
      if (int'(dut.u_front.fifo_level) > fifo_peak) fifo_peak <= int'(dut.u_front.fifo_level);
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          if (idle_seen[c]) $fdisplay(log_fd, "IDLE %0d %0d %0d", c, idle_generation[c], idle_low[c]);
          idle_generation[c] <= generation[c] - 1;
          idle_seen[c]  <= 1'b1;
          idle_watch[c] <= 1'b1;
          idle_low[c]   <= 0;
        end else if (idle_watch[c]) begin
          if (resolver_regs_idle[c]) idle_watch[c] <= 1'b0;
          else idle_low[c] <= idle_low[c] + 1;
        end
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    wait (rst_n === 1'b1);
    wait (stimulus_done === 1'b1 || cycle > max_cycles);
    // long enough to drain a full symbol FIFO at a low ready rate
    repeat (1000) @(posedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (generation[c] >= 0) begin
        $fdisplay(log_fd, "STATE %0d %0d %0d %0d %0d %0d", c, generation[c], resolver_regs_lock[c],
                  resolver_regs_hypothesis[c][6:3], resolver_regs_hypothesis[c][2:0],
                  resolver_carrier_lock[c]);
      end
      if (!resolver_regs_idle[c]) begin
        errors++;
        $display("carrier %0d: idle low at the end", c);
      end
    end
    if (cycle > max_cycles) begin
      errors++;
      $display("watchdog at cycle %0d", cycle);
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (idle_seen[c]) $fdisplay(log_fd, "IDLE %0d %0d %0d", c, idle_generation[c], idle_low[c]);
    end
    $fdisplay(log_fd, "FLOW %0d %0d", holds, fifo_peak);
    $fdisplay(log_fd, "END %0d", errors);
    $fclose(log_fd);
    $display("simulation done, %0d testbench errors, %0d cycles", errors, cycle);
    $finish;
  end

endmodule

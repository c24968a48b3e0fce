// ============================================================================
// svk_timing_tb.sv : svk_timing testbench against the Python model
// ============================================================================

module svk_timing_tb;
  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned MAX_RUNS = 4;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic                                      clk;
  logic                                      rst_n;
  svk_carrier_config_t    [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t     [NUM_CARRIERS-1:0] regs_state;
  logic                   [NUM_CARRIERS-1:0] regs_restart;
  logic                                      engine_timing_valid;
  logic                                      engine_timing_ready;
  svk_mf_item_t                              engine_timing_item;
  logic                   [NUM_CARRIERS-1:0] carrier_timing_lock;
  logic                                      carrier_timing_error_valid;
  svk_timing_error_item_t                    carrier_timing_error_item;
  logic                                      timing_carrier_valid;
  logic                                      timing_carrier_ready;
  svk_interp_item_t                          timing_carrier_item;
  logic                   [NUM_CARRIERS-1:0] timing_regs_idle;

  svk_timing #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_config               (regs_config),
      .regs_state                (regs_state),
      .regs_restart              (regs_restart),
      .engine_timing_valid       (engine_timing_valid),
      .engine_timing_ready       (engine_timing_ready),
      .engine_timing_item        (engine_timing_item),
      .carrier_timing_lock       (carrier_timing_lock),
      .carrier_timing_error_valid(carrier_timing_error_valid),
      .carrier_timing_error_item (carrier_timing_error_item),
      .timing_carrier_valid      (timing_carrier_valid),
      .timing_carrier_ready      (timing_carrier_ready),
      .timing_carrier_item       (timing_carrier_item),
      .timing_regs_idle          (timing_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Expected items per carrier and run
  // ==========================================================================
  svk_interp_item_t expected        [           $];
  int               expected_base   [NUM_CARRIERS] [MAX_RUNS];
  int               expected_count  [NUM_CARRIERS] [MAX_RUNS];
  int               received_count  [NUM_CARRIERS] [MAX_RUNS];
  int               run_now         [NUM_CARRIERS];
  int               errors;
  int               checked;
  int               input_stalls;
  string            directory;
  int               gap_mode;
  int               stall_percent;
  int               hold_cycles;
  logic             hold_ready;
  int               expect_no_stall;

  task automatic load_files();
    int file;
    int carrier;
    int run;
    int values[7];
    int previous_key;
    file = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    regs_config = '0;
    regs_state  = '0;
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6]
    ) == 7) begin
      carrier                                = values[0];
      regs_config[carrier].modulation        = svk_modulation_e'(values[1]);
      regs_config[carrier].timing_step       = TIMING_STEP_WIDTH'(values[2]);
      regs_config[carrier].timing_step_recip = TIMING_RECIP_WIDTH'(values[3]);
      regs_config[carrier].timing_kp         = GAIN_WIDTH'(values[4]);
      regs_config[carrier].timing_ki         = GAIN_WIDTH'(values[5]);
      regs_state[carrier].enable             = values[6] != 0;
    end
    $fclose(file);

    file = $fopen({directory, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open expected");
    previous_key = -1;
    while ($fscanf(
        file, "%d %d %d %d %d %d", carrier, run, values[0], values[1], values[2], values[3]
    ) == 6) begin
      svk_interp_item_t item;
      item.tag.carrier = svk_carrier_t'(carrier);
      item.tag.epoch   = svk_epoch_t'(run);
      item.mid.i       = 16'(values[0]);
      item.mid.q       = 16'(values[1]);
      item.on_time.i   = 16'(values[2]);
      item.on_time.q   = 16'(values[3]);
      if (carrier * MAX_RUNS + run != previous_key) begin
        expected_base[carrier][run] = expected.size();
        previous_key = carrier * MAX_RUNS + run;
      end
      expected_count[carrier][run]++;
      expected.push_back(item);
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic accepted;

  always @(posedge clk) begin
    accepted <= engine_timing_valid && engine_timing_ready;
  end

  task automatic drive();
    int file;
    int kind;
    int carrier;
    int sample_i;
    int sample_q;
    int gap;
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    @(negedge clk);
    while ($fscanf(
        file, "%d %d %d %d", kind, carrier, sample_i, sample_q
    ) == 4) begin
      if (kind == 2) begin
        // Reset of the whole unit in mid-traffic; every carrier starts a new run
        rst_n = 1'b0;
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          regs_state[c].epoch = regs_state[c].epoch + 1'b1;
          run_now[c]++;
        end
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end
      if (kind == 1) begin
        // With +hold the output stalls across the restart, so that the queue
        // holds items of the old epoch when it comes
        hold_ready = hold_cycles != 0;
        repeat (hold_cycles) @(negedge clk);
        regs_restart[carrier]     = 1'b1;
        regs_state[carrier].epoch = regs_state[carrier].epoch + 1'b1;
        run_now[carrier]++;
        @(negedge clk);
        regs_restart = '0;
        repeat (hold_cycles) @(negedge clk);
        hold_ready = 1'b0;
        continue;
      end
      engine_timing_valid            = 1'b1;
      engine_timing_item.tag.carrier = svk_carrier_t'(carrier);
      engine_timing_item.tag.epoch   = regs_state[carrier].epoch;
      engine_timing_item.i           = 16'(sample_i);
      engine_timing_item.q           = 16'(sample_q);
      @(negedge clk);
      while (!accepted) begin
        input_stalls++;
        @(negedge clk);
      end
      engine_timing_valid = 1'b0;
      gap = (gap_mode == 0) ? 0 : (gap_mode == 1) ? (($urandom % 4 == 0) ? $urandom % 3 : 0) : gap_mode - 1;
      repeat (gap) @(negedge clk);
    end
    engine_timing_valid = 1'b0;
    $fclose(file);
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      timing_carrier_ready <= !hold_ready && (($urandom % 100) >= stall_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && timing_carrier_valid && timing_carrier_ready) begin
      int carrier;
      int run;
      int index;
      svk_interp_item_t want;
      carrier = int'(timing_carrier_item.tag.carrier);
      run     = run_now[carrier] - ((run_now[carrier] - int'(timing_carrier_item.tag.epoch)) & 3);
      index   = received_count[carrier][run];
      if (run < 0 || index >= expected_count[carrier][run]) begin
        $display("TEST FAILED carrier %0d run %0d: unexpected item %0d", carrier, run, index);
        errors++;
      end else begin
        want = expected[expected_base[carrier][run]+index];
        if ({timing_carrier_item.mid, timing_carrier_item.on_time} != {want.mid, want.on_time}) begin
          if (errors < 10) begin
            $display("mismatch carrier %0d run %0d item %0d: got %h want %h", carrier, run, index,
                     {timing_carrier_item.mid, timing_carrier_item.on_time}, {
                     want.mid, want.on_time});
          end
          errors++;
        end
        checked++;
      end
      received_count[carrier][run]++;
    end
  end

  // ==========================================================================
  // State after reset
  // ==========================================================================
  // Checked at the falling edge. A reset clears every item, so a carrier
  // holds nothing stale until its epoch next changes.
  svk_epoch_t [NUM_CARRIERS-1:0] reset_epoch;
  logic                          entered;
  int                            reset_errors;
  int                            idle_checks;

  initial begin
    entered      = 1'b0;
    reset_errors = 0;
    idle_checks  = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      entered = 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) reset_epoch[c] = regs_state[c].epoch;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_state[c].epoch == reset_epoch[c]) begin
          idle_checks++;
          if (!timing_regs_idle[c]) begin
            if (reset_errors < 20) begin
              $display("%0t carrier %0d: idle low with nothing stale held", $time, c);
            end
            reset_errors++;
          end
        end
      end
      if (timing_carrier_valid && !entered) begin
        if (reset_errors < 20) $display("%0t output valid before any sample entered", $time);
        reset_errors++;
      end
      if (engine_timing_valid && engine_timing_ready) entered = 1'b1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic logic all_received();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (received_count[c][run_now[c]] < expected_count[c][run_now[c]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int cycles;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("gap=%d", gap_mode)) gap_mode = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 0;
    hold_ready = 1'b0;
    expect_no_stall = $test$plusargs("nostall");
    errors = 0;
    checked = 0;
    input_stalls = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      run_now[c] = 0;
      for (int r = 0; r < MAX_RUNS; r++) begin
        expected_count[c][r] = 0;
        received_count[c][r] = 0;
        expected_base[c][r]  = 0;
      end
    end
    load_files();
    rst_n                      = 1'b0;
    regs_restart               = '0;
    engine_timing_valid        = 1'b0;
    engine_timing_item         = '0;
    carrier_timing_lock        = '0;
    carrier_timing_error_valid = 1'b0;
    carrier_timing_error_item  = '0;
    timing_carrier_ready       = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    fork
      drive();
      begin
        cycles = 0;
        while (cycles < WATCHDOG) begin
          @(posedge clk);
          cycles++;
        end
        $display("watchdog after %0d cycles", WATCHDOG);
        errors++;
      end
    join_any
    cycles = 0;
    while (!all_received() && cycles < 10000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);

    if (!all_received()) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (received_count[c][run_now[c]] != expected_count[c][run_now[c]]) begin
          $display("carrier %0d: received %0d of %0d", c, received_count[c][run_now[c]],
                   expected_count[c][run_now[c]]);
        end
      end
      $display("TEST FAILED missing items");
    end else if (timing_regs_idle != '1) begin
      $display("TEST FAILED idle low at end: %b", timing_regs_idle);
    end else if (reset_errors != 0 || idle_checks == 0) begin
      $display("TEST FAILED %0d errors after reset in %0d idle checks", reset_errors, idle_checks);
    end else if (expect_no_stall && input_stalls != 0) begin
      $display("TEST FAILED %0d input stalls at the per-carrier rate limit", input_stalls);
    end else if (errors != 0) begin
      $display("TEST FAILED %0d mismatches in %0d items", errors, checked);
    end else begin
      $display("checked %0d items, %0d idle bits, %0d input stall cycles", checked, idle_checks,
               input_stalls);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

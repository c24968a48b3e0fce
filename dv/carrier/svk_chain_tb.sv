// ============================================================================
// svk_chain_tb.sv : timing and carrier recovery chain against the Python model
// ============================================================================

module svk_chain_tb;
  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned SOFT_WIDTH = 4;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic                                            clk;
  logic                                            rst_n;
  svk_carrier_config_t    [NUM_CARRIERS-1:0]       regs_config;
  svk_carrier_state_t     [NUM_CARRIERS-1:0]       regs_state;
  logic                   [NUM_CARRIERS-1:0]       regs_restart;
  logic                                            engine_timing_valid;
  logic                                            engine_timing_ready;
  svk_mf_item_t                                    engine_timing_item;
  logic                                            timing_carrier_valid;
  logic                                            timing_carrier_ready;
  svk_interp_item_t                                timing_carrier_item;
  logic                                            acq_carrier_valid;
  svk_preload_item_t                               acq_carrier_item;
  logic                                            carrier_timing_error_valid;
  svk_timing_error_item_t                          carrier_timing_error_item;
  logic                                            carrier_resolver_valid;
  logic                                            carrier_resolver_ready;
  svk_soft_item_t                                  carrier_resolver_item;
  logic                   [NUM_CARRIERS-1:0]       carrier_acq_request;
  logic                   [NUM_CARRIERS-1:0]       carrier_acq_preloaded;
  logic                   [NUM_CARRIERS-1:0]       carrier_timing_lock;
  logic                   [NUM_CARRIERS-1:0]       carrier_regs_lock;
  logic                   [NUM_CARRIERS-1:0]       carrier_regs_lock_lost;
  logic                   [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error;
  logic                   [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal;
  logic                   [NUM_CARRIERS-1:0][15:0] carrier_regs_noise;
  logic                   [NUM_CARRIERS-1:0]       carrier_regs_idle;
  logic                   [NUM_CARRIERS-1:0]       timing_regs_idle;

  svk_timing #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_timing (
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

  svk_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_carrier (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_config               (regs_config),
      .regs_state                (regs_state),
      .regs_restart              (regs_restart),
      .timing_carrier_valid      (timing_carrier_valid),
      .timing_carrier_ready      (timing_carrier_ready),
      .timing_carrier_item       (timing_carrier_item),
      .acq_carrier_valid         (acq_carrier_valid),
      .acq_carrier_item          (acq_carrier_item),
      .resolver_carrier_lock     ('0),
      .framer_carrier_lock       ('0),
      .carrier_timing_error_valid(carrier_timing_error_valid),
      .carrier_timing_error_item (carrier_timing_error_item),
      .carrier_resolver_valid    (carrier_resolver_valid),
      .carrier_resolver_ready    (carrier_resolver_ready),
      .carrier_resolver_item     (carrier_resolver_item),
      .carrier_acq_request       (carrier_acq_request),
      .carrier_acq_preloaded     (carrier_acq_preloaded),
      .carrier_timing_lock       (carrier_timing_lock),
      .carrier_regs_lock         (carrier_regs_lock),
      .carrier_regs_lock_lost    (carrier_regs_lock_lost),
      .carrier_regs_mer_error    (carrier_regs_mer_error),
      .carrier_regs_mer_signal   (carrier_regs_mer_signal),
      .carrier_regs_noise        (carrier_regs_noise),
      .carrier_regs_idle         (carrier_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Expected results per carrier
  // ==========================================================================
  localparam int STREAMS = 2;
  localparam int MAX_RUNS = 4;
  int                       expected      [     STREAMS] [NUM_CARRIERS][MAX_RUNS] [$];
  int                       position      [     STREAMS] [NUM_CARRIERS][MAX_RUNS];
  int                       run_now       [NUM_CARRIERS];
  int                       preload       [NUM_CARRIERS];
  logic  [NUM_CARRIERS-1:0] active;
  int                       errors;
  string                    directory;
  int                       stall_percent;
  localparam int MAX_TARGETS = 2;
  int  mer_targets;
  int  mer_carrier   [MAX_TARGETS];
  int  mer_skip      [MAX_TARGETS];
  int  mer_target    [MAX_TARGETS];
  int  mer_tolerance [MAX_TARGETS];
  int  mer_windows   [MAX_TARGETS];
  real mer_error_sum [MAX_TARGETS];
  real mer_signal_sum[MAX_TARGETS];

  task automatic load_stream(input int stream, input string name, input int width);
    int file;
    int carrier;
    int run;
    int values  [SOFT_VALUES];
    int count;
    file = $fopen({directory, "/", name}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open %s", name);
    forever begin
      count = $fscanf(file, "%d %d", carrier, run);
      if (count != 2) break;
      for (int k = 0; k < width; k++) count += $fscanf(file, "%d", values[k]);
      if (count != width + 2) $fatal(1, "TEST FAILED short line in %s", name);
      for (int k = 0; k < width; k++) expected[stream][carrier][run].push_back(values[k]);
    end
    $fclose(file);
  endtask

  task automatic load_files();
    int file;
    int v[14];
    regs_config = '0;
    regs_state  = '0;
    active      = '0;
    file        = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12],
        v[13]
    ) == 14) begin
      regs_config[v[0]].modulation        = svk_modulation_e'(v[1]);
      regs_config[v[0]].timing_step       = TIMING_STEP_WIDTH'(v[2]);
      regs_config[v[0]].timing_step_recip = TIMING_RECIP_WIDTH'(v[3]);
      regs_config[v[0]].timing_kp         = GAIN_WIDTH'(v[4]);
      regs_config[v[0]].timing_ki         = GAIN_WIDTH'(v[5]);
      regs_config[v[0]].carrier_kp        = GAIN_WIDTH'(v[6]);
      regs_config[v[0]].carrier_ki        = GAIN_WIDTH'(v[7]);
      regs_config[v[0]].agc_reference     = 16'(v[8]);
      regs_config[v[0]].agc_shift         = 5'(v[9]);
      regs_config[v[0]].lock_threshold    = 16'(v[10]);
      regs_config[v[0]].lock_window_log2  = 4'(v[11]);
      regs_config[v[0]].mer_window_log2   = 4'(v[12]);
      preload[v[0]]                       = v[13];
      regs_state[v[0]].enable             = 1'b1;
      active[v[0]]                        = 1'b1;
    end
    $fclose(file);
    load_stream(0, "soft.txt", SOFT_VALUES);
    load_stream(1, "mer.txt", 3);
    file = $fopen({directory, "/mer_target.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open MER target");
    mer_targets = 0;
    while (mer_targets < MAX_TARGETS && $fscanf(
        file,
        "%d %d %d %d",
        mer_carrier[mer_targets],
        mer_skip[mer_targets],
        mer_target[mer_targets],
        mer_tolerance[mer_targets]
    ) == 4) begin
      mer_targets++;
    end
    if (mer_targets == 0) $fatal(1, "TEST FAILED cannot read MER target");
    $fclose(file);
  endtask

  // Outputs of an earlier run must match a prefix of that run
  task automatic check(input int stream, input int carrier, input svk_epoch_t epoch,
                       input int values[SOFT_VALUES], input int width);
    int run;
    int index;
    run   = run_now[carrier] - ((run_now[carrier] - int'(epoch)) & 3);
    index = position[stream][carrier][run];
    if (index + width > expected[stream][carrier][run].size()) begin
      $display("stream %0d carrier %0d run %0d: unexpected output %0d", stream, carrier, run,
               index / width);
      errors++;
    end else begin
      for (int k = 0; k < width; k++) begin
        if (values[k] != expected[stream][carrier][run][index+k]) begin
          if (errors < 12) begin
            $display("stream %0d carrier %0d run %0d item %0d field %0d: got %0d want %0d", stream,
                     carrier, run, index / width, k, values[k],
                     expected[stream][carrier][run][index+k]);
          end
          errors++;
        end
      end
    end
    position[stream][carrier][run] = index + width;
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
    int v[4];
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!active[c]) continue;
      acq_carrier_valid            = 1'b1;
      acq_carrier_item.tag.carrier = svk_carrier_t'(c);
      acq_carrier_item.tag.epoch   = regs_state[c].epoch;
      acq_carrier_item.frequency   = PHASE_WIDTH'(preload[c]);
      @(negedge clk);
    end
    acq_carrier_valid = 1'b0;
    while ($fscanf(
        file, "%d %d %d %d", v[0], v[1], v[2], v[3]
    ) == 4) begin
      if (v[0] == 1) begin
        regs_restart[v[1]]     = 1'b1;
        regs_state[v[1]].epoch = regs_state[v[1]].epoch + 1'b1;
        run_now[v[1]]++;
        @(negedge clk);
        regs_restart = '0;
        continue;
      end
      if (v[0] == 2) begin
        acq_carrier_valid            = 1'b1;
        acq_carrier_item.tag.carrier = svk_carrier_t'(v[1]);
        acq_carrier_item.tag.epoch   = regs_state[v[1]].epoch;
        acq_carrier_item.frequency   = PHASE_WIDTH'(v[2]);
        @(negedge clk);
        acq_carrier_valid = 1'b0;
        continue;
      end
      engine_timing_valid            = 1'b1;
      engine_timing_item.tag.carrier = svk_carrier_t'(v[1]);
      engine_timing_item.tag.epoch   = regs_state[v[1]].epoch;
      engine_timing_item.i           = 16'(v[2]);
      engine_timing_item.q           = 16'(v[3]);
      @(negedge clk);
      while (!accepted) @(negedge clk);
      engine_timing_valid = 1'b0;
      if ($urandom % 2 == 0) repeat ($urandom % 3) @(negedge clk);
    end
    engine_timing_valid = 1'b0;
    $fclose(file);
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][79:0] mer_previous;

  always @(posedge clk) begin
    if (rst_n) begin
      carrier_resolver_ready <= ($urandom % 100) >= stall_percent;
    end
  end

  always @(posedge clk) begin
    int values[SOFT_VALUES];
    if (rst_n) begin
      if (carrier_resolver_valid && carrier_resolver_ready) begin
        for (int slot = 0; slot < SOFT_VALUES; slot++) begin
          values[slot] = int'(carrier_resolver_item.soft_values[slot]);
        end
        check(0, int'(carrier_resolver_item.tag.carrier), carrier_resolver_item.tag.epoch, values,
              SOFT_VALUES);
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!active[c]) continue;
        if ({carrier_regs_mer_error[c], carrier_regs_mer_signal[c], carrier_regs_noise[c]} != mer_previous[c] &&
            carrier_regs_mer_signal[c] != 0) begin
          values[0] = int'(carrier_regs_mer_error[c]);
          values[1] = int'(carrier_regs_mer_signal[c]);
          values[2] = int'(carrier_regs_noise[c]);
          for (int target = 0; target < mer_targets; target++) begin
            if (c == mer_carrier[target] && run_now[c] == 0 &&
                position[1][c][0] / 3 >= mer_skip[target]) begin
              mer_error_sum[target] += real'(carrier_regs_mer_error[c]);
              mer_signal_sum[target] += real'(carrier_regs_mer_signal[c]);
              mer_windows[target]++;
            end
          end
          check(1, c, svk_epoch_t'(run_now[c]), values, 3);
        end
        mer_previous[c] = {
          carrier_regs_mer_error[c], carrier_regs_mer_signal[c], carrier_regs_noise[c]
        };
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic logic all_received();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (position[s][c][run_now[c]] < expected[s][c][run_now[c]].size()) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    int  cycles;
    real mer_db;
    real target_db;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    errors = 0;
    for (int target = 0; target < MAX_TARGETS; target++) begin
      mer_windows[target]    = 0;
      mer_error_sum[target]  = 0.0;
      mer_signal_sum[target] = 0.0;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      run_now[c] = 0;
      for (int s = 0; s < STREAMS; s++) for (int r = 0; r < MAX_RUNS; r++) position[s][c][r] = 0;
    end
    load_files();
    rst_n                  = 1'b0;
    regs_restart           = '0;
    engine_timing_valid    = 1'b0;
    engine_timing_item     = '0;
    acq_carrier_valid      = 1'b0;
    acq_carrier_item       = '0;
    carrier_resolver_ready = 1'b0;
    mer_previous           = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    cycles = 0;
    fork
      drive();
      while (cycles < WATCHDOG) begin
        @(posedge clk);
        cycles++;
      end
    join_any
    if (cycles >= WATCHDOG) begin
      $display("watchdog after %0d cycles", WATCHDOG);
      errors++;
    end
    cycles = 0;
    while (!all_received() && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (position[s][c][run_now[c]] != expected[s][c][run_now[c]].size()) begin
          $display("carrier %0d stream %0d: %0d of %0d values", c, s, position[s][c][run_now[c]],
                   expected[s][c][run_now[c]].size());
          errors++;
        end
      end
    end
    if ((carrier_regs_idle & timing_regs_idle) != '1) begin
      $display("idle low at end");
      errors++;
    end

    // MER of the fixed-point chain against the double-precision model
    for (int target = 0; target < mer_targets; target++) begin
      if (mer_windows[target] == 0 || mer_error_sum[target] <= 0.0) begin
        $display("carrier %0d: no MER windows measured", mer_carrier[target]);
        errors++;
        continue;
      end
      mer_db    = 10.0 * $log10(mer_signal_sum[target] / mer_error_sum[target]);
      target_db = real'(mer_target[target]) / 1000.0;
      $display(
          "MER carrier %0d over %0d windows: %0.3f dB, double-precision model %0.3f dB, difference %0.3f dB",
          mer_carrier[target], mer_windows[target], mer_db, target_db, mer_db - target_db);
      if (mer_db - target_db > real'(mer_tolerance[target]) / 1000.0 ||
          target_db - mer_db > real'(mer_tolerance[target]) / 1000.0) begin
        $display("MER outside %0.1f dB of the double-precision model",
                 real'(mer_tolerance[target]) / 1000.0);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

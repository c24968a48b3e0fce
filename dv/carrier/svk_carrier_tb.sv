// ============================================================================
// svk_carrier_tb.sv : svk_carrier testbench against the Python model
// ============================================================================

module svk_carrier_tb #(
    parameter int unsigned SOFT_WIDTH = 4
);
  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned MAX_RUNS = 4;
  localparam int unsigned WATCHDOG = 1_000_000;

  logic                                            clk;
  logic                                            rst_n;
  svk_carrier_config_t    [NUM_CARRIERS-1:0]       regs_config;
  svk_carrier_state_t     [NUM_CARRIERS-1:0]       regs_state;
  logic                   [NUM_CARRIERS-1:0]       regs_restart;
  logic                                            timing_carrier_valid;
  logic                                            timing_carrier_ready;
  svk_interp_item_t                                timing_carrier_item;
  logic                                            acq_carrier_valid;
  svk_preload_item_t                               acq_carrier_item;
  logic                   [NUM_CARRIERS-1:0]       resolver_carrier_lock;
  logic                   [NUM_CARRIERS-1:0]       framer_carrier_lock;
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
  logic                   [NUM_CARRIERS-1:0]       carrier_timing_abandon;
  logic                   [NUM_CARRIERS-1:0]       carrier_regs_burst_abandoned;
  logic                   [NUM_CARRIERS-1:0]       carrier_regs_burst_confirmed;

  svk_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_dut (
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
      .resolver_carrier_lock     (resolver_carrier_lock),
      .framer_carrier_lock       (framer_carrier_lock),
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
      .carrier_regs_idle         (carrier_regs_idle),
      .carrier_timing_abandon    (carrier_timing_abandon),
      .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
      .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Expected results per carrier and run
  // ==========================================================================
  // Streams: 0 soft values and quarter-turn flag, 1 timing errors, 2 MER
  // triples, 3 values ahead of the soft scale and the lock metric, 4 Costas
  // error and AGC amplitude, 5 lock and burst flags of the soft items, 6 burst
  // confirmations (1) and abandons (2), 7 AGC gain after each decision
  localparam int STREAMS = 8;
  localparam int MAX_WIDTH = SOFT_VALUES + 1;
  int                        expected       [     STREAMS] [NUM_CARRIERS] [MAX_RUNS] [$];
  int                        position       [     STREAMS] [NUM_CARRIERS] [MAX_RUNS];
  int                        status_rises   [NUM_CARRIERS] [    MAX_RUNS];
  int                        status_losses  [NUM_CARRIERS] [    MAX_RUNS];
  int                        status_locked  [NUM_CARRIERS] [    MAX_RUNS];
  int                        status_requests[NUM_CARRIERS] [    MAX_RUNS];
  int                        status_preloads[NUM_CARRIERS] [    MAX_RUNS];
  int                        status_timing  [NUM_CARRIERS] [    MAX_RUNS];
  int                        seen_rises     [NUM_CARRIERS] [    MAX_RUNS];
  int                        seen_losses    [NUM_CARRIERS] [    MAX_RUNS];
  int                        seen_requests  [NUM_CARRIERS] [    MAX_RUNS];
  int                        seen_preloads  [NUM_CARRIERS] [    MAX_RUNS];
  int                        seen_timing    [NUM_CARRIERS] [    MAX_RUNS];
  int                        run_now        [NUM_CARRIERS];
  logic   [NUM_CARRIERS-1:0] active;
  int                        errors;
  string                     directory;
  bit                        burst_test;
  bit                        gain_test;
  int                        stall_percent;
  int                        spacing;
  int                        input_stalls;
  int                        last_accept    [NUM_CARRIERS];
  bit                        schedule;
  longint                    schedule_start;
  longint                    cycle;
  logic                      hold_ready;
  int                        held_preloads;
  int                        held_changes;
  int                        spacing_errors;
  localparam int unsigned FULL_CLOCKS = 12;
  localparam int unsigned HELD_CLOCKS = 3;

  function automatic int run_of(int carrier, svk_epoch_t epoch);
    return run_now[carrier] - ((run_now[carrier] - int'(epoch)) & 3);
  endfunction

  task automatic load_stream(input int stream, input string name, input int width,
                             input bit optional = 1'b0);
    int file;
    int carrier;
    int run;
    int values  [MAX_WIDTH];
    int count;
    file = $fopen({directory, "/", name}, "r");
    if (file == 0 && optional) return;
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
    int v[10];
    regs_config = '0;
    regs_state  = '0;
    active      = '0;
    file        = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9]
    ) == 10) begin
      regs_config[v[0]].modulation           = svk_modulation_e'(v[1]);
      regs_config[v[0]].carrier_kp           = GAIN_WIDTH'(v[2]);
      regs_config[v[0]].carrier_ki           = GAIN_WIDTH'(v[3]);
      regs_config[v[0]].agc_reference        = 16'(v[4]);
      regs_config[v[0]].agc_shift            = 5'(v[5]);
      regs_config[v[0]].lock_threshold       = 16'(v[6]);
      regs_config[v[0]].lock_window_log2     = 4'(v[7]);
      regs_config[v[0]].mer_window_log2      = 4'(v[8]);
      regs_config[v[0]].carrier_lock_timeout = 16'(v[9]);
      regs_state[v[0]].enable                = 1'b1;
      active[v[0]]                           = 1'b1;
    end
    $fclose(file);
    load_stream(0, "soft.txt", MAX_WIDTH);
    load_stream(1, "terr.txt", 1);
    load_stream(2, "mer.txt", 3);
    load_stream(3, "raw.txt", SOFT_VALUES + 1);
    load_stream(4, "error.txt", 2);
    load_stream(6, "events.txt", 1, 1'b1);
    file = $fopen({directory, "/gain.txt"}, "r");
    gain_test = file != 0;
    if (gain_test) begin
      $fclose(file);
      load_stream(7, "gain.txt", 1);
    end
    // Burst carriers: carrier, CONFIRM, GEAR, burst KP and KI
    file = $fopen({directory, "/burst_config.txt"}, "r");
    burst_test = file != 0;
    if (burst_test) begin
      while ($fscanf(file, "%d %d %d %d %d", v[0], v[1], v[2], v[3], v[4]) == 5) begin
        regs_config[v[0]].burst_mode       = 1'b1;
        regs_config[v[0]].burst_confirm    = BURST_CONFIRM_BITS'(v[1]);
        regs_config[v[0]].burst_gear       = 16'(v[2]);
        regs_config[v[0]].burst_carrier_kp = GAIN_WIDTH'(v[3]);
        regs_config[v[0]].burst_carrier_ki = GAIN_WIDTH'(v[4]);
      end
      $fclose(file);
      load_stream(5, "flags.txt", 3);
    end
    file = $fopen({directory, "/status.txt"}, "r");
    while ($fscanf(
        file, "%d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]
    ) == 8) begin
      status_rises[v[0]][v[1]]    = v[2];
      status_losses[v[0]][v[1]]   = v[3];
      status_locked[v[0]][v[1]]   = v[4];
      status_requests[v[0]][v[1]] = v[5];
      status_preloads[v[0]][v[1]] = v[6];
      status_timing[v[0]][v[1]]   = v[7];
    end
    $fclose(file);
  endtask

  // Compare one observed tuple with the next expected one of its stream
  task automatic check(input int stream, input int carrier, input svk_epoch_t epoch,
                       input int values[MAX_WIDTH], input int width, input bit allow_stale);
    int run;
    int index;
    run   = run_of(carrier, epoch);
    index = position[stream][carrier][run];
    if (run != run_now[carrier] && !allow_stale) begin
      $display("stream %0d carrier %0d: stale output from run %0d", stream, carrier, run);
      errors++;
    end else if (index + width > expected[stream][carrier][run].size()) begin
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
    accepted <= timing_carrier_valid && timing_carrier_ready;
    cycle    <= cycle + 1;
  end

  // Optional minimum spacing between items of one carrier
  function automatic logic spacing_met(input int carrier);
    return cycle - last_accept[carrier] >= spacing;
  endfunction

  task automatic offer_item(input int v[6], input svk_burst_position_t position);
    timing_carrier_valid            = 1'b1;
    timing_carrier_item.tag.carrier = svk_carrier_t'(v[1]);
    timing_carrier_item.tag.epoch   = regs_state[v[1]].epoch;
    timing_carrier_item.mid.i       = 16'(v[2]);
    timing_carrier_item.mid.q       = 16'(v[3]);
    timing_carrier_item.on_time.i   = 16'(v[4]);
    timing_carrier_item.on_time.q   = 16'(v[5]);
    timing_carrier_item.burst       = position;
  endtask

  task automatic item_taken(input int carrier);
    last_accept[carrier] = cycle - 1;
    timing_carrier_valid = 1'b0;
  endtask

  task automatic read_item(input int file, output int v[6]);
    if ($fscanf(file, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]) != 6 || v[0] != 0) begin
      $fatal(1, "TEST FAILED a held preload needs item lines after it");
    end
  endtask

  // The preload arrives while the next item of its carrier waits at a full
  // input. The items of other carriers that follow it in the stimulus fill
  // the input with the output held. A filler read while the input is full is
  // offered after the held item, which keeps every carrier's own order.
  task automatic held_preload(input int file, input int carrier);
    int                 target [6];
    int                 filler [6];
    logic               waiting;
    int                 full_clocks;
    svk_carrier_pkg::svk_carrier_input_t entry;
    read_item(file, target);
    if (target[1] != carrier) begin
      $fatal(1, "TEST FAILED a held preload of carrier %0d is followed by carrier %0d", carrier,
             target[1]);
    end

    // Fill the input
    hold_ready  = 1'b1;
    waiting     = 1'b0;
    full_clocks = 0;
    while (full_clocks < FULL_CLOCKS) begin
      if (!waiting) begin
        read_item(file, filler);
        if (filler[1] == carrier) begin
          $fatal(1, "TEST FAILED the input did not fill before the held preload of carrier %0d",
                 carrier);
        end
        waiting = 1'b1;
      end
      if (timing_carrier_ready && spacing_met(filler[1])) begin
        offer_item(filler, '0);
        @(negedge clk);
        while (!accepted) @(negedge clk);
        item_taken(filler[1]);
        waiting     = 1'b0;
        full_clocks = 0;
      end else begin
        @(negedge clk);
        full_clocks = timing_carrier_ready ? 0 : full_clocks + 1;
      end
    end

    // Offer the item, then the preload while it waits
    offer_item(target, '0);
    @(negedge clk);
    if (accepted || timing_carrier_ready) begin
      $fatal(1, "TEST FAILED the item of carrier %0d was not held for its preload", carrier);
    end
    entry = u_dut.input_entry;
    acq_carrier_valid = 1'b1;
    @(negedge clk);
    acq_carrier_valid = 1'b0;
    repeat (HELD_CLOCKS) begin
      @(negedge clk);
      if (accepted) begin
        $fatal(1, "TEST FAILED the item of carrier %0d was taken with the output held", carrier);
      end
    end
    if ({u_dut.input_entry.preload, u_dut.input_entry.frequency} != {entry.preload, entry.frequency} &&
        u_dut.input_entry.preload && u_dut.input_entry.frequency == acq_carrier_item.frequency) begin
      held_changes++;
    end

    // Release the output and let the unit drain, so that the items after it
    // meet an empty unit with the output ready
    hold_ready = 1'b0;
    while (!accepted) @(negedge clk);
    item_taken(carrier);
    held_preloads++;
    while (u_dut.input_slot_valid != '0 || carrier_resolver_valid) @(negedge clk);
    if (waiting) begin
      while (!spacing_met(filler[1])) @(negedge clk);
      offer_item(filler, '0);
      @(negedge clk);
      while (!accepted) begin
        input_stalls++;
        @(negedge clk);
      end
      item_taken(filler[1]);
    end
  endtask

  task automatic drive();
    int                  file;
    int                  v   [6];
    svk_burst_position_t position;
    position = '0;
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    @(negedge clk);
    while ($fscanf(
        file, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]
    ) == 6) begin
      if (v[0] == 3) begin
        // Reset of the whole unit in mid-traffic; every carrier starts a new run
        rst_n = 1'b0;
        resolver_carrier_lock = '0;
        framer_carrier_lock = '0;
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          regs_state[c].epoch = regs_state[c].epoch + 1'b1;
          run_now[c]++;
        end
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end
      // Scheduled offer: the next item is offered in the given clock of the
      // schedule, or at once if an earlier item was held past it
      if (v[0] == 7) begin
        while (cycle - schedule_start < longint'(v[1])) @(negedge clk);
        continue;
      end
      if (v[0] == 1) begin
        regs_restart[v[1]]          = 1'b1;
        regs_state[v[1]].epoch      = regs_state[v[1]].epoch + 1'b1;
        resolver_carrier_lock[v[1]] = 1'b0;
        framer_carrier_lock[v[1]]   = 1'b0;
        run_now[v[1]]++;
        @(negedge clk);
        regs_restart = '0;
        continue;
      end
      if (v[0] == 4) begin
        // Decoding flags change once every item of the carrier has passed C5. An
        // accepted item can wait in the input buffer, so the count starts when
        // the buffer is empty.
        while (u_dut.input_slot_valid != '0) @(negedge clk);
        repeat (8) @(negedge clk);
        resolver_carrier_lock[v[1]] = v[2][0];
        framer_carrier_lock[v[1]]   = v[2][1];
        continue;
      end
      // Burst position and preloads of the next item, as timing recovery tags it
      if (v[0] == 5) begin
        position.kind  = svk_burst_position_e'(v[2]);
        position.index = BURST_SYMBOLS_BITS'(v[3]);
        position.first = v[4][0];
        position.last  = v[5][0];
        continue;
      end
      if (v[0] == 6) begin
        position.preload.frequency = PHASE_WIDTH'(v[2]);
        position.preload.phase     = PHASE_WIDTH'(v[3]);
        position.preload.gain      = BURST_GAIN_WIDTH'(v[4]);
        position.preload.noise     = BURST_NOISE_WIDTH'(v[5]);
        continue;
      end
      if (v[0] == 2) begin
        acq_carrier_item.tag.carrier = svk_carrier_t'(v[1]);
        acq_carrier_item.tag.epoch   = regs_state[v[1]].epoch;
        acq_carrier_item.frequency   = PHASE_WIDTH'(v[2]);
        if (v[3] != 0) begin
          held_preload(file, v[1]);
          continue;
        end
        acq_carrier_valid = 1'b1;
        @(negedge clk);
        acq_carrier_valid = 1'b0;
        continue;
      end
      while (!spacing_met(v[1])) @(negedge clk);
      offer_item(v, position);
      position = '0;
      @(negedge clk);
      while (!accepted) begin
        input_stalls++;
        @(negedge clk);
      end
      item_taken(v[1]);
      if (spacing == 0 && !schedule && $urandom % 3 == 0) repeat ($urandom % 4) @(negedge clk);
    end
    timing_carrier_valid = 1'b0;
    $fclose(file);
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  logic [NUM_CARRIERS-1:0]       lock_previous;
  logic [NUM_CARRIERS-1:0]       timing_previous;
  logic [NUM_CARRIERS-1:0][79:0] mer_previous;

  always @(posedge clk) begin
    if (rst_n) begin
      carrier_resolver_ready <= !hold_ready && (($urandom % 100) >= stall_percent);
    end
  end

  always @(posedge clk) begin
    int values[MAX_WIDTH];
    if (rst_n) begin
      if (carrier_resolver_valid && carrier_resolver_ready) begin
        for (int slot = 0; slot < SOFT_VALUES; slot++) begin
          values[slot] = int'(carrier_resolver_item.soft_values[slot]);
        end
        values[SOFT_VALUES] = int'(carrier_resolver_item.quarter_turn);
        check(0, int'(carrier_resolver_item.tag.carrier), carrier_resolver_item.tag.epoch, values,
              MAX_WIDTH, 1'b1);
        if (burst_test) begin
          values[0] = int'(carrier_resolver_item.carrier_lock);
          values[1] = int'(carrier_resolver_item.burst_start);
          values[2] = int'(carrier_resolver_item.burst_end);
          check(5, int'(carrier_resolver_item.tag.carrier), carrier_resolver_item.tag.epoch, values,
                3, 1'b1);
        end
      end
      // Values ahead of the soft scale, probed where the scale multiplies them,
      // so that saturated soft values still check every bit of the triples,
      // and the lock metric, which is otherwise seen only through lock events
      if (u_dut.control[6].valid && u_dut.decide_c6 && !u_dut.stale_c6 && !u_dut.burst[6].tail) begin
        for (int slot = 0; slot < SOFT_VALUES; slot++) begin
          values[slot] = int'(u_dut.u_soft.value_c6[slot]);
        end
        values[SOFT_VALUES] = int'(u_dut.metric_c6);
        check(3, int'(u_dut.control[6].tag.carrier), u_dut.control[6].tag.epoch, values,
              SOFT_VALUES + 1, 1'b0);
        if (gain_test) begin
          values[0] = int'(u_dut.front_next_c6.gain);
          check(7, int'(u_dut.control[6].tag.carrier), u_dut.control[6].tag.epoch, values, 1, 1'b0);
        end
      end
      // The error at a tie of the rail magnitudes is seen by no output of a
      // carrier whose loop gains are zero
      if (u_dut.control[5].valid && u_dut.decide_c5 && !svk_carrier_pkg::is_stale(
              u_dut.control[5].tag, regs_state[u_dut.control[5].tag.carrier]
          )) begin
        values[0] = int'(u_dut.costas_c5);
        values[1] = int'(u_dut.amplitude_c5);
        check(4, int'(u_dut.control[5].tag.carrier), u_dut.control[5].tag.epoch, values, 2, 1'b0);
      end
      if (carrier_timing_error_valid) begin
        values[0] = int'(carrier_timing_error_item.error);
        values[1] = 0;
        values[2] = 0;
        check(1, int'(carrier_timing_error_item.tag.carrier), carrier_timing_error_item.tag.epoch,
              values, 1, 1'b0);
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!active[c]) continue;
        if ({carrier_regs_mer_error[c], carrier_regs_mer_signal[c], carrier_regs_noise[c]} != mer_previous[c] &&
            carrier_regs_mer_signal[c] != 0) begin
          values[0] = int'(carrier_regs_mer_error[c]);
          values[1] = int'(carrier_regs_mer_signal[c]);
          values[2] = int'(carrier_regs_noise[c]);
          check(2, c, svk_epoch_t'(run_now[c]), values, 3, 1'b0);
        end
        mer_previous[c] = {
          carrier_regs_mer_error[c], carrier_regs_mer_signal[c], carrier_regs_noise[c]
        };
        if (carrier_regs_burst_confirmed[c] || carrier_regs_burst_abandoned[c]) begin
          values[0] = carrier_regs_burst_confirmed[c] ? 1 : 2;
          check(6, c, svk_epoch_t'(run_now[c]), values, 1, 1'b0);
        end
        if (carrier_regs_lock[c] && !lock_previous[c]) seen_rises[c][run_now[c]]++;
        if (carrier_timing_lock[c] && !timing_previous[c]) seen_timing[c][run_now[c]]++;
        if (carrier_regs_lock_lost[c]) seen_losses[c][run_now[c]]++;
        if (carrier_acq_request[c]) seen_requests[c][run_now[c]]++;
        if (carrier_acq_preloaded[c]) seen_preloads[c][run_now[c]]++;
        if (carrier_regs_lock_lost[c] &&
            (carrier_acq_request[c] == (resolver_carrier_lock[c] && framer_carrier_lock[c]))) begin
          $display("carrier %0d: lock loss with request %0d while decoding %0d", c,
                   carrier_acq_request[c], resolver_carrier_lock[c] && framer_carrier_lock[c]);
          errors++;
        end
      end
      lock_previous   <= carrier_regs_lock;
      timing_previous <= carrier_timing_lock;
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
    int cycles;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 0;
    schedule = $test$plusargs("schedule");
    errors = 0;
    input_stalls = 0;
    held_preloads = 0;
    held_changes = 0;
    spacing_errors = 0;
    hold_ready = 1'b0;
    cycle = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) last_accept[c] = -1000;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      run_now[c] = 0;
      for (int r = 0; r < MAX_RUNS; r++) begin
        for (int s = 0; s < STREAMS; s++) position[s][c][r] = 0;
        status_rises[c][r]  = 0;
        status_losses[c][r] = 0;
        status_locked[c][r] = 0;
        status_requests[c][r] = 0;
        status_preloads[c][r] = 0;
        status_timing[c][r] = 0;
        seen_timing[c][r] = 0;
        seen_preloads[c][r] = 0;
        seen_rises[c][r]    = 0;
        seen_losses[c][r]   = 0;
        seen_requests[c][r] = 0;
      end
    end
    load_files();
    rst_n                  = 1'b0;
    regs_restart           = '0;
    timing_carrier_valid   = 1'b0;
    timing_carrier_item    = '0;
    acq_carrier_valid      = 1'b0;
    acq_carrier_item       = '0;
    resolver_carrier_lock  = '0;
    framer_carrier_lock    = '0;
    carrier_resolver_ready = 1'b0;
    lock_previous          = '0;
    timing_previous        = '0;
    mer_previous           = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    schedule_start = cycle;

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
      if (!active[c]) continue;
      for (int s = 0; s < STREAMS; s++) begin
        if (position[s][c][run_now[c]] != expected[s][c][run_now[c]].size()) begin
          $display("carrier %0d stream %0d: %0d of %0d values", c, s, position[s][c][run_now[c]],
                   expected[s][c][run_now[c]].size());
          errors++;
        end
      end
      if (seen_rises[c][run_now[c]] != status_rises[c][run_now[c]] ||
          seen_losses[c][run_now[c]] != status_losses[c][run_now[c]] ||
          seen_requests[c][run_now[c]] != status_requests[c][run_now[c]] ||
          seen_preloads[c][run_now[c]] != status_preloads[c][run_now[c]] ||
          seen_timing[c][run_now[c]] != status_timing[c][run_now[c]] ||
          int'(carrier_regs_lock[c]) != status_locked[c][run_now[c]]) begin
        $display(
            "carrier %0d: lock rises %0d losses %0d requests %0d preloads %0d locked %0d, model %0d %0d %0d %0d %0d",
            c, seen_rises[c][run_now[c]], seen_losses[c][run_now[c]], seen_requests[c][run_now[c]],
            seen_preloads[c][run_now[c]], carrier_regs_lock[c], status_rises[c][run_now[c]],
            status_losses[c][run_now[c]], status_requests[c][run_now[c]],
            status_preloads[c][run_now[c]], status_locked[c][run_now[c]]);
        $display("carrier %0d: timing lock rises %0d, model %0d", c, seen_timing[c][run_now[c]],
                 status_timing[c][run_now[c]]);
        errors++;
      end
    end
    if (carrier_regs_idle != '1) begin
      $display("idle low at end: %b", carrier_regs_idle);
      errors++;
    end
    if (spacing != 0 && input_stalls != 0) begin
      $display("CHECK FAILED spacing_input_stalls %0d input stall cycles with items %0d clocks apart",
               input_stalls, spacing);
      spacing_errors++;
    end
    if (schedule && input_stalls != 0) begin
      $display("CHECK FAILED schedule_input_stalls %0d input stall cycles with the output ready",
               input_stalls);
      spacing_errors++;
    end
    if (held_changes != held_preloads) begin
      $display("%0d of %0d held preloads reached the entry of the held item", held_changes,
               held_preloads);
      errors++;
    end
    $display("input stall cycles: %0d", input_stalls);
    if (held_preloads != 0) $display("preloads beside a held item: %0d", held_preloads);
    if (errors != 0) $display("CHECK FAILED results %0d errors", errors);
    if (errors + spacing_errors != 0) begin
      $display("TEST FAILED %0d errors", errors + spacing_errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

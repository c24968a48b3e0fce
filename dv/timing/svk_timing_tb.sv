// ============================================================================
// svk_timing_tb.sv : svk_timing testbench against the Python model
// ============================================================================

module svk_timing_tb;
  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned MAX_RUNS = 8;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic                                       clk;
  logic                                       rst_n;
  svk_carrier_config_t     [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t      [NUM_CARRIERS-1:0] regs_state;
  logic                    [NUM_CARRIERS-1:0] regs_restart;
  logic                                       engine_timing_valid;
  logic                                       engine_timing_ready;
  svk_mf_item_t                               engine_timing_item;
  logic                    [NUM_CARRIERS-1:0] carrier_timing_lock;
  logic                                       carrier_timing_error_valid;
  svk_timing_error_item_t                     carrier_timing_error_item;
  logic                                       timing_carrier_valid;
  logic                                       timing_carrier_ready;
  svk_interp_item_t                           timing_carrier_item;
  logic                    [NUM_CARRIERS-1:0] timing_regs_idle;
  logic                                       timing_burst_valid;
  svk_burst_interp_item_t                     timing_burst_item;
  logic                    [NUM_CARRIERS-1:0] timing_burst_rearm;
  logic                                       burst_timing_valid;
  svk_burst_handoff_item_t                    burst_timing_item;
  logic                    [NUM_CARRIERS-1:0] carrier_timing_abandon;
  svk_burst_state_e        [NUM_CARRIERS-1:0] timing_regs_burst_state;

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
      .timing_regs_idle          (timing_regs_idle),
      .timing_burst_valid        (timing_burst_valid),
      .timing_burst_item         (timing_burst_item),
      .timing_burst_rearm        (timing_burst_rearm),
      .burst_timing_valid        (burst_timing_valid),
      .burst_timing_item         (burst_timing_item),
      .carrier_timing_abandon    (carrier_timing_abandon),
      .timing_regs_burst_state   (timing_regs_burst_state)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Expected items per carrier and run
  // ==========================================================================
  svk_interp_item_t expected         [           $];
  int               expected_base    [NUM_CARRIERS] [MAX_RUNS];
  int               expected_count   [NUM_CARRIERS] [MAX_RUNS];
  int               received_count   [NUM_CARRIERS] [MAX_RUNS];
  int               run_now          [NUM_CARRIERS];
  int               errors;
  int               checked;
  int               input_stalls;
  string            directory;
  int               gap_mode;
  int               stall_percent;
  int               hold_cycles;
  logic             hold_ready;
  int               expect_no_stall;
  int               stall_clocks;
  int               events_driven;
  int               lines_driven;
  int               tagged_checked;
  int               steps_stalled;
  int               restarts_in_state[           3];
  int               stalled_events;
  int               stalled_marks;
  localparam int unsigned STEP_STALL = 12;
  localparam int unsigned STALLED = 3;
  localparam int unsigned FULL_CLOCKS = 8;
  localparam int unsigned HELD_CLOCKS = 3;

  // Burst tokens to svk_burst: an interpolant, or a rearm pulse (rearm set)
  typedef struct packed {
    logic        rearm;
    logic        on_time;
    logic [7:0]  count;
    svk_symbol_t value;
  } token_t;

  token_t           expected_tokens[NUM_CARRIERS][MAX_RUNS] [$];
  int               received_tokens[NUM_CARRIERS][MAX_RUNS];
  svk_burst_state_e expected_states[NUM_CARRIERS][MAX_RUNS] [$];
  int               received_states[NUM_CARRIERS][MAX_RUNS];
  int               token_errors;
  int               state_errors;
  int               burst_checked;

  // Lines of the vector files carry optional trailing fields, which read as
  // zero. $sscanf gives -1 when a line ends before its format, so the fields
  // are counted first.
  function automatic int field_count(input string line);
    int   count;
    logic in_field;
    count = 0;
    in_field = 1'b0;
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == " " || line[k] == "\t" || line[k] == "\n" || line[k] == "\r") begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  task automatic load_files();
    int file;
    int count;
    int carrier;
    int run;
    int values[12];
    logic [31:0] words[4];
    int previous_key;
    string line;
    file = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    regs_config = '0;
    regs_state  = '0;
    while ($fgets(
        line, file
    ) != 0) begin
      values = '{default: 0};
      count  = field_count(line);
      if (count < 7) continue;
      void'($sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11]
      ));
      carrier                                = values[0];
      regs_config[carrier].modulation        = svk_modulation_e'(values[1]);
      regs_config[carrier].timing_step       = TIMING_STEP_WIDTH'(values[2]);
      regs_config[carrier].timing_step_recip = TIMING_RECIP_WIDTH'(values[3]);
      regs_config[carrier].timing_kp         = GAIN_WIDTH'(values[4]);
      regs_config[carrier].timing_ki         = GAIN_WIDTH'(values[5]);
      regs_state[carrier].enable             = values[6] != 0;
      regs_config[carrier].burst_mode        = values[7] != 0;
      regs_config[carrier].burst_symbols     = BURST_SYMBOLS_BITS'(values[8]);
      regs_config[carrier].burst_gear        = 16'(values[9]);
      regs_config[carrier].burst_timing_kp   = GAIN_WIDTH'(values[10]);
      regs_config[carrier].burst_timing_ki   = GAIN_WIDTH'(values[11]);
    end
    $fclose(file);

    file = $fopen({directory, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open expected");
    previous_key = -1;
    while ($fgets(
        line, file
    ) != 0) begin
      svk_interp_item_t entry;
      values = '{default: 0};
      words  = '{default: 0};
      count  = field_count(line);
      if (count < 6) continue;
      void'($sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %h %h %h %h",
          carrier,
          run,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          words[0],
          words[1],
          words[2],
          words[3]
      ));
      entry                         = '0;
      entry.tag.carrier             = svk_carrier_t'(carrier);
      entry.tag.epoch               = svk_epoch_t'(run);
      entry.mid.i                   = 16'(values[0]);
      entry.mid.q                   = 16'(values[1]);
      entry.on_time.i               = 16'(values[2]);
      entry.on_time.q               = 16'(values[3]);
      entry.burst.kind              = svk_burst_position_e'(values[4]);
      entry.burst.index             = BURST_SYMBOLS_BITS'(values[5]);
      entry.burst.first             = values[6] != 0;
      entry.burst.last              = values[7] != 0;
      entry.burst.preload.frequency = words[0];
      entry.burst.preload.phase     = words[1];
      entry.burst.preload.gain      = BURST_GAIN_WIDTH'(words[2]);
      entry.burst.preload.noise     = BURST_NOISE_WIDTH'(words[3]);
      if (run >= MAX_RUNS)
        $fatal(1, "TEST FAILED run %0d beyond the testbench's %0d", run, MAX_RUNS);
      if (carrier * MAX_RUNS + run != previous_key) begin
        expected_base[carrier][run] = expected.size();
        previous_key = carrier * MAX_RUNS + run;
      end
      expected_count[carrier][run]++;
      expected.push_back(entry);
    end
    $fclose(file);

    // Burst tokens and state changes exist for the burst cases only
    file = $fopen({directory, "/burst.txt"}, "r");
    if (file != 0) begin
      while ($fgets(
          line, file
      ) != 0) begin
        token_t token;
        if (field_count(line) != 7) continue;
        void'($sscanf(
            line,
            "%d %d %d %d %d %d %d",
            carrier,
            run,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4]
        ));
        token.rearm   = values[0] != 0;
        token.on_time = values[1] != 0;
        token.count   = 8'(values[2]);
        token.value.i = 16'(values[3]);
        token.value.q = 16'(values[4]);
        expected_tokens[carrier][run].push_back(token);
      end
      $fclose(file);
    end
    file = $fopen({directory, "/states.txt"}, "r");
    if (file != 0) begin
      while ($fgets(
          line, file
      ) != 0) begin
        if (field_count(line) != 3) continue;
        void'($sscanf(line, "%d %d %d", carrier, run, values[0]));
        expected_states[carrier][run].push_back(svk_burst_state_e'(values[0]));
      end
      $fclose(file);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic accepted;

  always @(posedge clk) begin
    accepted <= engine_timing_valid && engine_timing_ready;
  end

  // One sample, held until it is accepted, then the random gap
  task automatic offer_sample(input int carrier, input int sample_i, input int sample_q);
    int gap;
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
  endtask

  // A burst event alone takes one clock with no sample offered. Mode 1 drives
  // it beside the next stimulus line, a sample that is then accepted in the
  // event clock, so the model gives the event to the sample after it.
  task automatic burst_event(input int file, input int mode);
    string line;
    int    kind;
    int    carrier;
    int    sample_i;
    int    sample_q;
    events_driven++;
    if (mode != 1) begin
      if (mode == 2) stall_clocks = STEP_STALL;
      @(negedge clk);
      burst_timing_valid     = 1'b0;
      carrier_timing_abandon = '0;
      return;
    end
    if ($fgets(line, file) == 0 || field_count(line) != 4) begin
      $fatal(1, "TEST FAILED an event beside a sample needs a sample line after it");
    end
    void'($sscanf(line, "%d %d %d %d", kind, carrier, sample_i, sample_q));
    if (kind != 0) $fatal(1, "TEST FAILED an event beside a sample needs a sample line after it");
    lines_driven++;
    while (!engine_timing_ready) @(negedge clk);
    engine_timing_valid            = 1'b1;
    engine_timing_item.tag.carrier = svk_carrier_t'(carrier);
    engine_timing_item.tag.epoch   = regs_state[carrier].epoch;
    engine_timing_item.i           = 16'(sample_i);
    engine_timing_item.q           = 16'(sample_q);
    @(negedge clk);
    if (!accepted) $fatal(1, "TEST FAILED sample beside an event was not accepted");
    burst_timing_valid     = 1'b0;
    carrier_timing_abandon = '0;
    engine_timing_valid    = 1'b0;
  endtask

  // Sample line that follows a stalled event
  task automatic read_sample(input int file, output int carrier, output int sample_i,
                             output int sample_q);
    string line;
    int    kind;
    if ($fgets(line, file) == 0 || field_count(line) != 4) begin
      $fatal(1, "TEST FAILED a stalled event needs sample lines after it");
    end
    void'($sscanf(line, "%d %d %d %d", kind, carrier, sample_i, sample_q));
    if (kind != 0) $fatal(1, "TEST FAILED a stalled event needs sample lines after it");
    lines_driven++;
  endtask

  // The event arrives while the next sample of its carrier waits at a full
  // input. The samples of other carriers that follow it in the stimulus fill
  // the input with the output held. Their order against the carrier's own
  // lines does not change what either carrier's model gives.
  task automatic stalled_event(input int file, input int carrier, input logic abandon);
    int                            target_carrier;
    int                            target_i;
    int                            target_q;
    int                            filler_carrier;
    int                            filler_i;
    int                            filler_q;
    int                            full_clocks;
    svk_timing_pkg::timing_marks_t marks;
    events_driven++;
    read_sample(file, target_carrier, target_i, target_q);
    if (target_carrier != carrier) begin
      $fatal(1, "TEST FAILED a stalled event of carrier %0d is followed by carrier %0d", carrier,
             target_carrier);
    end

    // Fill the input
    hold_ready  = 1'b1;
    full_clocks = 0;
    while (full_clocks < FULL_CLOCKS) begin
      if (engine_timing_ready) begin
        read_sample(file, filler_carrier, filler_i, filler_q);
        if (filler_carrier == carrier) begin
          $fatal(1, "TEST FAILED the input of carrier %0d did not fill before its stalled event",
                 carrier);
        end
        engine_timing_valid            = 1'b1;
        engine_timing_item.tag.carrier = svk_carrier_t'(filler_carrier);
        engine_timing_item.tag.epoch   = regs_state[filler_carrier].epoch;
        engine_timing_item.i           = 16'(filler_i);
        engine_timing_item.q           = 16'(filler_q);
        @(negedge clk);
        while (!accepted) @(negedge clk);
        engine_timing_valid = 1'b0;
        full_clocks         = 0;
      end else begin
        @(negedge clk);
        full_clocks++;
      end
    end

    // Offer the sample, then the event while it waits
    engine_timing_valid            = 1'b1;
    engine_timing_item.tag.carrier = svk_carrier_t'(carrier);
    engine_timing_item.tag.epoch   = regs_state[carrier].epoch;
    engine_timing_item.i           = 16'(target_i);
    engine_timing_item.q           = 16'(target_q);
    @(negedge clk);
    if (accepted || engine_timing_ready) begin
      $fatal(1, "TEST FAILED the sample of carrier %0d was not held for its stalled event", carrier);
    end
    marks = u_dut.accept_marks;
    if (abandon) carrier_timing_abandon[carrier] = 1'b1;
    else burst_timing_valid = 1'b1;
    @(negedge clk);
    burst_timing_valid     = 1'b0;
    carrier_timing_abandon = '0;
    repeat (HELD_CLOCKS) begin
      @(negedge clk);
      if (accepted) begin
        $fatal(1, "TEST FAILED the sample of carrier %0d was taken with the output held", carrier);
      end
    end
    if (u_dut.accept_marks != marks) stalled_marks++;

    // Release the output
    hold_ready = 1'b0;
    while (!accepted) begin
      input_stalls++;
      @(negedge clk);
    end
    engine_timing_valid = 1'b0;
    stalled_events++;
  endtask

  task automatic drive();
    int    file;
    int    kind;
    int    carrier;
    int    fields[3];
    logic  [31:0] words[4];
    string line;
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    @(negedge clk);
    while ($fgets(
        line, file
    ) != 0) begin
      if (field_count(line) < 4) continue;
      fields = '{default: 0};
      words  = '{default: 0};
      void'($sscanf(
          line,
          "%d %d %d %d %d %h %h %h %h",
          kind,
          carrier,
          fields[0],
          fields[1],
          fields[2],
          words[0],
          words[1],
          words[2],
          words[3]
      ));
      lines_driven++;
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
      if (kind == 3) begin
        // Hand-off: mode, stale flag, tau0, then the preload words
        burst_timing_item.tag.carrier       = svk_carrier_t'(carrier);
        burst_timing_item.tag.epoch         = regs_state[carrier].epoch - svk_epoch_t'(fields[1]);
        burst_timing_item.tau0              = BURST_TAU_WIDTH'(fields[2]);
        burst_timing_item.preload.frequency = words[0];
        burst_timing_item.preload.phase     = words[1];
        burst_timing_item.preload.gain      = BURST_GAIN_WIDTH'(words[2]);
        burst_timing_item.preload.noise     = BURST_NOISE_WIDTH'(words[3]);
        if (fields[0] == STALLED) begin
          stalled_event(file, carrier, 1'b0);
        end else begin
          burst_timing_valid = 1'b1;
          burst_event(file, fields[0]);
        end
        continue;
      end
      if (kind == 4) begin
        if (fields[0] == STALLED) begin
          stalled_event(file, carrier, 1'b1);
        end else begin
          carrier_timing_abandon[carrier] = 1'b1;
          burst_event(file, fields[0]);
        end
        continue;
      end
      offer_sample(carrier, fields[0], fields[1]);
    end
    engine_timing_valid = 1'b0;
    $fclose(file);
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      timing_carrier_ready <= !hold_ready && (stall_clocks == 0) &&
                              (($urandom % 100) >= stall_percent);
      if (stall_clocks != 0) stall_clocks--;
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
        if ({timing_carrier_item.mid, timing_carrier_item.on_time, timing_carrier_item.burst} !=
            {want.mid, want.on_time, want.burst}) begin
          if (errors < 10) begin
            $display("mismatch carrier %0d run %0d item %0d: got %h %h want %h %h", carrier, run,
                     index, {timing_carrier_item.mid, timing_carrier_item.on_time},
                     timing_carrier_item.burst, {want.mid, want.on_time}, want.burst);
          end
          errors++;
        end
        checked++;
        if (want.burst.kind != POSITION_NONE) tagged_checked++;
      end
      received_count[carrier][run]++;
    end
  end

  // ==========================================================================
  // Burst port, rearm pulses and burst state
  // ==========================================================================
  // Interpolants carry their epoch. Rearm pulses and state changes carry none,
  // so they are counted to the run that was current before a restart edge.
  int                                  token_run  [NUM_CARRIERS];
  svk_burst_state_e [NUM_CARRIERS-1:0] state_seen;

  task automatic check_token(input int carrier, input int run, input token_t token);
    int index;
    index = received_tokens[carrier][run];
    if (run < 0 || index >= expected_tokens[carrier][run].size()) begin
      if (token_errors < 10) begin
        $display("%0t carrier %0d run %0d: unexpected %s %0d", $time, carrier, run,
                 token.rearm ? "rearm" : "interpolant", index);
      end
      token_errors++;
    end else if (token != expected_tokens[carrier][run][index]) begin
      if (token_errors < 10) begin
        $display("%0t carrier %0d run %0d token %0d: got %h want %h", $time, carrier, run, index,
                 token, expected_tokens[carrier][run][index]);
      end
      token_errors++;
    end else begin
      burst_checked++;
    end
    if (run >= 0) received_tokens[carrier][run]++;
  endtask

  task automatic check_state(input int carrier, input int run, input svk_burst_state_e state);
    int index;
    index = received_states[carrier][run];
    if (index >= expected_states[carrier][run].size()) begin
      if (state_errors < 10) begin
        $display("%0t carrier %0d run %0d: unexpected state %0d", $time, carrier, run, state);
      end
      state_errors++;
    end else if (state != expected_states[carrier][run][index]) begin
      if (state_errors < 10) begin
        $display("%0t carrier %0d run %0d state %0d: got %0d want %0d", $time, carrier, run, index,
                 state, expected_states[carrier][run][index]);
      end
      state_errors++;
    end
    received_states[carrier][run]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        token_run[c]  = run_now[c];
        state_seen[c] = BURST_WAITING;
      end
    end else begin
      if (timing_burst_valid) begin
        int     carrier;
        int     run;
        token_t token;
        carrier = int'(timing_burst_item.tag.carrier);
        run = run_now[carrier] - ((run_now[carrier] - int'(timing_burst_item.tag.epoch)) & 3);
        token.rearm = 1'b0;
        token.on_time = timing_burst_item.on_time;
        token.count = timing_burst_item.count;
        token.value = timing_burst_item.value;
        check_token(carrier, run, token);
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (timing_burst_rearm[c])
          check_token(c, token_run[c], token_t'{rearm: 1'b1, default: '0});
        if (timing_regs_burst_state[c] != state_seen[c]) begin
          // A step issued in the clock before this edge, with the output stalled
          if (state_seen[c] == BURST_WAITING && !timing_carrier_ready) steps_stalled++;
          check_state(c, token_run[c], timing_regs_burst_state[c]);
          state_seen[c] = timing_regs_burst_state[c];
        end
        // The restart returns the state to waiting at this edge
        if (regs_restart[c]) begin
          if (regs_config[c].burst_mode) restarts_in_state[timing_regs_burst_state[c]]++;
          token_run[c]++;
          state_seen[c] = BURST_WAITING;
        end
      end
    end
  end

  // ==========================================================================
  // State after reset
  // ==========================================================================
  // Checked at the falling edge. A reset clears every item, so a carrier
  // holds nothing stale until its next restart. Runs are compared rather
  // than epochs, which repeat after four restarts.
  int   reset_run    [NUM_CARRIERS];
  logic entered;
  int   reset_errors;
  int   idle_checks;

  initial begin
    entered      = 1'b0;
    reset_errors = 0;
    idle_checks  = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      entered = 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) reset_run[c] = run_now[c];
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (run_now[c] == reset_run[c]) begin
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
      if (received_tokens[c][run_now[c]] < expected_tokens[c][run_now[c]].size()) return 1'b0;
      if (received_states[c][run_now[c]] < expected_states[c][run_now[c]].size()) return 1'b0;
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
    stall_clocks = 0;
    events_driven = 0;
    lines_driven = 0;
    tagged_checked = 0;
    steps_stalled = 0;
    stalled_events = 0;
    stalled_marks = 0;
    restarts_in_state = '{default: 0};
    token_errors = 0;
    state_errors = 0;
    burst_checked = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      run_now[c] = 0;
      for (int r = 0; r < MAX_RUNS; r++) begin
        expected_count[c][r]  = 0;
        received_count[c][r]  = 0;
        expected_base[c][r]   = 0;
        received_tokens[c][r] = 0;
        received_states[c][r] = 0;
      end
    end
    load_files();
    rst_n                      = 1'b0;
    regs_restart               = '0;
    burst_timing_valid         = 1'b0;
    burst_timing_item          = '0;
    carrier_timing_abandon     = '0;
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

    if (lines_driven == 0 || expected.size() == 0) begin
      $display("TEST FAILED no stimulus or no expected items read from %s", directory);
    end else if (!all_received()) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (received_count[c][run_now[c]] != expected_count[c][run_now[c]]) begin
          $display("carrier %0d: received %0d of %0d", c, received_count[c][run_now[c]],
                   expected_count[c][run_now[c]]);
        end
        if (received_tokens[c][run_now[c]] != expected_tokens[c][run_now[c]].size()) begin
          $display("carrier %0d: received %0d of %0d burst tokens", c,
                   received_tokens[c][run_now[c]], expected_tokens[c][run_now[c]].size());
        end
        if (received_states[c][run_now[c]] != expected_states[c][run_now[c]].size()) begin
          $display("carrier %0d: saw %0d of %0d burst state changes", c,
                   received_states[c][run_now[c]], expected_states[c][run_now[c]].size());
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
    end else if (stalled_marks != stalled_events) begin
      $display("TEST FAILED %0d of %0d stalled events changed the marks of the held sample",
               stalled_marks, stalled_events);
    end else if (token_errors != 0 || state_errors != 0) begin
      $display("TEST FAILED %0d burst token and %0d burst state mismatches", token_errors,
               state_errors);
    end else begin
      $display("checked %0d items, %0d idle bits, %0d input stall cycles", checked, idle_checks,
               input_stalls);
      if (events_driven != 0) begin
        $display("burst: %0d tagged items, %0d tokens to svk_burst, %0d hand-offs and abandons",
                 tagged_checked, burst_checked, events_driven);
        $display(
            "burst: %0d steps with the output stalled, restarts in waiting, tail, payload: %0d %0d %0d",
            steps_stalled, restarts_in_state[0], restarts_in_state[1], restarts_in_state[2]);
        if (stalled_events != 0) begin
          $display("burst: %0d hand-offs and abandons beside a held sample", stalled_events);
        end
      end
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

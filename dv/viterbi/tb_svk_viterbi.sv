// ============================================================================
// tb_svk_viterbi.sv : Viterbi decoder unit testbench
// ============================================================================

module tb_svk_viterbi;
  import svk_pkg::*;

  parameter int unsigned NUM_CARRIERS = 16;
  parameter int unsigned SOFT_WIDTH = 4;

  localparam int unsigned MAX_GENERATIONS = 16;

  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                                   resolver_viterbi_valid;
  logic                                   resolver_viterbi_ready;
  svk_code_bit_item_t                     resolver_viterbi_item;
  logic                                   viterbi_framer_valid;
  logic                                   viterbi_framer_ready;
  svk_bit_item_t                          viterbi_framer_item;
  logic                [NUM_CARRIERS-1:0] viterbi_regs_idle;

  svk_viterbi #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_config           (regs_config),
      .regs_state            (regs_state),
      .regs_restart          (regs_restart),
      .resolver_viterbi_valid(resolver_viterbi_valid),
      .resolver_viterbi_ready(resolver_viterbi_ready),
      .resolver_viterbi_item (resolver_viterbi_item),
      .viterbi_framer_valid  (viterbi_framer_valid),
      .viterbi_framer_ready  (viterbi_framer_ready),
      .viterbi_framer_item   (viterbi_framer_item),
      .viterbi_regs_idle     (viterbi_regs_idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Expected bits per carrier and generation
  // ==========================================================================
  logic   [3:0] expected      [NUM_CARRIERS] [MAX_GENERATIONS] [$];
  int           generation    [NUM_CARRIERS];
  int           delivered     [NUM_CARRIERS] [MAX_GENERATIONS];
  int           errors;
  int           checked;
  longint       cycle;
  longint       max_cycles;
  int           ready_percent;
  int           valid_percent;
  int           seed;
  logic         stimulus_done;
  int           error_report;
  bit           count_only;
  int           bit_errors    [NUM_CARRIERS];
  longint       blocks;
  longint       block_steps_total;
  longint       wait_block;
  bit           flush_cut     [NUM_CARRIERS] [MAX_GENERATIONS];
  bit           any_burst;

  // Lines hold carrier, generation, bit and resolution change, and for a
  // burst carrier the burst_start and burst_last flags
  initial begin
    string path;
    string line;
    int    fd;
    int    c;
    int    g;
    int    b;
    int    t;
    int    first;
    int    last;

    if (!$value$plusargs("expected=%s", path)) $fatal(1, "no +expected");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      // continuous lines end early, and the padding reads as clear flags
      if ($sscanf({line, " 0 0"}, "%d %d %d %d %d %d", c, g, b, t, first, last) != 6) begin
        $fatal(1, "bad line %s", line);
      end
      expected[c][g].push_back({last[0], first[0], t[0], b[0]});
    end
    $fclose(fd);
  end

  // ==========================================================================
  // Stimulus, loaded whole and replayed by a clocked driver
  // ==========================================================================
  // kind 0 configures and starts a carrier (value 1 for burst mode), 1 is a
  // code bit, 2 restarts, 3 waits until the carrier's last full block is in
  // the array, 4 waits for the carrier's next block pick and restarts it in
  // the issue clock, 5 waits until the carrier's last block waits in the
  // buffer and restarts it
  int stimulus_kind[$];
  int stimulus_carrier[$];
  int stimulus_position[$];
  int stimulus_value[$];
  int stimulus_change[$];
  int stimulus_start[$];
  int stimulus_last[$];
  int stimulus_index;

  initial begin
    string path;
    string line;
    int    fd;
    int    kind;
    int    c;
    int    position;
    int    value;
    int    change;
    int    first;
    int    last;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("valid_percent=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // count_only measures bit errors against the encoder input instead of failing on them
    count_only = $test$plusargs("count_only");
    void'($urandom(seed));
    errors       = 0;
    checked      = 0;
    error_report = 0;
    any_burst = 1'b0;
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      generation[k] = 0;
      bit_errors[k] = 0;
      for (int m = 0; m < MAX_GENERATIONS; m++) begin
        delivered[k][m] = 0;
        flush_cut[k][m] = 1'b0;
      end
    end
    regs_config = '0;
    regs_state  = '0;
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      if ($sscanf({line, " 0 0"}, "%d %d %d %d %d %d %d", kind, c, position, value, change, first, last) != 7) begin
        $fatal(1, "bad line %s", line);
      end
      if (kind == 0) begin
        regs_config[c].code_rate  = svk_code_rate_e'(position);
        regs_config[c].burst_mode = value[0];
        if (value[0]) any_burst = 1'b1;
        regs_state[c].enable      = 1'b1;
      end else begin
        stimulus_kind.push_back(kind);
        stimulus_carrier.push_back(c);
        stimulus_position.push_back(position);
        stimulus_value.push_back(value);
        stimulus_change.push_back(change);
        stimulus_start.push_back(first);
        stimulus_last.push_back(last);
      end
    end
    $fclose(fd);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  assign stimulus_done = (stimulus_index >= stimulus_kind.size()) && !resolver_viterbi_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stimulus_index         <= 0;
      resolver_viterbi_valid <= 1'b0;
      regs_restart           <= '0;
    end else begin
      regs_restart <= '0;
      if (!resolver_viterbi_valid || resolver_viterbi_ready) begin
        resolver_viterbi_valid <= 1'b0;
        if (stimulus_index < stimulus_kind.size() && stimulus_kind[stimulus_index] == 5) begin
          // polled every clock, because the last block may leave the buffer soon
          int c;
          c = stimulus_carrier[stimulus_index];
          if (dut.u_input.end_pending[c]) begin
            stimulus_index      <= stimulus_index + 1;
            regs_restart[c]     <= 1'b1;
            regs_state[c].epoch <= regs_state[c].epoch + 1'b1;
            generation[c]       <= generation[c] + 1;
            flush_cut[c][generation[c]] <= 1'b1;
          end
        end else if (stimulus_index < stimulus_kind.size() && (($urandom % 100) < valid_percent)) begin
          int c;
          bit picked;
          c      = stimulus_carrier[stimulus_index];
          picked = dut.pick && int'(dut.pick_carrier) == c;
          if (stimulus_kind[stimulus_index] == 3) begin
            if (dut.acs_schedule_busy && int'(dut.acs_schedule_carrier) == c &&
                dut.u_input.level[c] == 0) begin
              stimulus_index <= stimulus_index + 1;
              wait_block     <= blocks;
            end
          end else if (stimulus_kind[stimulus_index] == 4) begin
            if (picked) begin
              stimulus_index <= stimulus_index + 1;
            end
          end else begin
            stimulus_index <= stimulus_index + 1;
          end
          if (stimulus_kind[stimulus_index] == 3 || (stimulus_kind[stimulus_index] == 4 && !picked)) begin
            // held until the block is in the array or picked
          end else if (stimulus_kind[stimulus_index] == 2 || stimulus_kind[stimulus_index] == 4) begin
            regs_restart[c]     <= 1'b1;
            regs_state[c].epoch <= regs_state[c].epoch + 1'b1;
            generation[c]       <= generation[c] + 1;
          end else begin
            resolver_viterbi_valid <= 1'b1;
            resolver_viterbi_item <= '0;
            resolver_viterbi_item.tag.carrier <= svk_carrier_t'(c);
            resolver_viterbi_item.tag.epoch <= regs_state[c].epoch;
            resolver_viterbi_item.value <= MAX_SOFT_WIDTH'(stimulus_value[stimulus_index]);
            resolver_viterbi_item.position <= PUNCTURE_POS_BITS'(stimulus_position[stimulus_index]);
            resolver_viterbi_item.resolution_change <= stimulus_change[stimulus_index][0];
            resolver_viterbi_item.burst_start <= stimulus_start[stimulus_index][0];
            resolver_viterbi_item.burst_last <= stimulus_last[stimulus_index][0];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sink with random back-pressure and scoreboard
  // ==========================================================================
  // Random back-pressure, and an optional long stall that fills the input buffers
  longint stall_start;
  longint stall_cycles;
  longint full_cycles;

  initial begin
    if (!$value$plusargs("stall_start=%d", stall_start)) stall_start = 0;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 0;
    full_cycles = 0;
  end

  always_ff @(posedge clk) begin
    if (cycle >= stall_start && cycle < stall_start + stall_cycles) begin
      viterbi_framer_ready <= 1'b0;
    end else begin
      viterbi_framer_ready <= (($urandom % 100) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && resolver_viterbi_valid && !resolver_viterbi_ready) full_cycles++;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && viterbi_framer_valid && viterbi_framer_ready) begin
      int c;
      int age;
      int g;
      logic [3:0] got;
      c   = int'(viterbi_framer_item.tag.carrier);
      age = int'(2'(regs_state[c].epoch - viterbi_framer_item.tag.epoch));
      g   = generation[c] - age;
      got = {viterbi_framer_item.burst_last, viterbi_framer_item.burst_start,
             viterbi_framer_item.resolution_change, viterbi_framer_item.data};
      if (count_only && c < NUM_CARRIERS && g == 0 && expected[c][g].size() == 0) begin
        // bits past the measured range
      end else if (c >= NUM_CARRIERS || g < 0 || expected[c][g].size() == 0) begin
        errors++;
        if (error_report < 10) $display("unexpected bit: carrier %0d generation %0d", c, g);
        error_report++;
      end else begin
        logic [3:0] want;
        want = expected[c][g].pop_front();
        if (count_only) begin
          bit_errors[c] += int'(want[0] != got[0]);
        end else if (want !== got) begin
          errors++;
          if (error_report < 10) begin
            $display("mismatch carrier %0d generation %0d bit %0d: got %b want %b", c, g,
                     delivered[c][g], got, want);
          end
          error_report++;
        end
        delivered[c][g]++;
        checked++;
      end
    end
  end

  initial cycle = 0;

  // ==========================================================================
  // Decoding rate over the busy span of the trellis array
  // ==========================================================================
  longint first_issue;
  longint last_done;
  int     min_rate_milli;

  initial begin
    first_issue = -1;
    last_done   = 0;
    blocks      = 0;
    block_steps_total = 0;
    if (!$value$plusargs("min_rate_milli=%d", min_rate_milli)) min_rate_milli = 0;
  end

  always @(posedge clk) begin
    if (rst_n && dut.schedule_issue) begin
      if (first_issue < 0) first_issue = cycle;
      blocks++;
      block_steps_total += longint'(dut.input_acs_last_step) + 1;
    end
    if (rst_n && dut.acs_schedule_done) last_done = cycle;
  end

  // Longest array block and traceback job, in clocks from issue or accept
  longint block_start;
  longint job_start;
  int     block_clocks;
  int     job_clocks;

  // Shortest issue-to-issue period, over all carriers and of one carrier
  longint last_issue;
  longint carrier_issue         [NUM_CARRIERS];
  int     period_clocks;
  int     job_period_clocks;
  int     carrier_period_clocks;
  bit     job_made;

  initial begin
    block_clocks          = 0;
    job_clocks            = 0;
    last_issue            = -1;
    period_clocks         = 1 << 30;
    job_period_clocks     = 1 << 30;
    job_made              = 1'b0;
    carrier_period_clocks = 1 << 30;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_issue[c] = -1;
  end

  always @(posedge clk) begin
    if (rst_n && dut.schedule_issue) begin
      int c;
      c = int'(dut.schedule_carrier);
      if (last_issue >= 0 && int'(cycle - last_issue) < period_clocks) begin
        period_clocks = int'(cycle - last_issue);
      end
      if (last_issue >= 0 && job_made && int'(cycle - last_issue) < job_period_clocks) begin
        job_period_clocks = int'(cycle - last_issue);
      end
      job_made = 1'b0;
      if (carrier_issue[c] >= 0 && int'(cycle - carrier_issue[c]) < carrier_period_clocks) begin
        carrier_period_clocks = int'(cycle - carrier_issue[c]);
      end
      last_issue       = cycle;
      carrier_issue[c] = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.block_traceback) job_made = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && dut.schedule_issue) block_start = cycle;
    if (rst_n && dut.acs_schedule_done && int'(cycle - block_start) + 1 > block_clocks) begin
      block_clocks = int'(cycle - block_start) + 1;
    end
    if (rst_n && dut.traceback_schedule_accept) job_start = cycle;
    if (rst_n && dut.u_traceback.trace_valid && dut.u_traceback.trace_last &&
        int'(cycle - job_start) + 1 > job_clocks) begin
      job_clocks = int'(cycle - job_start) + 1;
    end
  end

  // ==========================================================================
  // Block period and traceback length against the unit rate figures
  // ==========================================================================
  localparam int BLOCK_STEPS            = 128;
  localparam int PERIOD_CLOCKS          = 135;
  localparam int JOB_PERIOD_CLOCKS      = 136;
  localparam int TRACEBACK_CLOCKS       = 115;
  localparam int FIRST_TRACEBACK_CLOCKS = 131;
  localparam int ALONE_PERIOD_CLOCKS    = 250;
  localparam int FIRST_RELEASE_BITS     = 160;
  localparam int LATER_RELEASE_BITS     = 128;

  typedef struct {
    int     carrier;
    int     clocks;
    int     bits;
    int     restarts;
    bit     flush;
  } traceback_job_t;

  int             restart_count      [NUM_CARRIERS];
  int             carrier_blocks     [NUM_CARRIERS];
  int             level_at_issue     [NUM_CARRIERS];
  int             restarts_at_issue  [NUM_CARRIERS];
  longint         block_issue;
  int             block_carrier;
  int             block_index;
  int             block_steps;
  bit             block_flush;
  bit             block_others;
  bit             block_job;
  longint         block_job_made;
  bit             block_job_taken;
  traceback_job_t jobs_waiting       [$];
  traceback_job_t job_running;
  bit             job_active;
  longint         job_accept;
  bit             jobs_lost;
  int             period_checks;
  int             job_period_checks;
  int             held_periods;
  int             alone_checks;
  int             traceback_checks;
  int             first_traceback_checks;
  int             flush_traceback_checks;
  int             flush_period_checks;
  int             flush_restarts;
  int             min_flush_restarts;
  int             min_flush_checks;
  bit             flush_lengths      [1:BLOCK_STEPS];
  int             timing_report;
  int             min_timing_checks;
  int             min_alone_periods;
  int             min_held_checks;
  longint         output_held;
  longint         accept_cycle       [2];
  longint         accept_held        [2];
  int             accept_bits        [3];
  int             accept_clocks      [2];
  int             accepts_known;
  int             held_checks;
  int             held_at_bound;
  int             held_longest;

  initial begin
    block_carrier          = -1;
    job_active             = 1'b0;
    jobs_lost              = 1'b0;
    period_checks          = 0;
    job_period_checks      = 0;
    held_periods           = 0;
    alone_checks           = 0;
    traceback_checks       = 0;
    first_traceback_checks = 0;
    flush_traceback_checks = 0;
    flush_period_checks    = 0;
    flush_restarts         = 0;
    for (int n = 1; n <= BLOCK_STEPS; n++) flush_lengths[n] = 1'b0;
    if (!$value$plusargs("min_flush_restarts=%d", min_flush_restarts)) min_flush_restarts = 0;
    if (!$value$plusargs("min_flush_checks=%d", min_flush_checks)) min_flush_checks = 0;
    timing_report          = 0;
    output_held            = 0;
    accepts_known          = 0;
    accept_clocks          = '{FIRST_TRACEBACK_CLOCKS, FIRST_TRACEBACK_CLOCKS};
    held_checks            = 0;
    held_at_bound          = 0;
    held_longest           = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      restart_count[c]  = 0;
      carrier_blocks[c] = 0;
    end
    if (!$value$plusargs("min_timing_checks=%d", min_timing_checks)) min_timing_checks = 0;
    if (!$value$plusargs("min_alone_periods=%d", min_alone_periods)) min_alone_periods = 0;
    if (!$value$plusargs("min_held_checks=%d", min_held_checks)) min_held_checks = 0;
  end

  function automatic void timing_error(string message);
    errors++;
    if (timing_report < 10) $display("%s", message);
    timing_report++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Traceback end
      if (job_active && dut.u_traceback.trace_valid && dut.u_traceback.trace_last) begin
        int length;
        length     = int'(cycle - job_accept) + 1;
        job_active = 1'b0;
        if (job_running.clocks > 0 &&
            restart_count[job_running.carrier] == job_running.restarts) begin
          if (job_running.flush) flush_traceback_checks++;
          else if (job_running.clocks == FIRST_TRACEBACK_CLOCKS) first_traceback_checks++;
          else traceback_checks++;
          if (length != job_running.clocks) begin
            timing_error($sformatf("traceback of carrier %0d took %0d clocks at cycle %0d, want %0d",
                                   job_running.carrier, length, cycle, job_running.clocks));
          end
        end
      end

      // Job hand-over, with the clock, held output count and released bits of
      // the latest accepts
      if (dut.traceback_schedule_accept) begin
        if (block_job && cycle == block_job_made + 1) block_job_taken = 1'b1;
        accept_cycle[1] = accept_cycle[0];
        accept_held[1]  = accept_held[0];
        accept_cycle[0] = cycle;
        accept_held[0]  = output_held;
        accept_bits[2]  = accept_bits[1];
        accept_bits[1]  = accept_bits[0];
        accept_bits[0]  = FIRST_RELEASE_BITS;
        accept_clocks[1] = accept_clocks[0];
        accept_clocks[0] = FIRST_TRACEBACK_CLOCKS;
        if (jobs_waiting.size() != 0 && !jobs_lost) begin
          job_running = jobs_waiting.pop_front();
          job_active  = 1'b1;
          job_accept  = cycle;
          accept_bits[0] = job_running.bits;
          accept_clocks[0] = job_running.clocks;
          accepts_known++;
        end else begin
          accepts_known = 0;
        end
      end

      // Job made by the block in the array
      if (dut.block_traceback && block_carrier >= 0) begin
        traceback_job_t job;
        job.carrier  = block_carrier;
        job.clocks   = block_index == 1 ? FIRST_TRACEBACK_CLOCKS :
                       block_index > 1  ? TRACEBACK_CLOCKS : 0;
        job.bits     = block_index == 1 ? FIRST_RELEASE_BITS : LATER_RELEASE_BITS;
        job.flush    = block_flush;
        if (block_flush) begin
          // Every step not yet released: the whole burst up to two blocks,
          // then the 96 steps that the last traceback kept back
          job.bits   = block_steps + (block_index == 0 ? 0 : block_index == 1 ? BLOCK_STEPS : 96);
          job.clocks = (job.bits + 1) / 2 + 3;
        end
        job.restarts = restarts_at_issue[block_carrier];
        jobs_waiting.push_back(job);
        block_job      = 1'b1;
        block_job_made = cycle;
      end

      // Period of the previous block, judged at the next issue
      if (dut.schedule_issue) begin
        int  next;
        int  period;
        bit  settled;
        bit  job_due;
        bit  waiting;
        next = int'(dut.schedule_carrier);
        if (block_carrier >= 0) begin
          period  = int'(cycle - block_issue);
          settled = restart_count[block_carrier] == restarts_at_issue[block_carrier] &&
                    !regs_restart[block_carrier];
          job_due = block_index >= 1 || block_flush;
          if (settled && block_job != job_due) begin
            timing_error($sformatf(
                "block %0d of carrier %0d issued at cycle %0d made %0s traceback job, want %0s",
                block_index, block_carrier, block_issue, block_job ? "a" : "no",
                job_due ? "one" : "none"));
          end

          // The array had work if another carrier held a block, or if the same
          // carrier held a second one and owed no traceback. The level still
          // counts the issued block in its issue clock.
          waiting = !job_due && level_at_issue[block_carrier] >= 2 * BLOCK_STEPS;
          for (int c = 0; c < NUM_CARRIERS; c++) begin
            if (c != block_carrier && level_at_issue[c] >= BLOCK_STEPS &&
                restart_count[c] == restarts_at_issue[c] && !regs_restart[c]) begin
              waiting = 1'b1;
            end
          end

          // A flush block can end while another carrier's traceback still
          // runs, so its successor is judged by the requests at its end
          if (block_flush) waiting = block_others;

          // A job not accepted in the clock after it is made waits for the
          // drain of the release bank of the job two before it
          if (settled && waiting && (!job_due || block_job_taken)) begin
            int want;
            want = block_steps + (job_due ? JOB_PERIOD_CLOCKS : PERIOD_CLOCKS) - BLOCK_STEPS;
            if (block_flush) flush_period_checks++;
            else if (job_due) job_period_checks++;
            else period_checks++;
            if (period != want) begin
              timing_error($sformatf(
                  "block period %0d clocks at cycle %0d after block %0d of carrier %0d, want %0d",
                  period, cycle, block_index, block_carrier, want));
            end
          end else if (settled && waiting) begin
            int bits;
            int held;
            int bound;
            int want;
            held_periods++;

            // Bits of the bank that the job waits for, and clocks the output held
            bits  = accepts_known >= 3 ? accept_bits[2] : any_burst ? 2 * BLOCK_STEPS : FIRST_RELEASE_BITS;
            held  = int'(accept_held[0] - accept_held[1]);
            want  = block_steps + JOB_PERIOD_CLOCKS - BLOCK_STEPS;
            bound = bits + held > want ? bits + held : want;

            // A flush block can end before the job ahead of its own has
            // finished, so its job may also wait for the traceback engine
            if (accept_clocks[1] > bound) bound = accept_clocks[1];
            if (block_job && accept_cycle[0] == cycle - 1 && accept_cycle[1] < block_issue) begin
              held_checks++;
              if (period == bound) held_at_bound++;
              if (period > held_longest) held_longest = period;
              if (period > bound) begin
                timing_error($sformatf({"held block period %0d clocks at cycle %0d after block %0d of ",
                                        "carrier %0d, bound %0d (%0d bits, %0d held output clocks)"},
                                       period, cycle, block_index, block_carrier, bound, bits, held));
              end
            end else begin
              timing_error($sformatf({"held block %0d of carrier %0d issued at cycle %0d, next issue at ",
                                      "cycle %0d not in the clock after the accept of its job"},
                                     block_index, block_carrier, block_issue, cycle));
            end
          end

          // One carrier alone, waiting only for its own later traceback
          if (settled && next == block_carrier && block_index >= 2 && block_job_taken && !block_flush &&
              level_at_issue[block_carrier] >= 2 * BLOCK_STEPS) begin
            alone_checks++;
            if (period != ALONE_PERIOD_CLOCKS) begin
              timing_error($sformatf("period of carrier %0d alone %0d clocks at cycle %0d, want %0d",
                                     block_carrier, period, cycle, ALONE_PERIOD_CLOCKS));
            end
          end
        end

        block_issue     = cycle;
        block_carrier   = next;
        if (dut.input_acs_start) carrier_blocks[next] = 0;
        block_steps     = int'(dut.input_acs_last_step) + 1;
        block_flush     = dut.input_acs_flush;
        block_others    = 1'b0;
        if (block_flush) flush_lengths[block_steps] = 1'b1;
        block_index     = carrier_blocks[next];
        block_job       = 1'b0;
        block_job_taken = 1'b0;
        carrier_blocks[next]++;
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          level_at_issue[c]    = int'(dut.u_input.level[c]);
          restarts_at_issue[c] = restart_count[c];
        end
      end

      if (viterbi_framer_valid && !viterbi_framer_ready) output_held++;

      // Requests of other carriers at the end of a flush block
      if (dut.acs_schedule_done && block_carrier >= 0) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          if (c != block_carrier && dut.request[c]) block_others = 1'b1;
        end
      end

      // Restarts, after the issue so that one in the issue clock cancels the
      // block. A cancelled job that still waits may never be accepted, so the
      // order of later jobs is unknown from then on.
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c] && dut.u_input.end_pending[c]) flush_restarts++;
        if (regs_restart[c]) begin
          restart_count[c]++;
          carrier_blocks[c] = 0;
          foreach (jobs_waiting[j]) if (jobs_waiting[j].carrier == c) jobs_lost = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Input-buffer occupancy against a stated bound
  // ==========================================================================
  int level_bound;
  int level_max;
  int level_max_carrier;

  initial begin
    if (!$value$plusargs("level_bound=%d", level_bound)) level_bound = 0;
    level_max         = 0;
    level_max_carrier = 0;
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (rst_n && int'(dut.u_input.level[c]) > level_max) begin
        level_max         = int'(dut.u_input.level[c]);
        level_max_carrier = c;
      end
    end
  end

  // ==========================================================================
  // Restarts that land inside the block held by a wait
  // ==========================================================================
  int block_restarts;
  int min_block_restarts;

  initial begin
    wait_block     = -1;
    block_restarts = 0;
    if (!$value$plusargs("min_block_restarts=%d", min_block_restarts)) min_block_restarts = 0;
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (rst_n && regs_restart[c] && dut.acs_schedule_busy && int'(dut.acs_schedule_carrier) == c &&
          blocks == wait_block) begin
        block_restarts++;
      end
    end
  end

  // ==========================================================================
  // Restarts that land in the issue clock of their carrier's block
  // ==========================================================================
  int issue_restarts;
  int min_issue_restarts;

  initial begin
    issue_restarts = 0;
    if (!$value$plusargs("min_issue_restarts=%d", min_issue_restarts)) min_issue_restarts = 0;
  end

  always @(posedge clk) begin
    if (rst_n && dut.schedule_issue && regs_restart[dut.schedule_carrier]) issue_restarts++;
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    bit pending;
    wait (stimulus_done);
    forever begin
      @(posedge clk);
      pending = 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (expected[c][generation[c]].size() != 0) pending = 1'b1;
      end
      if (!pending || cycle > max_cycles) break;
    end
    repeat (2000) @(posedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int g = 0; g < generation[c]; g++) begin
        $display("carrier %0d generation %0d: %0d bits before its restart, %0d purged", c, g,
                 delivered[c][g], expected[c][g].size());
      end
      for (int g = 0; g < generation[c]; g++) begin
        if (flush_cut[c][g] && expected[c][g].size() == 0) begin
          errors++;
          $display("carrier %0d generation %0d: the last block of its burst released bits after the restart", c,
                   g);
        end
      end
      if (expected[c][generation[c]].size() != 0) begin
        errors++;
        $display("carrier %0d: %0d expected bits never delivered", c,
                 expected[c][generation[c]].size());
      end
      if (!viterbi_regs_idle[c]) begin
        errors++;
        $display("carrier %0d: idle low at the end", c);
      end
    end
    if (cycle > max_cycles) $display("watchdog at cycle %0d", cycle);
    if (count_only) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (delivered[c][0] != 0)
          $display("BER carrier %0d errors %0d bits %0d", c, bit_errors[c], delivered[c][0]);
      end
    end
    if (checked == 0) errors++;
    if (stall_cycles > 0) begin
      $display("input held off by a full buffer for %0d cycles", full_cycles);
      if (full_cycles == 0) begin
        errors++;
        $display("the stall never filled an input buffer");
      end
    end
    $display("longest block %0d clocks, longest traceback %0d clocks", block_clocks, job_clocks);
    $display(
        "shortest block period %0d clocks, %0d after a traceback job, of one carrier %0d clocks",
        period_clocks, job_period_clocks, carrier_period_clocks);
    $display("block periods checked: %0d at %0d clocks, %0d at %0d, %0d held by a waiting job",
             period_checks, PERIOD_CLOCKS, job_period_checks, JOB_PERIOD_CLOCKS, held_periods);
    $display("held block periods checked: %0d, %0d at their bound, longest %0d clocks", held_checks,
             held_at_bound, held_longest);
    $display("one-carrier periods checked: %0d at %0d clocks", alone_checks, ALONE_PERIOD_CLOCKS);
    $display("tracebacks checked: %0d at %0d clocks, %0d at %0d", traceback_checks,
             TRACEBACK_CLOCKS, first_traceback_checks, FIRST_TRACEBACK_CLOCKS);
    if (any_burst) begin
      int lengths;
      lengths = 0;
      for (int n = 1; n <= BLOCK_STEPS; n++) lengths += int'(flush_lengths[n]);
      $display("flush blocks of %0d lengths, %0d periods and %0d tracebacks checked, %0d restarts with one pending",
               lengths, flush_period_checks, flush_traceback_checks, flush_restarts);
      if (flush_traceback_checks < min_flush_checks) begin
        errors++;
        $display("fewer than %0d flush tracebacks checked", min_flush_checks);
      end
      if (flush_restarts < min_flush_restarts) begin
        errors++;
        $display("fewer than %0d restarts with a flush pending", min_flush_restarts);
      end
    end
    if (jobs_lost) $display("tracebacks unchecked after a restart of a carrier with a waiting job");
    if (timing_report > 0) $display("%0d block timing errors", timing_report);
    if (period_checks < min_timing_checks || job_period_checks < min_timing_checks ||
        traceback_checks < min_timing_checks || first_traceback_checks < min_timing_checks) begin
      errors++;
      $display("fewer than %0d checks of a block period or traceback length", min_timing_checks);
    end
    if (held_checks < min_held_checks) begin
      errors++;
      $display("fewer than %0d checks of a held block period", min_held_checks);
    end
    if (alone_checks < min_alone_periods) begin
      errors++;
      $display("fewer than %0d checks of the one-carrier period", min_alone_periods);
    end
    if (min_rate_milli > 0) begin
      longint rate_milli;
      rate_milli = (block_steps_total * 1000) / (last_done - first_issue + 1);
      $display("decoding rate %0d.%03d steps per clock over %0d blocks", rate_milli / 1000,
               rate_milli % 1000, blocks);
      if (rate_milli < min_rate_milli) begin
        errors++;
        $display("decoding rate below %0d.%03d", min_rate_milli / 1000, min_rate_milli % 1000);
      end
    end
    if (level_bound > 0) begin
      $display("input buffer peak %0d steps on carrier %0d, bound %0d, held off %0d cycles",
               level_max, level_max_carrier, level_bound, full_cycles);
      if (level_max > level_bound || full_cycles != 0) begin
        errors++;
        $display("input buffer past its bound or full");
      end
    end
    if (min_block_restarts > 0) begin
      $display("%0d restarts inside one block of their carrier", block_restarts);
      if (block_restarts < min_block_restarts) begin
        errors++;
        $display("fewer than %0d restarts landed inside the block", min_block_restarts);
      end
    end
    if (min_issue_restarts > 0) begin
      $display("%0d restarts in the issue clock of their carrier's block", issue_restarts);
      if (issue_restarts < min_issue_restarts) begin
        errors++;
        $display("fewer than %0d restarts landed in an issue clock", min_issue_restarts);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED %0d bits checked in %0d cycles", checked, cycle);
    end else begin
      $display("TEST FAILED %0d errors, %0d bits checked", errors, checked);
      $fatal(1);
    end
    $finish;
  end

endmodule

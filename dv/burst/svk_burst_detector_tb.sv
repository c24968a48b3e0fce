// ============================================================================
// svk_burst_detector_tb.sv : svk_burst detections against the Python model
// ============================================================================

module svk_burst_detector_tb;
  import svk_pkg::*;
  import svk_burst_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned DRAIN = 2_000;
  localparam int unsigned WATCHDOG = 20_000_000;
  localparam int unsigned MAX_DETECTIONS = 4_096;

  logic                                       clk;
  logic                                       rst_n;
  svk_carrier_config_t     [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t      [NUM_CARRIERS-1:0] regs_state;
  logic                    [NUM_CARRIERS-1:0] regs_restart;
  logic                                       timing_burst_valid;
  svk_burst_interp_item_t                     timing_burst_item;
  logic                    [NUM_CARRIERS-1:0] timing_burst_rearm;
  logic                                       burst_timing_valid;
  svk_burst_handoff_item_t                    burst_timing_item;
  logic                                       burst_regs_status_valid;
  svk_burst_status_t                          burst_regs_status;
  logic                    [NUM_CARRIERS-1:0] burst_regs_idle;

  svk_burst #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (regs_config),
      .regs_state             (regs_state),
      .regs_restart           (regs_restart),
      .timing_burst_valid     (timing_burst_valid),
      .timing_burst_item      (timing_burst_item),
      .timing_burst_rearm     (timing_burst_rearm),
      .burst_timing_valid     (burst_timing_valid),
      .burst_timing_item      (burst_timing_item),
      .burst_regs_status_valid(burst_regs_status_valid),
      .burst_regs_status      (burst_regs_status),
      .burst_regs_idle        (burst_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Expected detections and centre windows
  // ==========================================================================
  svk_burst_detection_t expected           [           $];
  svk_burst_window_t    expected_window    [           $];
  int                   next_expected      [NUM_CARRIERS] [$];
  int                   last_issued        [NUM_CARRIERS];
  string                directory;
  int                   errors;
  int                   detections_checked;
  int                   windows_checked;
  int                   items_sent;
  int                   rearms_sent;
  int                   handoffs;
  int                   queue_wait_max;
  int                   arrival_clock      [NUM_CARRIERS];
  int                   clock_now;
  int                   detections_made;
  int                   detection_bound;
  bit                   check_statistics;
  int                   statistics_checked;

  typedef struct {
    int              carrier;
    bit              on_time;
    int              count;
    svk_burst_corr_t correlation;
    longint          peak;
    longint          pair_power;
  } statistic_t;

  statistic_t expected_statistic[           $];

  // Rearm of each carrier a fixed delay after each of its detections, from the
  // clock in which the look-ahead item was driven
  bit         rearm_closed;
  int         rearm_delay;
  int         rearm_due         [NUM_CARRIERS];
  int         drive_clock;

  task automatic load_files();
    int     file;
    int     carrier;
    int     threshold;
    int     rate_high;
    int     rate_low;
    int     modulation;
    int     values     [13];
    longint power;
    longint pair_power;
    file = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    regs_config = '0;
    regs_state  = '0;
    while ($fscanf(
        file, "%d %d %d %d %d", carrier, threshold, rate_high, rate_low, modulation
    ) == 5) begin
      regs_config[carrier].burst_mode      = 1'b1;
      regs_config[carrier].modulation      = (modulation == 0) ? MOD_BPSK : MOD_QPSK;
      regs_config[carrier].burst_threshold = 16'(threshold);
      regs_config[carrier].burst_rate      = {23'(rate_high), 24'(rate_low)};
      regs_state[carrier].enable           = 1'b1;
      regs_state[carrier].epoch            = 2'd1;
    end
    $fclose(file);

    file = $fopen({directory, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open expected");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d",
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
        power,
        pair_power
    ) == 13) begin
      svk_burst_detection_t detection;
      detection.tag.carrier = svk_carrier_t'(values[0]);
      detection.tag.epoch   = svk_epoch_t'(values[1]);
      detection.on_time     = values[2] != 0;
      detection.count       = BURST_COUNT_BITS'(values[3]);
      detection.newest_slot = SLOT_BITS'(values[4]);
      detection.prior.i     = CORR_WIDTH'(values[5]);
      detection.prior.q     = CORR_WIDTH'(values[6]);
      detection.centre.i    = CORR_WIDTH'(values[7]);
      detection.centre.q    = CORR_WIDTH'(values[8]);
      detection.after.i     = CORR_WIDTH'(values[9]);
      detection.after.q     = CORR_WIDTH'(values[10]);
      detection.power       = PEAK_POWER_WIDTH'(power);
      detection.pair_power  = PAIR_POWER_WIDTH'(pair_power);
      next_expected[values[0]].push_back(expected.size());
      expected.push_back(detection);
    end
    $fclose(file);

    file = $fopen({directory, "/windows.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open windows");
    for (int detection = 0; detection < expected.size(); detection++) begin
      svk_burst_window_t window;
      for (int k = 0; k < WINDOW_VALUES; k++) begin
        int value_i;
        int value_q;
        if ($fscanf(file, "%d %d", value_i, value_q) != 2) $fatal(1, "TEST FAILED short windows");
        window[k].i = VALUE_WIDTH'(value_i);
        window[k].q = VALUE_WIDTH'(value_q);
      end
      expected_window.push_back(window);
    end
    $fclose(file);
    if (expected.size() > MAX_DETECTIONS) $fatal(1, "TEST FAILED too many detections");

    file = $fopen({directory, "/bound.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open bound");
    if ($fscanf(file, "%d", detection_bound) != 1) $fatal(1, "TEST FAILED no bound");
    $fclose(file);

    if (check_statistics) begin
      file = $fopen({directory, "/statistics.txt"}, "r");
      if (file == 0) $fatal(1, "TEST FAILED cannot open statistics");
      while ($fscanf(
          file,
          "%d %d %d %d %d %d %d",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          power,
          pair_power
      ) == 7) begin
        statistic_t statistic;
        statistic.carrier       = values[0];
        statistic.on_time       = values[1] != 0;
        statistic.count         = values[2];
        statistic.correlation.i = CORR_WIDTH'(values[3]);
        statistic.correlation.q = CORR_WIDTH'(values[4]);
        statistic.peak          = power;
        statistic.pair_power    = pair_power;
        expected_statistic.push_back(statistic);
      end
      $fclose(file);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // One line an event: clock, kind (0 item, 1 rearm, 2 restart, 3 item of the
  // previous epoch), carrier and four values. The clocks are in order.
  task automatic drive();
    int file;
    int values  [7];
    int pending;
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    pending = $fscanf(
        file,
        "%d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6]
    );
    for (int clock = 0; pending == 7; clock++) begin
      @(negedge clk);
      drive_clock        = clock;
      timing_burst_valid = 1'b0;
      timing_burst_rearm = '0;
      regs_restart       = '0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (rearm_due[carrier] == clock) begin
          timing_burst_rearm[carrier] = 1'b1;
          rearms_sent++;
        end
      end
      while (pending == 7 && values[0] == clock) begin
        int carrier;
        carrier = values[2];
        unique case (values[1])
          0, 3: begin
            if (timing_burst_valid) $fatal(1, "TEST FAILED two items in clock %0d", clock);
            timing_burst_valid            = 1'b1;
            timing_burst_item.tag.carrier = svk_carrier_t'(carrier);
            timing_burst_item.tag.epoch   = regs_state[carrier].epoch - ((values[1] == 3) ? 1 : 0);
            timing_burst_item.on_time     = values[3] != 0;
            timing_burst_item.count       = BURST_COUNT_BITS'(values[4]);
            timing_burst_item.value.i     = 16'(values[5]);
            timing_burst_item.value.q     = 16'(values[6]);
            items_sent++;
          end
          1: begin
            timing_burst_rearm[carrier] = 1'b1;
            rearms_sent++;
          end
          2: begin
            regs_restart[carrier]     = 1'b1;
            regs_state[carrier].epoch = regs_state[carrier].epoch + 1'b1;
          end
          default: $fatal(1, "TEST FAILED unknown event %0d", values[1]);
        endcase
        pending = $fscanf(
            file,
            "%d %d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6]
        );
      end
    end
    @(negedge clk);
    timing_burst_valid = 1'b0;
    timing_burst_rearm = '0;
    regs_restart       = '0;
    $fclose(file);
  endtask

  // ==========================================================================
  // Detection check at the estimator input
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      clock_now <= clock_now + 1;
    end
  end

  // ==========================================================================
  // Statistic of every item that reaches B7 of an armed carrier
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && check_statistics && u_dut.u_correlator.active_b7) begin
      statistic_t got;
      got.carrier     = int'(u_dut.u_correlator.item[7].tag.carrier);
      got.on_time     = u_dut.u_correlator.item[7].on_time;
      got.count       = int'(u_dut.u_correlator.item[7].count);
      got.correlation = u_dut.u_correlator.correlation_b7;
      got.peak        = longint'(u_dut.u_correlator.peak_b7);
      got.pair_power  = longint'(u_dut.u_correlator.pair_power_b7);
      if (expected_statistic.size() == 0) begin
        errors++;
        if (errors < 20) $display("statistic of carrier %0d not expected: %p", got.carrier, got);
      end else begin
        statistic_t want;
        want = expected_statistic.pop_front();
        statistics_checked++;
        if (got != want) begin
          errors++;
          if (errors < 20) begin
            $display("statistic %0d differs at clock %0d", statistics_checked - 1, clock_now);
            $display("  got      %p", got);
            $display("  expected %p", want);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rearm_closed && u_dut.u_correlator.detect_b7) begin
      rearm_due[u_dut.u_correlator.item[7].tag.carrier] = drive_clock - 7 + rearm_delay;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.correlator_queue_valid) begin
      arrival_clock[u_dut.correlator_queue_detection.tag.carrier] = clock_now;
      detections_made++;
    end
    if (rst_n && u_dut.detection_valid) begin
      int carrier;
      carrier = int'(u_dut.detection.tag.carrier);
      if (clock_now - arrival_clock[carrier] > queue_wait_max) begin
        queue_wait_max = clock_now - arrival_clock[carrier];
      end
      if (next_expected[carrier].size() == 0) begin
        errors++;
        $display("unexpected detection of carrier %0d: %p", carrier, u_dut.detection);
      end else begin
        int index;
        index = next_expected[carrier].pop_front();
        last_issued[carrier] = index;
        detections_checked++;
        if (u_dut.detection !== expected[index]) begin
          errors++;
          $display("detection %0d of carrier %0d differs", index, carrier);
          $display("  got      %p", u_dut.detection);
          $display("  expected %p", expected[index]);
        end
      end
    end
  end

  // The centre window as the estimator reads it, rotated by the newest slot
  logic                      window_read_q;
  svk_burst_window_address_t window_address_q;

  always @(posedge clk) begin
    window_read_q    <= rst_n && u_dut.window_read_enable;
    window_address_q <= u_dut.window_read_address;
    if (window_read_q) begin
      int carrier;
      int index;
      carrier = int'(window_address_q.carrier);
      index   = last_issued[carrier];
      if (index < 0) begin
        errors++;
        $display("window read of carrier %0d without a detection", carrier);
      end else if (window_address_q.on_time == expected[index].on_time) begin
        windows_checked++;
        for (int k = 0; k < WINDOW_VALUES; k++) begin
          int slot;
          slot = (int'(expected[index].newest_slot) + 1 + k) % WINDOW_VALUES;
          if (u_dut.window_read_data[slot] !== expected_window[index][k]) begin
            errors++;
            $display("window of detection %0d: x(%0d) in slot %0d is %p, expected %p", index, k,
                     slot, u_dut.window_read_data[slot], expected_window[index][k]);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && burst_timing_valid) begin
      handoffs++;
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    rst_n              = 1'b0;
    regs_restart       = '0;
    timing_burst_valid = 1'b0;
    timing_burst_item  = '0;
    timing_burst_rearm = '0;
    clock_now          = 0;
    queue_wait_max     = 0;
    detections_made    = 0;
    statistics_checked = 0;
    check_statistics   = $test$plusargs("statistics");
    rearm_closed       = $value$plusargs("rearm=%d", rearm_delay);
    drive_clock        = -1;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      last_issued[carrier]   = -1;
      arrival_clock[carrier] = 0;
      rearm_due[carrier]     = -1;
    end
    if (!$value$plusargs("dir=%s", directory)) $fatal(1, "TEST FAILED no +dir");
    load_files();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();
    repeat (DRAIN) @(negedge clk);

    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (next_expected[carrier].size() != 0) begin
        errors++;
        $display("carrier %0d: %0d expected detections not seen", carrier,
                 next_expected[carrier].size());
      end
    end
    if (windows_checked < expected.size()) begin
      errors++;
      $display("%0d of %0d centre windows read", windows_checked, expected.size());
    end
    if (check_statistics && (expected_statistic.size() != 0)) begin
      errors++;
      $display("%0d expected statistics not seen", expected_statistic.size());
    end
    if (detections_made > detection_bound) begin
      errors++;
      $display("%0d detections, more than the bound of %0d", detections_made, detection_bound);
    end
    if (burst_regs_idle !== '1) begin
      errors++;
      $display("idle %b at the end", burst_regs_idle);
    end

    $display("- items %0d, detections %0d of %0d, windows %0d, hand-off items %0d", items_sent,
             detections_checked, expected.size(), windows_checked, handoffs);
    $display("- longest wait from the correlator to the estimator %0d clocks", queue_wait_max);
    $display("- detections %0d, bound %0d, statistics %0d, rearms %0d", detections_made,
             detection_bound, statistics_checked, rearms_sent);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule

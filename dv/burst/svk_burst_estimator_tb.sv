// ============================================================================
// svk_burst_estimator_tb.sv : burst estimator against the fixed-point model
// ============================================================================

module svk_burst_estimator_tb;

  import svk_pkg::*;
  import svk_burst_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned STIMULUS_WORDS = 80;
  localparam int unsigned EXPECTED_WORDS = 8;
  localparam int unsigned MAX_VECTORS = 2048;
  localparam int unsigned LATENCY = 57;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // ==========================================================================
  // Clock, reset and files
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic        [63:0] stimulus   [STIMULUS_WORDS*MAX_VECTORS];
  logic        [63:0] expected   [EXPECTED_WORDS*MAX_VECTORS];
  logic        [63:0] config_word[            2*NUM_CARRIERS];
  logic        [63:0] count_word [                         1];
  string              dir;
  int unsigned        vectors;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("TEST FAILED no +dir");
      $finish;
    end
    $readmemh({dir, "/stimulus.hex"}, stimulus);
    $readmemh({dir, "/expected.hex"}, expected);
    $readmemh({dir, "/config.hex"}, config_word);
    $readmemh({dir, "/count.hex"}, count_word);
    vectors = int'(count_word[0]);
    if (vectors == 0 || vectors > MAX_VECTORS) begin
      $display("TEST FAILED vector count %0d", vectors);
      $finish;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  svk_carrier_config_t       [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t        [NUM_CARRIERS-1:0] regs_state;
  logic                                         detection_valid;
  svk_burst_detection_t                         detection;
  logic                                         window_read_enable;
  svk_burst_window_address_t                    window_read_address;
  svk_burst_window_t                            window_read_data;
  logic                                         burst_timing_valid;
  svk_burst_handoff_item_t                      burst_timing_item;
  logic                                         burst_regs_status_valid;
  svk_burst_status_t                            burst_regs_status;
  logic                      [NUM_CARRIERS-1:0] estimator_busy;

  svk_burst_estimator #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (regs_config),
      .regs_state             (regs_state),
      .detection_valid        (detection_valid),
      .detection              (detection),
      .window_read_enable     (window_read_enable),
      .window_read_address    (window_read_address),
      .window_read_data       (window_read_data),
      .burst_timing_valid     (burst_timing_valid),
      .burst_timing_item      (burst_timing_item),
      .burst_regs_status_valid(burst_regs_status_valid),
      .burst_regs_status      (burst_regs_status),
      .estimator_busy         (estimator_busy)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef struct {
    int unsigned number;
    int unsigned issued;
    svk_tag_t    tag;
  } flight_t;

  svk_burst_window_t window_ram  [2*NUM_CARRIERS];
  flight_t           handed      [             $];
  flight_t           reads       [             $];
  int unsigned       leave_cycle [  NUM_CARRIERS] [$];
  int unsigned       bump_carrier[             $];
  int unsigned       bump_cycle  [             $];
  svk_epoch_t        epoch_now   [  NUM_CARRIERS];
  int unsigned       cycle;
  int unsigned       next_issue;
  int unsigned       issued;
  int unsigned       compared;
  int unsigned       dropped;
  int unsigned       errors;
  int unsigned       last_issue;

  function automatic logic [63:0] word(input int unsigned number, input int unsigned index);
    return stimulus[number*STIMULUS_WORDS+index];
  endfunction

  function automatic logic [63:0] result(input int unsigned number, input int unsigned index);
    return expected[number*EXPECTED_WORDS+index];
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("- cycle %0d: %s", cycle, message);
    end
  endtask

  // ==========================================================================
  // Stimulus, X word RAM and restarts
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      detection_valid <= 1'b0;

      for (int b = 0; b < bump_cycle.size(); b++) begin
        if (bump_cycle[b] == cycle + 1) begin
          epoch_now[bump_carrier[b]] = epoch_now[bump_carrier[b]] + 1'b1;
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        regs_state[c].epoch <= epoch_now[c];
      end

      if (window_read_enable) begin
        window_read_data <= window_ram[window_read_address];
        if (reads.size() == 0) begin
          fail("X read without a detection");
        end else begin
          if (reads[0].issued + 1 != cycle) begin
            fail($sformatf("X read of detection %0d in cycle %0d", reads[0].number, cycle));
          end
          if (window_read_address != {reads[0].tag.carrier, word(
                  reads[0].number, 2
              ) == 64'd1}) begin
            fail($sformatf("X read address of detection %0d", reads[0].number));
          end
          void'(reads.pop_front());
        end
      end

      if (issued < vectors && cycle + 1 == next_issue) begin
        flight_t           flight;
        svk_burst_window_t slots;
        int unsigned       carrier;
        carrier = int'(word(issued, 1));
        for (int k = 0; k < 64; k++) begin
          slots[k].i = word(issued, 16 + k) [23:12];
          slots[k].q = word(issued, 16 + k) [11:0];
        end
        detection_valid       <= 1'b1;
        detection.tag.carrier <= svk_carrier_t'(carrier);
        detection.tag.epoch   <= epoch_now[carrier];
        detection.on_time     <= word(issued, 2) [0];
        detection.count       <= word(issued, 3) [7:0];
        detection.newest_slot <= word(issued, 4) [5:0];
        detection.prior.i     <= word(issued, 5) [18:0];
        detection.prior.q     <= word(issued, 6) [18:0];
        detection.centre.i    <= word(issued, 7) [18:0];
        detection.centre.q    <= word(issued, 8) [18:0];
        detection.after.i     <= word(issued, 9) [18:0];
        detection.after.q     <= word(issued, 10) [18:0];
        detection.power       <= word(issued, 11) [38:0];
        detection.pair_power  <= word(issued, 12) [31:0];
        window_ram[{carrier[3:0], word(issued, 2) [0]}] = slots;
        flight.number                                   = issued;
        flight.issued                                   = cycle + 1;
        flight.tag.carrier                              = svk_carrier_t'(carrier);
        flight.tag.epoch                                = epoch_now[carrier];
        reads.push_back(flight);
        leave_cycle[carrier].push_back(cycle + 1 + LATENCY);
        if (word(issued, 14) == 64'd1) begin
          handed.push_back(flight);
        end else begin
          dropped++;
        end
        if (word(issued, 13) != 64'd0) begin
          bump_carrier.push_back(carrier);
          bump_cycle.push_back(cycle + 1 + int'(word(issued, 13)));
        end
        last_issue = cycle + 1;
        issued++;
        if (issued < vectors) begin
          next_issue <= cycle + 1 + int'(word(issued, 0));
        end
      end
    end
  end

  // ==========================================================================
  // Hand-off, status and busy checks
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        while (leave_cycle[c].size() > 0 && leave_cycle[c][0] < cycle) begin
          void'(leave_cycle[c].pop_front());
        end
        if (estimator_busy[c] != (leave_cycle[c].size() > 0 && leave_cycle[c][0] >= cycle
                                  && leave_cycle[c][0] <= cycle + LATENCY - 1)) begin
          fail($sformatf("busy flag of carrier %0d is %0b", c, estimator_busy[c]));
        end
      end

      if (burst_regs_status_valid != burst_timing_valid) begin
        fail("status valid differs from hand-off valid");
      end
      if (burst_timing_valid) begin
        if (handed.size() == 0) begin
          fail("hand-off item without a detection");
        end else begin
          flight_t     flight;
          int unsigned n;
          flight = handed.pop_front();
          n = flight.number;
          compared++;
          if (cycle - flight.issued != LATENCY) begin
            fail($sformatf("detection %0d left after %0d clocks", n, cycle - flight.issued));
          end
          if (burst_timing_item.tag != flight.tag) begin
            fail($sformatf("detection %0d tag %h, expected %h", n, burst_timing_item.tag, flight.tag
                 ));
          end
          if (burst_timing_item.tau0 != result(n, 0) [23:0]) begin
            fail($sformatf(
                 "detection %0d tau0 %h, expected %h", n, burst_timing_item.tau0, result(n, 0)));
          end
          if (burst_timing_item.preload.frequency != result(n, 1) [31:0]) begin
            fail($sformatf(
                 "detection %0d F %h, expected %h",
                 n,
                 burst_timing_item.preload.frequency,
                 result(
                     n, 1
                 )
                 ));
          end
          if (burst_timing_item.preload.phase != result(n, 2) [31:0]) begin
            fail($sformatf(
                 "detection %0d P63 %h, expected %h",
                 n,
                 burst_timing_item.preload.phase,
                 result(
                     n, 2
                 )
                 ));
          end
          if (burst_timing_item.preload.gain != result(n, 3) [23:0]) begin
            fail($sformatf(
                 "detection %0d G %h, expected %h", n, burst_timing_item.preload.gain, result(n, 3)
                 ));
          end
          if (burst_timing_item.preload.noise != result(n, 4) [15:0]) begin
            fail($sformatf(
                 "detection %0d N_pre %h, expected %h",
                 n,
                 burst_timing_item.preload.noise,
                 result(
                     n, 4
                 )
                 ));
          end
          if (burst_regs_status.carrier != flight.tag.carrier) begin
            fail($sformatf("detection %0d status carrier %0d", n, burst_regs_status.carrier));
          end
          if (burst_regs_status.metric != result(n, 5) [15:0]) begin
            fail($sformatf(
                 "detection %0d metric %h, expected %h", n, burst_regs_status.metric, result(n, 5)
                 ));
          end
          if (burst_regs_status.frequency != result(n, 1) [31:0]) begin
            fail($sformatf("detection %0d status frequency %h", n, burst_regs_status.frequency));
          end
          if (burst_regs_status.offset != result(n, 6) [16:0]) begin
            fail($sformatf(
                 "detection %0d offset %h, expected %h", n, burst_regs_status.offset, result(n, 6)
                 ));
          end
          if (burst_regs_status.on_time != result(n, 7) [0]) begin
            fail($sformatf("detection %0d on_time %0b", n, burst_regs_status.on_time));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    detection_valid = 1'b0;
    detection       = '0;
    regs_state      = '0;
    regs_config     = '0;
    cycle           = 0;
    issued          = 0;
    compared        = 0;
    dropped         = 0;
    errors          = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      epoch_now[c] = '0;
    end
    #0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      regs_config[c].modulation    = svk_modulation_e'(config_word[2*c][1:0]);
      regs_config[c].agc_reference = config_word[2*c+1][15:0];
      regs_state[c].enable         = 1'b1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    next_issue = int'(word(0, 0)) + 1;
    while ((issued < vectors || cycle < last_issue + LATENCY + 8) && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
    end
    if (cycle >= WATCHDOG_CYCLES) begin
      fail("cycle watchdog");
    end
    if (handed.size() != 0) begin
      fail($sformatf("%0d hand-off items never came", handed.size()));
    end
    if (estimator_busy != '0) begin
      fail("busy flags left set");
    end
    $display("detections %0d, items compared %0d, dropped as stale %0d, latency %0d clocks",
             issued, compared, dropped, LATENCY);
    if (errors == 0 && compared > 0 && compared + dropped == vectors) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule

// ============================================================================
// tb_svk_filter_engine.sv : file-driven testbench of the filter engine
// ============================================================================

module tb_svk_filter_engine
  import svk_pkg::*;
#(
    parameter int NUM_CARRIERS = 16
);

  localparam int LISTS = 4;
  localparam int DRAIN_QUIET = 2000;
  localparam int WATCHDOG_EXTRA = 40000;
  localparam int NORM_LATENCY_LIMIT = 13 + 1024;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                [NUM_CARRIERS-1:0] tuner_engine_valid;
  svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample;
  logic                                   regs_engine_coef_valid;
  svk_coef_address_t                      regs_engine_coef_address;
  logic                [  COEF_WIDTH-1:0] regs_engine_coef_data;
  logic                                   regs_engine_norm_valid;
  svk_carrier_t                           regs_engine_norm_carrier;
  logic                                   engine_regs_norm_valid;
  svk_carrier_t                           engine_regs_norm_carrier;
  logic                                   engine_regs_norm_error;
  logic                [NUM_CARRIERS-1:0] engine_regs_overrun;
  logic                                   engine_timing_valid;
  logic                                   engine_timing_ready;
  svk_mf_item_t                           engine_timing_item;
  logic                [NUM_CARRIERS-1:0] engine_regs_idle;

  svk_filter_engine #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_config             (regs_config),
      .regs_state              (regs_state),
      .regs_restart            (regs_restart),
      .tuner_engine_valid      (tuner_engine_valid),
      .tuner_engine_sample     (tuner_engine_sample),
      .regs_engine_coef_valid  (regs_engine_coef_valid),
      .regs_engine_coef_address(regs_engine_coef_address),
      .regs_engine_coef_data   (regs_engine_coef_data),
      .regs_engine_norm_valid  (regs_engine_norm_valid),
      .regs_engine_norm_carrier(regs_engine_norm_carrier),
      .engine_regs_norm_valid  (engine_regs_norm_valid),
      .engine_regs_norm_carrier(engine_regs_norm_carrier),
      .engine_regs_norm_error  (engine_regs_norm_error),
      .engine_regs_overrun     (engine_regs_overrun),
      .engine_timing_valid     (engine_timing_valid),
      .engine_timing_ready     (engine_timing_ready),
      .engine_timing_item      (engine_timing_item),
      .engine_regs_idle        (engine_regs_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Scenario
  // ==========================================================================
  string dir;
  int    cycles;
  int    stall;
  int    seed;
  int    bypass;
  int    prefilter_forwards;
  int    cold_forwards;
  int    prefilter_cold_forwards;
  int    hold_from;
  int    hold_to;
  int    matched_forwards;
  int    cycle;
  bit    failed;
  bit    overflow_carrier[NUM_CARRIERS];

  typedef struct {
    int    cycle;
    string kind;
    int    args[5];
  } event_t;

  event_t events[$];

  int ratio[NUM_CARRIERS];
  int phase[NUM_CARRIERS];
  int halfbands[NUM_CARRIERS];
  int epoch[NUM_CARRIERS];
  int starts[NUM_CARRIERS];
  int active_list[NUM_CARRIERS];
  int list_of_epoch[NUM_CARRIERS][4];
  bit enabled[NUM_CARRIERS];

  int in_i[NUM_CARRIERS*LISTS][$];
  int in_q[NUM_CARRIERS*LISTS][$];
  int exp_i[NUM_CARRIERS*LISTS][$];
  int exp_q[NUM_CARRIERS*LISTS][$];
  int delivered[NUM_CARRIERS*LISTS];
  int received[NUM_CARRIERS*LISTS];
  int list_halfbands[NUM_CARRIERS*LISTS];
  int overruns[NUM_CARRIERS];

  int norm_carrier[$];
  int norm_error[$];
  int norm_cycle[$];
  int norm_deadline[$];
  int norm_latency_max;
  int norm_latency_min;
  int idle_low_start[NUM_CARRIERS];
  int idle_low_max;
  int outputs_total;
  int last_output_cycle;
  int stall_burst;
  int reset_left;

  task automatic fail(input string reason);
    if (!failed) begin
      $display("TEST FAILED %s: %s (cycle %0d)", dir, reason, cycle);
    end
    failed = 1'b1;
  endtask

  task automatic read_list(input string path, output int values_i[$], output int values_q[$]);
    int handle;
    int first;
    int second;
    values_i = {};
    values_q = {};
    handle   = $fopen(path, "r");
    if (handle == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fscanf(
        handle, "%d %d", first, second
    ) == 2) begin
      values_i.push_back(first);
      values_q.push_back(second);
    end
    $fclose(handle);
  endtask

  task automatic read_events();
    int    handle;
    string line;
    string kind;
    int    when;
    int    value;
    event_t item;
    handle = $fopen({dir, "/events.txt"}, "r");
    if (handle == 0) begin
      fail("cannot open events.txt");
      return;
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      if ($sscanf(line, "cycles %d", value) == 1) begin
        cycles = value;
      end else if ($sscanf(line, "stall %d", value) == 1) begin
        stall = value;
      end else if ($sscanf(line, "seed %d", value) == 1) begin
        seed = value;
      end else if ($sscanf(line, "bypass %d", value) == 1) begin
        bypass = value;
      end else if ($sscanf(line, "hold %d %d", hold_from, hold_to) == 2) begin
        // ready held low over a window of cycles
      end else if ($sscanf(line, "overflow %d", value) == 1) begin
        overflow_carrier[value] = 1'b1;
      end else if ($sscanf(line, "%d %s", when, kind) == 2) begin
        item.cycle = when;
        item.kind  = kind;
        item.args  = '{default: 0};
        void'($sscanf(
            line,
            "%d %s %d %d %d %d %d",
            when,
            kind,
            item.args[0],
            item.args[1],
            item.args[2],
            item.args[3],
            item.args[4]
        ));
        events.push_back(item);
      end
    end
    $fclose(handle);
  endtask

  // ==========================================================================
  // Stimulus, driven on the falling edge
  // ==========================================================================
  task automatic apply_events();
    while (events.size() > 0 && events[0].cycle == cycle) begin
      event_t item;
      int     carrier;
      item    = events.pop_front();
      carrier = item.args[0];
      case (item.kind)
        "config": begin
          ratio[carrier]                       = item.args[1];
          phase[carrier]                       = item.args[2];
          halfbands[carrier]                   = item.args[3];
          regs_config[carrier].cic_ratio       = CIC_RATIO_WIDTH'(item.args[1]);
          regs_config[carrier].halfband_count  = 2'(item.args[3]);
          regs_config[carrier].output_gain     = COEF_WIDTH'(item.args[4]);
          regs_config[carrier].output_exponent = EXPONENT_WIDTH'(item.args[4] >> COEF_WIDTH);
        end
        "coef": begin
          regs_engine_coef_valid           = 1'b1;
          regs_engine_coef_address.carrier = CARRIER_BITS'(carrier);
          regs_engine_coef_address.bank    = svk_coef_bank_e'(item.args[1]);
          regs_engine_coef_address.index   = COEF_INDEX_BITS'(item.args[2]);
          regs_engine_coef_data            = COEF_WIDTH'(item.args[3]);
        end
        "start": begin
          int index;
          epoch[carrier] = (epoch[carrier] + 1) % 4;
          starts[carrier]++;
          active_list[carrier]                   = item.args[1];
          list_of_epoch[carrier][epoch[carrier]] = item.args[1];
          index                                  = carrier * LISTS + item.args[1];
          list_halfbands[index]                  = halfbands[carrier];
          enabled[carrier]                       = 1'b1;
          regs_state[carrier].enable             = 1'b1;
          regs_state[carrier].epoch              = EPOCH_BITS'(epoch[carrier]);
          regs_restart[carrier]                  = 1'b1;
          if (starts[carrier] > 1) begin
            idle_low_start[carrier] = cycle;
          end
        end
        "reset": begin
          // every carrier returns to stopped, as svk_regs does in reset
          reset_left = item.args[1];
          rst_n      = 1'b0;
          regs_state = '0;
          for (int index = 0; index < NUM_CARRIERS; index++) begin
            enabled[index] = 1'b0;
            epoch[index]   = 0;
            for (int e = 0; e < 4; e++) begin
              list_of_epoch[index][e] = -1;
            end
          end
        end
        "stop": begin
          enabled[carrier]           = 1'b0;
          regs_state[carrier].enable = 1'b0;
        end
        "norm": begin
          regs_engine_norm_valid   = 1'b1;
          regs_engine_norm_carrier = CARRIER_BITS'(carrier);
          norm_carrier.push_back(carrier);
          norm_error.push_back(item.args[1]);
          norm_cycle.push_back(cycle);
          // each measurement still pending ahead of this one adds its own time
          norm_deadline.push_back(cycle + NORM_LATENCY_LIMIT * norm_cycle.size());
        end
        default: fail({"unknown event ", item.kind});
      endcase
    end
  endtask

  task automatic drive_samples();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      int index;
      index = carrier * LISTS + active_list[carrier];
      tuner_engine_valid[carrier] = 1'b0;
      tuner_engine_sample[carrier] = svk_sample_t'($urandom);
      if (enabled[carrier] && !regs_restart[carrier] && cycle < cycles && ratio[carrier] > 0 &&
          ((cycle + phase[carrier]) % ratio[carrier] == 0) &&
          delivered[index] < in_i[index].size()) begin
        tuner_engine_valid[carrier]    = 1'b1;
        tuner_engine_sample[carrier].i = SAMPLE_WIDTH'(in_i[index][delivered[index]]);
        tuner_engine_sample[carrier].q = SAMPLE_WIDTH'(in_q[index][delivered[index]]);
        delivered[index]++;
      end else if (!enabled[carrier] && ($urandom_range(0, 7) == 0)) begin
        // a stopped carrier's samples must be ignored
        tuner_engine_valid[carrier] = 1'b1;
      end
    end
  endtask

  task automatic drive_ready();
    if (cycle >= hold_from && cycle < hold_to) begin
      engine_timing_ready = 1'b0;
    end else if (stall_burst > 0) begin
      stall_burst--;
      engine_timing_ready = 1'b0;
    end else if (cycle < cycles && $urandom_range(0, 999) < stall) begin
      stall_burst = $urandom_range(0, 24);
      engine_timing_ready = 1'b0;
    end else begin
      engine_timing_ready = 1'b1;
    end
  endtask

  // ==========================================================================
  // Monitors, sampled after the falling-edge drive settles
  // ==========================================================================
  task automatic check_outputs();
    if (engine_timing_valid && engine_timing_ready) begin
      int carrier;
      int list;
      int index;
      int k;
      carrier = int'(engine_timing_item.tag.carrier);
      outputs_total++;
      last_output_cycle = cycle;
      if (carrier >= NUM_CARRIERS || starts[carrier] == 0) begin
        fail($sformatf("output of carrier %0d that never started", carrier));
      end else if (!overflow_carrier[carrier]) begin
        list  = list_of_epoch[carrier][engine_timing_item.tag.epoch];
        index = carrier * LISTS + list;
        k     = received[index];
        if (list < 0) begin
          fail($sformatf(
               "carrier %0d output with unknown epoch %0d", carrier, engine_timing_item.tag.epoch));
        end else if (k >= exp_i[index].size()) begin
          fail($sformatf("carrier %0d list %0d: extra output %0d", carrier, list, k));
        end else if (int'(engine_timing_item.i) != exp_i[index][k] ||
                     int'(engine_timing_item.q) != exp_q[index][k]) begin
          fail($sformatf(
               "carrier %0d list %0d output %0d: got (%0d, %0d) expected (%0d, %0d)",
               carrier,
               list,
               k,
               int'(engine_timing_item.i),
               int'(engine_timing_item.q),
               exp_i[index][k],
               exp_q[index][k]
               ));
        end
        received[index]++;
      end
    end
  endtask

  task automatic check_events();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (engine_regs_overrun[carrier]) begin
        overruns[carrier]++;
      end
      if (engine_regs_idle[carrier] && idle_low_start[carrier] >= 0 &&
          cycle - idle_low_start[carrier] >= 2) begin
        if (cycle - idle_low_start[carrier] > idle_low_max) begin
          idle_low_max = cycle - idle_low_start[carrier];
        end
        idle_low_start[carrier] = -1;
      end else if (!engine_regs_idle[carrier] && starts[carrier] <= 1) begin
        fail($sformatf("idle low for carrier %0d, which never restarted", carrier));
      end
    end
    if (engine_regs_norm_valid) begin
      int slot;
      slot = -1;
      for (int index = 0; index < norm_carrier.size(); index++) begin
        if (slot < 0 && norm_carrier[index] == int'(engine_regs_norm_carrier)) begin
          slot = index;
        end
      end
      if (slot < 0) begin
        fail($sformatf("norm answer for carrier %0d without a request", engine_regs_norm_carrier));
      end else begin
        if (int'(engine_regs_norm_error) != norm_error[slot]) begin
          fail($sformatf(
               "norm answer carrier %0d error %0d, expected %0d",
               engine_regs_norm_carrier,
               engine_regs_norm_error,
               norm_error[slot]
               ));
        end
        if (cycle - norm_cycle[slot] > norm_latency_max) begin
          norm_latency_max = cycle - norm_cycle[slot];
        end
        if (norm_latency_min == 0 || cycle - norm_cycle[slot] < norm_latency_min) begin
          norm_latency_min = cycle - norm_cycle[slot];
        end
        norm_carrier.delete(slot);
        norm_error.delete(slot);
        norm_cycle.delete(slot);
        norm_deadline.delete(slot);
      end
    end
    for (int index = 0; index < norm_deadline.size(); index++) begin
      if (cycle > norm_deadline[index]) begin
        fail($sformatf("norm answer for carrier %0d late", norm_carrier[index]));
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    failed = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("TEST FAILED no +dir given");
      $fatal(1);
    end
    cycles                  = 0;
    stall                   = 0;
    seed                    = 1;
    bypass                  = 0;
    prefilter_forwards      = 0;
    cold_forwards           = 0;
    prefilter_cold_forwards = 0;
    hold_from               = -1;
    hold_to                 = -1;
    matched_forwards        = 0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      overflow_carrier[carrier] = 1'b0;
      ratio[carrier]            = 0;
      phase[carrier]            = 0;
      halfbands[carrier]        = 0;
      epoch[carrier]            = 0;
      starts[carrier]           = 0;
      active_list[carrier]      = 0;
      enabled[carrier]          = 1'b0;
      overruns[carrier]         = 0;
      idle_low_start[carrier]   = -1;
      for (int e = 0; e < 4; e++) begin
        list_of_epoch[carrier][e] = -1;
      end
    end
    read_events();
    void'($urandom(seed));
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int list = 0; list < LISTS; list++) begin
        string path;
        int    index;
        index = carrier * LISTS + list;
        delivered[index] = 0;
        received[index] = 0;
        path = $sformatf("%s/inputs_%0d_%0d.txt", dir, carrier, list);
        if ($fopen(path, "r") != 0) begin
          read_list(path, in_i[index], in_q[index]);
          read_list($sformatf("%s/expect_%0d_%0d.txt", dir, carrier, list), exp_i[index],
                    exp_q[index]);
        end
      end
    end

    // Reset, with the configuration and stimulus at random values
    regs_config              = svk_carrier_config_t'('0);
    regs_state               = '0;
    regs_restart             = '0;
    tuner_engine_valid       = '0;
    tuner_engine_sample      = '0;
    regs_engine_coef_valid   = 1'b0;
    regs_engine_coef_address = '0;
    regs_engine_coef_data    = '0;
    regs_engine_norm_valid   = 1'b0;
    regs_engine_norm_carrier = '0;
    engine_timing_ready      = 1'b1;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_config[carrier].output_gain = COEF_WIDTH'($urandom);
      regs_config[carrier].output_exponent = EXPONENT_WIDTH'($urandom);
      regs_config[carrier].halfband_count = 2'($urandom);
    end
    // Reset is asserted with an edge ahead of the first clock, as in hardware,
    // so no reset flop is sampled at its random start value
    rst_n = 1'b1;
    #1;
    rst_n             = 1'b0;
    cycle             = 0;
    norm_latency_max  = 0;
    norm_latency_min  = 0;
    idle_low_max      = 0;
    outputs_total     = 0;
    last_output_cycle = 0;
    stall_burst       = 0;
    reset_left        = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      regs_restart           = '0;
      regs_engine_coef_valid = 1'b0;
      regs_engine_norm_valid = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        rst_n = (reset_left == 0);
      end
      apply_events();
      drive_samples();
      drive_ready();
      #1;
      check_outputs();
      check_events();
      cycle++;
      if (failed) break;
      if (cycle > cycles && events.size() == 0 && cycle - last_output_cycle > DRAIN_QUIET &&
          norm_cycle.size() == 0) begin
        break;
      end
      if (cycle > cycles + WATCHDOG_EXTRA) begin
        fail("watchdog: outputs did not drain");
        break;
      end
    end

    // Final counts
    if (!failed) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (!engine_regs_idle[carrier]) begin
          fail($sformatf("carrier %0d not idle at the end", carrier));
        end
        if (overflow_carrier[carrier] && overruns[carrier] == 0) begin
          fail($sformatf("carrier %0d: expected overruns, saw none", carrier));
        end
        if (!overflow_carrier[carrier] && overruns[carrier] != 0) begin
          fail($sformatf("carrier %0d: %0d unexpected overruns", carrier, overruns[carrier]));
        end
        if (overflow_carrier[carrier] || starts[carrier] == 0) begin
          continue;
        end
        for (int list = 0; list < LISTS; list++) begin
          int index;
          int expected;
          index    = carrier * LISTS + list;
          expected = delivered[index] >> list_halfbands[index];
          if (list == active_list[carrier] && received[index] != expected) begin
            fail($sformatf(
                 "carrier %0d list %0d: %0d outputs, expected %0d",
                 carrier,
                 list,
                 received[index],
                 expected
                 ));
          end
          if (received[index] > expected) begin
            fail($sformatf(
                 "carrier %0d list %0d: %0d outputs from %0d inputs",
                 carrier,
                 list,
                 received[index],
                 delivered[index]
                 ));
          end
        end
      end
    end
    if (!failed && outputs_total == 0) begin
      fail("no output at all");
    end
    // back-to-back jobs of one window word, seen at the issue stage, and
    // those that follow the first write of a word after its restart, as
    // counted by the bound checkers
    prefilter_forwards      = int'(svk_engine_checker_pkg::prefilter_forwards[0]);
    prefilter_cold_forwards = int'(svk_engine_checker_pkg::prefilter_cold_forwards[0]);
    matched_forwards        = int'(svk_engine_checker_pkg::matched_forwards);
    cold_forwards           = int'(svk_engine_checker_pkg::matched_cold_forwards);
    if (!failed && bypass != 0 && (prefilter_forwards == 0 || matched_forwards == 0)) begin
      fail($sformatf(
           "back-to-back jobs of one word not exercised (%0d prefilter, %0d matched)",
           prefilter_forwards,
           matched_forwards
           ));
    end

    if (failed) begin
      $fatal(1);
    end
    $display(
        "SCENARIO PASSED %s: %0d outputs, %0d cycles, norm latency %0d to %0d, idle recovery %0d, back-to-back %0d prefilter %0d matched, after a first write %0d prefilter %0d matched, input FIFO peak %0d, urgent norm jobs %0d",
        dir, outputs_total, cycle, norm_latency_min, norm_latency_max, idle_low_max,
        prefilter_forwards, matched_forwards, prefilter_cold_forwards, cold_forwards,
        svk_engine_checker_pkg::input_fifo_peak, svk_engine_checker_pkg::urgent_norm_jobs);
    $finish;
  end

endmodule

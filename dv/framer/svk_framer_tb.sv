// ============================================================================
// svk_framer_tb.sv : framer unit testbench, results checked by the model
// ============================================================================

module svk_framer_tb;

  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 14;
  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned VALID_PERCENT = 60;
  localparam int unsigned READY_PERCENT = 70;

  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                                   viterbi_framer_valid;
  logic                                   viterbi_framer_ready;
  svk_bit_item_t                          viterbi_framer_item;
  logic                [NUM_CARRIERS-1:0] framer_resolver_flip;
  logic                                   framer_rs_valid;
  logic                                   framer_rs_ready;
  svk_byte_item_t                         framer_rs_item;
  logic                [NUM_CARRIERS-1:0] framer_regs_lock;
  logic                [NUM_CARRIERS-1:0] framer_regs_sync_loss;
  logic                [NUM_CARRIERS-1:0] framer_regs_polarity_slip;
  logic                [NUM_CARRIERS-1:0] framer_regs_hunt_overflow;
  logic                [NUM_CARRIERS-1:0] framer_regs_sync_error;
  logic                [NUM_CARRIERS-1:0] framer_regs_idle;

  svk_framer #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_config              (regs_config),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .viterbi_framer_valid     (viterbi_framer_valid),
      .viterbi_framer_ready     (viterbi_framer_ready),
      .viterbi_framer_item      (viterbi_framer_item),
      .framer_resolver_flip     (framer_resolver_flip),
      .framer_rs_valid          (framer_rs_valid),
      .framer_rs_ready          (framer_rs_ready),
      .framer_rs_item           (framer_rs_item),
      .framer_regs_lock         (framer_regs_lock),
      .framer_regs_sync_loss    (framer_regs_sync_loss),
      .framer_regs_polarity_slip(framer_regs_polarity_slip),
      .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
      .framer_regs_sync_error   (framer_regs_sync_error),
      .framer_regs_idle         (framer_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  typedef struct {
    byte unsigned kind;
    int           carrier;
    int           epoch;
    int           value;
    int           mark;
  } stimulus_t;

  stimulus_t   stimulus     [           $];
  int unsigned epochs       [NUM_CARRIERS];
  int          sync_losses  [NUM_CARRIERS];
  int          slips        [NUM_CARRIERS];
  int          flips        [NUM_CARRIERS];
  int          overflows    [NUM_CARRIERS];
  int          sync_errors  [NUM_CARRIERS];
  int          accepted     [NUM_CARRIERS];
  bit          was_locked   [NUM_CARRIERS];
  bit          lock_free    [NUM_CARRIERS];
  int          results;
  int          stall_cycles;
  int          failures;
  bit          driving;
  bit          driving_done;

  task automatic load_stimulus();
    int        handle;
    string     kind;
    stimulus_t item;
    handle = $fopen("stimulus.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED no stimulus.txt");
    while ($fscanf(
        handle, "%s %d %d %d %d", kind, item.carrier, item.epoch, item.value, item.mark
    ) == 5) begin
      item.kind = kind[0];
      if (item.kind == "C") begin
        regs_config[item.carrier].framer_hits        = 4'(item.epoch);
        regs_config[item.carrier].framer_misses      = 4'(item.value);
        regs_config[item.carrier].framer_map_timeout = 16'(item.mark);
      end else if (item.kind == "U") begin
        // Burst mode and packets of a burst carrier
        regs_config[item.carrier].burst_mode    = item.epoch[0];
        regs_config[item.carrier].burst_packets = BURST_PACKETS_BITS'(item.value);
      end else if (item.kind == "Q") begin
        // The model gives this carrier's lock at the end
        lock_free[item.carrier] = 1'b1;
      end else if (item.kind == "M") begin
        regs_config[item.carrier].modulation = svk_modulation_e'(item.epoch);
        regs_config[item.carrier].code_rate  = svk_code_rate_e'(item.value);
      end else begin
        stimulus.push_back(item);
      end
    end
    $fclose(handle);
  endtask

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_state[carrier].enable = 1'b1;
      regs_state[carrier].epoch  = svk_epoch_t'(epochs[carrier]);
    end
  end

  initial begin
    failures     = 0;
    stall_cycles = 0;
    driving      = 1'b0;
    driving_done = 1'b0;
    regs_config  = '0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      epochs[carrier]      = 0;
      sync_losses[carrier] = 0;
      slips[carrier]       = 0;
      flips[carrier]       = 0;
      overflows[carrier]   = 0;
      sync_errors[carrier] = 0;
      accepted[carrier]    = 0;
      was_locked[carrier]  = 1'b0;
      lock_free[carrier]   = 1'b0;
    end
    load_stimulus();
    results = $fopen("results.txt", "w");
    void'($urandom(3));
    rst_n                = 1'b0;
    regs_restart         = '0;
    viterbi_framer_valid = 1'b0;
    viterbi_framer_item  = '0;
    repeat (5) @(posedge clk);
    rst_n   <= 1'b1;
    driving <= 1'b1;
  end

  // Driver, with values sampled before the clock edge
  int reset_countdown = 0;
  bit used[NUM_CARRIERS];
  bit present_now = 1'b0;

  always @(posedge clk) begin
    if (driving && reset_countdown != 0) begin
      reset_countdown--;
      if (reset_countdown == 0) begin
        rst_n <= 1'b1;
        present_now = 1'b1;
      end
    end else if (driving) begin
      regs_restart <= '0;
      if (viterbi_framer_valid && !viterbi_framer_ready) begin
        stall_cycles++;
      end else begin
        viterbi_framer_valid <= 1'b0;
        if (viterbi_framer_valid) void'(stimulus.pop_front());
        if (stimulus.size() == 0) begin
          driving      <= 1'b0;
          driving_done <= 1'b1;
        end else if (stimulus[0].kind == "Z" && !viterbi_framer_valid) begin
          // Reset in mid-traffic, with a bit presented in the first clock after it
          void'(stimulus.pop_front());
          reset_countdown = 3;
          rst_n <= 1'b0;
        end else if (stimulus[0].kind == "R" && !viterbi_framer_valid) begin
          stimulus_t item;
          item                 = stimulus.pop_front();
          epochs[item.carrier] = (epochs[item.carrier] + 1) % 4;
          regs_restart[item.carrier] <= 1'b1;
          $fwrite(results, "R %0d %0d\n", item.carrier, epochs[item.carrier]);
        end else if (stimulus[0].kind == "B" && (present_now || $urandom_range(
                99
            ) < VALID_PERCENT)) begin
          viterbi_framer_valid                  <= 1'b1;
          viterbi_framer_item.tag.carrier       <= svk_carrier_t'(stimulus[0].carrier);
          viterbi_framer_item.tag.epoch         <= svk_epoch_t'(stimulus[0].epoch);
          viterbi_framer_item.data              <= stimulus[0].value[0];
          viterbi_framer_item.resolution_change <= stimulus[0].mark[0];
          viterbi_framer_item.burst_start       <= stimulus[0].mark[1];
          viterbi_framer_item.burst_last        <= stimulus[0].mark[2];
          used[stimulus[0].carrier] = 1'b1;
        end
        present_now = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sink with random back-pressure, and event counts
  // ==========================================================================
  svk_byte_item_t held_item;
  bit             held;
  bit             in_reset = 1'b0;
  int             sink_cycle = 0;

  // With +hunt_stall the sink takes one byte in 64 clocks while any carrier is
  // out of lock, so that a carrier locks from its hunt beside a full byte queue
  bit             hunt_stall;

  initial hunt_stall = $test$plusargs("hunt_stall");

  always @(posedge clk) begin
    bit hunting;
    hunting = 1'b0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      hunting |= used[carrier] && !framer_regs_lock[carrier];
    end

    // Random back-pressure, and long stalls that reach the input
    sink_cycle++;
    if (hunt_stall && hunting) begin
      framer_rs_ready <= (sink_cycle % 64 == 0);
    end else begin
      framer_rs_ready <= ($urandom_range(99) < READY_PERCENT) && (sink_cycle % 5000 > 800);
    end
    // The reset is logged after the bytes accepted at the edge that asserts it
    if (!rst_n) begin
      held <= 1'b0;
      if (driving && !in_reset) $fwrite(results, "Z\n");
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      if (held && (!framer_rs_valid || framer_rs_item != held_item)) begin
        $display("TEST FAILED framer_rs item changed while not accepted");
        failures++;
      end
      held      <= framer_rs_valid && !framer_rs_ready;
      held_item <= framer_rs_item;
      if (framer_rs_valid && framer_rs_ready) begin
        $fwrite(results, "D %0d %0d %0d %02x %0d\n", framer_rs_item.tag.carrier,
                framer_rs_item.tag.epoch, framer_rs_item.first, framer_rs_item.data,
                accepted[framer_rs_item.tag.carrier]);
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        // Lock with the number of the carrier's bits accepted so far
        if (framer_regs_lock[carrier] && !was_locked[carrier]) begin
          $fwrite(results, "L %0d %0d\n", carrier, accepted[carrier]);
        end
        if (!framer_regs_lock[carrier] && was_locked[carrier]) begin
          $fwrite(results, "F %0d %0d\n", carrier, accepted[carrier]);
        end
        was_locked[carrier] <= framer_regs_lock[carrier];
        if (framer_regs_sync_loss[carrier]) sync_losses[carrier]++;
        if (framer_regs_hunt_overflow[carrier]) overflows[carrier]++;
        if (framer_regs_sync_error[carrier]) begin
          sync_errors[carrier]++;
          $fwrite(results, "X %0d\n", carrier);
        end
        if (framer_regs_polarity_slip[carrier]) begin
          slips[carrier]++;
          $fwrite(results, "S %0d\n", carrier);
        end
        // Map flips are counted in the epoch with the noise only
        if (framer_resolver_flip[carrier] && epochs[carrier] == 0) flips[carrier]++;
        if (framer_resolver_flip[carrier]) begin
          $fwrite(results, "P %0d %0d\n", carrier, accepted[carrier]);
        end
      end
    end
    if (viterbi_framer_valid && viterbi_framer_ready) begin
      accepted[viterbi_framer_item.tag.carrier]++;
    end
  end

  initial begin
    held = 1'b0;
    wait (driving_done);
    repeat (40_000) @(posedge clk);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      $fwrite(results, "E %0d %0d %0d %0d %0d %0d %0d\n", carrier, sync_losses[carrier],
              slips[carrier], flips[carrier], framer_regs_lock[carrier], overflows[carrier],
              sync_errors[carrier]);
      // A burst carrier waits between bursts out of lock
      if (used[carrier] && !regs_config[carrier].burst_mode && !lock_free[carrier] &&
          !framer_regs_lock[carrier]) begin
        $display("TEST FAILED carrier %0d not locked at the end", carrier);
        failures++;
      end
      if (!framer_regs_idle[carrier]) begin
        $display("TEST FAILED carrier %0d not idle at the end", carrier);
        failures++;
      end
    end
    if (stall_cycles == 0) begin
      $display("TEST FAILED input never stalled");
      failures++;
    end
    $fclose(results);
    $display("simulation done: %0d input stall cycles, %0d failures", stall_cycles, failures);
    if (failures != 0) $fatal(1, "TEST FAILED in simulation");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule

// ============================================================================
// svk_rs_tb.sv : RS decoder unit testbench against reedsolo vectors
// ============================================================================

module svk_rs_tb;

  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned VALID_PERCENT = 85;

  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                                   framer_rs_valid;
  logic                                   framer_rs_ready;
  svk_byte_item_t                         framer_rs_item;
  logic                                   rs_output_valid;
  svk_packet_byte_t                       rs_output_item;
  logic                                   rs_regs_corrected_valid;
  svk_count_event_t                       rs_regs_corrected;
  logic                [NUM_CARRIERS-1:0] rs_regs_uncorrectable;
  logic                [NUM_CARRIERS-1:0] rs_regs_idle;

  svk_rs_decoder #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (regs_config),
      .regs_state             (regs_state),
      .regs_restart           (regs_restart),
      .framer_rs_valid        (framer_rs_valid),
      .framer_rs_ready        (framer_rs_ready),
      .framer_rs_item         (framer_rs_item),
      .rs_output_valid        (rs_output_valid),
      .rs_output_item         (rs_output_item),
      .rs_regs_corrected_valid(rs_regs_corrected_valid),
      .rs_regs_corrected      (rs_regs_corrected),
      .rs_regs_uncorrectable  (rs_regs_uncorrectable),
      .rs_regs_idle           (rs_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Vectors
  // ==========================================================================
  typedef struct {
    byte unsigned kind;
    int           carrier;
    int           epoch;
    int           first;
    int           data;
  } stimulus_t;

  typedef struct {
    int           epoch;
    int           flag;
    int           corrected;
    byte unsigned bytes[PACKET_BYTES];
  } packet_t;

  stimulus_t stimulus [           $];
  packet_t   expected [NUM_CARRIERS] [$];
  int        failures;

  task automatic fail(input string reason);
    $display("TEST FAILED %s", reason);
    failures++;
    if (failures > 10) $fatal(1, "too many failures");
  endtask

  task automatic load_vectors();
    int        handle;
    int        carrier;
    string     kind;
    string     hex;
    stimulus_t item;
    packet_t   packet;
    handle = $fopen("stimulus.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED no stimulus.txt");
    while ($fscanf(
        handle, "%s %d %d %d %h", kind, item.carrier, item.epoch, item.first, item.data
    ) == 5) begin
      item.kind = kind[0];
      stimulus.push_back(item);
    end
    $fclose(handle);
    handle = $fopen("expected.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED no expected.txt");
    while ($fscanf(
        handle, "%d %d %d %d %s", carrier, packet.epoch, packet.flag, packet.corrected, hex
    ) == 5) begin
      for (int index = 0; index < PACKET_BYTES; index++) begin
        int value;
        void'($sscanf(hex.substr(2 * index, 2 * index + 1), "%h", value));
        packet.bytes[index] = byte'(value);
      end
      expected[carrier].push_back(packet);
    end
    $fclose(handle);
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================
  int unsigned epochs       [NUM_CARRIERS];
  longint      restart_cycle[NUM_CARRIERS];
  longint      cycle;
  int          stall_cycles;
  bit          driving_done;
  bit          driving;

  initial begin
    failures = 0;
    load_vectors();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      epochs[carrier]        = 0;
      restart_cycle[carrier] = -1;
      regs_config[carrier]   = '0;
    end
    rst_n           = 1'b0;
    regs_restart    = '0;
    framer_rs_valid = 1'b0;
    framer_rs_item  = '0;
    driving_done    = 1'b0;
    driving         = 1'b0;
    reset_at        = stimulus.size() * 2 / 3;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      firsts[carrier]     = 0;
      loss_limit[carrier] = 0;
    end
    stall_cycles = 0;
    void'($urandom(7));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    driving = 1'b1;
  end

  // Driver: values read here are those before the clock edge. A reset is
  // applied once in mid-traffic, and a byte is presented in the first clock
  // after it ends.
  int accepted_items = 0;
  int reset_at = 0;
  int reset_countdown = 0;
  bit reset_done = 1'b0;
  bit present_now = 1'b0;
  int firsts[NUM_CARRIERS];
  int loss_limit[NUM_CARRIERS];

  always @(posedge clk) begin
    if (driving && reset_countdown != 0) begin
      reset_countdown--;
      if (reset_countdown == 0) begin
        rst_n <= 1'b1;
        present_now = 1'b1;
      end
    end else if (driving) begin
      regs_restart <= '0;
      if (framer_rs_valid && !framer_rs_ready) begin
        stall_cycles++;
      end else begin
        framer_rs_valid <= 1'b0;
        if (framer_rs_valid) begin
          accepted_items++;
          if (stimulus[0].first != 0) firsts[stimulus[0].carrier]++;
          void'(stimulus.pop_front());
        end
        if (stimulus.size() == 0) begin
          driving      <= 1'b0;
          driving_done <= 1'b1;
        end else if (!reset_done && accepted_items >= reset_at) begin
          // Codewords begun before the reset may be lost, later ones may not
          reset_done      = 1'b1;
          reset_countdown = 3;
          rst_n <= 1'b0;
          for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
            loss_limit[carrier]           = firsts[carrier];
            collected_count[carrier]      = 0;
            corrected_events[carrier]     = corrected_expected[carrier];
            uncorrectable_events[carrier] = uncorrectable_expected[carrier];
          end
        end else if (stimulus[0].kind == "R" && !framer_rs_valid) begin
          stimulus_t item;
          item                 = stimulus.pop_front();
          epochs[item.carrier] = (epochs[item.carrier] + 1) % 4;
          regs_restart[item.carrier] <= 1'b1;
          restart_cycle[item.carrier] = cycle;
        end else if (stimulus[0].kind != "R" && (present_now || $urandom_range(
                99
            ) < VALID_PERCENT)) begin
          framer_rs_valid            <= 1'b1;
          framer_rs_item.tag.carrier <= svk_carrier_t'(stimulus[0].carrier);
          framer_rs_item.tag.epoch   <= svk_epoch_t'(stimulus[0].epoch);
          framer_rs_item.first       <= stimulus[0].first[0];
          framer_rs_item.data        <= 8'(stimulus[0].data);
        end
        present_now = 1'b0;
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_state[carrier].enable = 1'b1;
      regs_state[carrier].epoch  = svk_epoch_t'(epochs[carrier]);
    end
  end

  // ==========================================================================
  // Output monitor and scoreboard
  // ==========================================================================
  byte unsigned collected             [NUM_CARRIERS] [PACKET_BYTES];
  int           collected_count       [NUM_CARRIERS];
  int           flag_seen             [NUM_CARRIERS];
  int           corrected_events      [NUM_CARRIERS];
  int           corrected_expected    [NUM_CARRIERS];
  int           uncorrectable_events  [NUM_CARRIERS];
  int           uncorrectable_expected[NUM_CARRIERS];
  int           packets_checked;
  int           carrier_packets       [NUM_CARRIERS];
  int           packets_skipped;

  initial begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      collected_count[carrier]        = 0;
      carrier_packets[carrier]        = 0;
      ordinal[carrier]                = 0;
      corrected_events[carrier]       = 0;
      corrected_expected[carrier]     = 0;
      uncorrectable_events[carrier]   = 0;
      uncorrectable_expected[carrier] = 0;
    end
    packets_checked = 0;
    packets_skipped = 0;
    cycle           = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && rs_regs_corrected_valid) begin
      corrected_events[rs_regs_corrected.carrier] += int'(rs_regs_corrected.count);
    end
    if (rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (rs_regs_uncorrectable[carrier]) uncorrectable_events[carrier]++;
      end
    end
    if (rst_n && rs_output_valid) begin
      int carrier;
      carrier = int'(rs_output_item.tag.carrier);
      if (rs_output_item.tag.epoch != svk_epoch_t'(epochs[carrier]) &&
          restart_cycle[carrier] >= 0 && cycle > restart_cycle[carrier] + 1) begin
        fail($sformatf("carrier %0d byte of a purged epoch after its restart", carrier));
      end
      if (rs_output_item.first != (collected_count[carrier] == 0)) begin
        fail($sformatf("carrier %0d first flag at byte %0d", carrier, collected_count[carrier]));
      end
      if (collected_count[carrier] == 0) begin
        flag_seen[carrier] = int'(rs_output_item.uncorrectable);
      end else if (flag_seen[carrier] != int'(rs_output_item.uncorrectable)) begin
        fail($sformatf("carrier %0d flag changes inside a packet", carrier));
      end
      collected[carrier][collected_count[carrier]] = rs_output_item.data;
      collected_count[carrier]++;
      if (rs_output_item.last != (collected_count[carrier] == PACKET_BYTES)) begin
        fail($sformatf("carrier %0d last flag at byte %0d", carrier, collected_count[carrier]));
      end
      if (collected_count[carrier] == PACKET_BYTES) begin
        collected_count[carrier] = 0;
        check_packet(carrier, int'(rs_output_item.tag.epoch));
      end
    end
  end

  int ordinal[NUM_CARRIERS];

  function automatic bit same_packet(input int carrier);
    for (int index = 1; index < PACKET_BYTES; index++) begin
      if (collected[carrier][index] != expected[carrier][0].bytes[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_packet(input int carrier, input int epoch);
    packet_t reference;
    // Packets of an epoch that was restarted may be purged, and packets begun
    // before the reset may be lost, but none is reordered
    while (expected[carrier].size() != 0 &&
           (expected[carrier][0].epoch != epoch ||
            (ordinal[carrier] < loss_limit[carrier] && !same_packet(
        carrier
    )))) begin
      void'(expected[carrier].pop_front());
      ordinal[carrier]++;
      packets_skipped++;
    end
    if (expected[carrier].size() == 0) begin
      fail($sformatf("carrier %0d unexpected packet", carrier));
      return;
    end
    reference = expected[carrier].pop_front();
    ordinal[carrier]++;
    carrier_packets[carrier]++;
    if (reference.flag != flag_seen[carrier]) begin
      fail($sformatf(
           "carrier %0d packet %0d flag %0d expected %0d",
           carrier,
           carrier_packets[carrier] - 1,
           flag_seen[carrier],
           reference.flag
           ));
    end
    for (int index = 0; index < PACKET_BYTES; index++) begin
      if (collected[carrier][index] != reference.bytes[index]) begin
        fail($sformatf(
             "carrier %0d packet %0d byte %0d is %02x expected %02x",
             carrier,
             carrier_packets[carrier] - 1,
             index,
             collected[carrier][index],
             reference.bytes[index]
             ));
        break;
      end
    end
    if (reference.flag != 0) uncorrectable_expected[carrier]++;
    corrected_expected[carrier] += reference.corrected;
    packets_checked++;
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    wait (driving_done);
    repeat (20_000) @(posedge clk);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      // Only packets of the epoch before a restart may be missing
      foreach (expected[carrier][index]) begin
        if (expected[carrier][index].epoch == epochs[carrier] &&
            ordinal[carrier] + index >= loss_limit[carrier]) begin
          fail($sformatf("carrier %0d packet of the current epoch never delivered", carrier));
          break;
        end
      end
      if (corrected_events[carrier] != corrected_expected[carrier]) begin
        fail($sformatf(
             "carrier %0d corrected bytes %0d expected %0d",
             carrier,
             corrected_events[carrier],
             corrected_expected[carrier]
             ));
      end
      if (uncorrectable_events[carrier] != uncorrectable_expected[carrier]) begin
        fail($sformatf(
             "carrier %0d uncorrectable events %0d expected %0d",
             carrier,
             uncorrectable_events[carrier],
             uncorrectable_expected[carrier]
             ));
      end
      if (!rs_regs_idle[carrier]) fail($sformatf("carrier %0d not idle at the end", carrier));
    end
    if (stall_cycles == 0) fail("input never stalled");
    if (packets_checked < 200) fail($sformatf("only %0d packets checked", packets_checked));
    if (packets_skipped == 0) fail("the restart purged no queued codeword");
    if (!reset_done) fail("no reset in mid-traffic");
    if (failures == 0) begin
      $display("TEST PASSED rs_decoder: %0d packets, %0d purged by restart, %0d stall cycles",
               packets_checked, packets_skipped, stall_cycles);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

  final begin
    if (failures != 0) $display("TEST FAILED %0d checks", failures);
  end

endmodule

// ============================================================================
// svk_output_tb.sv : output stage unit testbench
// ============================================================================

module svk_output_tb;

  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 4;
  localparam int unsigned PACKETS = 600;
  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned STALLED = 0;
  localparam int unsigned POLICY = 2;
  localparam int unsigned RESTARTED = 1;
  localparam int unsigned TREADY_PERCENT = 85;
  localparam int unsigned RESTART_PACKET = 150;
  localparam int unsigned RESET_PACKET = 400;
  localparam int unsigned BURST_SPACING = 20;

  typedef enum int {
    SINK_RANDOM,
    SINK_HOLD,
    SINK_TAKE
  } sink_mode_e;

  typedef int carrier_counts_t[NUM_CARRIERS];

  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                                   rs_output_valid;
  svk_packet_byte_t                       rs_output_item;
  logic                                   axis_tvalid;
  logic                                   axis_tready;
  logic                [             7:0] axis_tdata;
  logic                                   axis_tlast;
  logic                [CARRIER_BITS-1:0] axis_tid;
  logic                                   axis_tuser;
  logic                [NUM_CARRIERS-1:0] axis_carrier_ready;
  logic                [NUM_CARRIERS-1:0] output_regs_delivered;
  logic                [NUM_CARRIERS-1:0] output_regs_dropped;
  logic                [NUM_CARRIERS-1:0] output_regs_idle;

  svk_output #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_config          (regs_config),
      .regs_state           (regs_state),
      .regs_restart         (regs_restart),
      .rs_output_valid      (rs_output_valid),
      .rs_output_item       (rs_output_item),
      .axis_tvalid          (axis_tvalid),
      .axis_tready          (axis_tready),
      .axis_tdata           (axis_tdata),
      .axis_tlast           (axis_tlast),
      .axis_tid             (axis_tid),
      .axis_tuser           (axis_tuser),
      .axis_carrier_ready   (axis_carrier_ready),
      .output_regs_delivered(output_regs_delivered),
      .output_regs_dropped  (output_regs_dropped),
      .output_regs_idle     (output_regs_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // Packet contents: byte 0 is 0x47, bytes 1 and 2 carry carrier and number
  // ==========================================================================
  function automatic byte unsigned packet_byte(input int carrier, input int number,
                                               input int index);
    if (index == 0) return 8'h47;
    if (index == 1) return byte'(carrier);
    if (index == 2) return byte'(number);
    if (index == 3) return byte'(number >> 8);
    return byte'((carrier * 131 + number * 71 + index * 29) ^ (index >> 3));
  endfunction

  int          failures;
  longint      cycle;
  int unsigned epochs                   [NUM_CARRIERS];
  int          sent                     [NUM_CARRIERS];
  int          sent_uncorrectable       [NUM_CARRIERS] [$];
  int          policy_dropped           [NUM_CARRIERS];
  int          delivered                [NUM_CARRIERS];
  int          delivered_events         [NUM_CARRIERS];
  int          dropped_events           [NUM_CARRIERS];
  int          last_number              [NUM_CARRIERS];
  int          restart_number;
  longint      restart_cycle;
  bit          restart_done;
  bit          source_done;
  bit          draining;
  bit          reset_done;

  bit          bus_busy_at_reset;
  bit          first_after_reset = 1'b0;
  int          reset_allowance          [NUM_CARRIERS];

  // Reset with packets buffered: everything not yet delivered or counted may be lost
  task automatic apply_reset();
    @(posedge clk);
    rs_output_valid <= 1'b0;
    bus_busy_at_reset = axis_tvalid;
    rst_n <= 1'b0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      reset_allowance[carrier] = sent[carrier] - delivered[carrier] - dropped_events[carrier] -
          policy_dropped[carrier];
    end
    repeat (3) @(posedge clk);
    rx_count = 0;
    rst_n <= 1'b1;
    reset_done = 1'b1;
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED %s", reason);
    failures++;
    if (failures > 10) $fatal(1, "too many failures");
  endtask

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_state[carrier].enable              = 1'b1;
      regs_state[carrier].epoch               = svk_epoch_t'(epochs[carrier]);
      regs_config[carrier]                    = '0;
      regs_config[carrier].drop_uncorrectable = (carrier == POLICY);
    end
  end

  // ==========================================================================
  // Source: whole packets at one byte per clock, like the RS decoder
  // ==========================================================================
  bit flag_of[NUM_CARRIERS][int];

  initial begin
    failures      = 0;
    cycle         = 0;
    restart_done  = 1'b0;
    restart_cycle = -1;
    source_done   = 1'b0;
    draining      = 1'b0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      epochs[carrier]           = 0;
      sent[carrier]             = 0;
      policy_dropped[carrier]   = 0;
      delivered[carrier]        = 0;
      delivered_events[carrier] = 0;
      dropped_events[carrier]   = 0;
      reset_allowance[carrier]  = 0;
      last_number[carrier]      = -1;
    end
    void'($urandom(99));
    rst_n           = 1'b0;
    regs_restart    = '0;
    rs_output_valid = 1'b0;
    rs_output_item  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // The first clock after reset already carries a byte
    for (int packet = 0; packet < PACKETS; packet++) begin
      int carrier;
      int number;
      bit flag;
      carrier = $urandom_range(NUM_CARRIERS - 1);
      // A run of packets for the carrier that is restarted, so it has some buffered
      if (packet >= RESTART_PACKET && packet < RESTART_PACKET + 4) carrier = RESTARTED;
      number = sent[carrier];
      flag = ($urandom_range(99) < 15);
      flag_of[carrier][number] = flag;
      sent[carrier]++;
      if (flag && carrier == POLICY) policy_dropped[carrier]++;
      // The first byte after a reset goes in the first clock after its release
      for (int index = 0; index < PACKET_BYTES; index++) begin
        if (index != 0 || !first_after_reset) @(posedge clk);
        first_after_reset = 1'b0;
        rs_output_valid <= 1'b1;
        rs_output_item.tag.carrier <= svk_carrier_t'(carrier);
        rs_output_item.tag.epoch <= svk_epoch_t'(epochs[carrier]);
        rs_output_item.data <= packet_byte(carrier, number, index);
        rs_output_item.first <= (index == 0);
        rs_output_item.last <= (index == PACKET_BYTES - 1);
        rs_output_item.uncorrectable <= flag;
        // Reset in the middle of a packet, then the rest of it is abandoned
        if (packet >= RESET_PACKET && !reset_done && index >= 20 && axis_tvalid) begin
          apply_reset();
          first_after_reset = 1'b1;
          break;
        end
      end
      if (first_after_reset) continue;
      @(posedge clk);
      rs_output_valid <= 1'b0;
      if (packet >= RESTART_PACKET && packet < RESTART_PACKET + 4) begin
        repeat (40) @(posedge clk);
      end else begin
        repeat ($urandom_range(60, 250)) @(posedge clk);
      end
    end

    // Bursts once the random traffic has drained
    draining = 1'b1;
    repeat (5000) @(posedge clk);
    run_burst('{2, 2, 1, 2});
    repeat (500) @(posedge clk);
    run_burst('{0, 0, 0, 2});
    repeat (500) @(posedge clk);
    restart_with_old_items();
    source_done = 1'b1;
  end

  task automatic send_packet(input int carrier);
    int number;
    number = sent[carrier];
    flag_of[carrier][number] = 1'b0;
    sent[carrier]++;
    for (int index = 0; index < PACKET_BYTES; index++) begin
      @(posedge clk);
      rs_output_valid <= 1'b1;
      rs_output_item.tag.carrier <= svk_carrier_t'(carrier);
      rs_output_item.tag.epoch <= svk_epoch_t'(epochs[carrier]);
      rs_output_item.data <= packet_byte(carrier, number, index);
      rs_output_item.first <= (index == 0);
      rs_output_item.last <= (index == PACKET_BYTES - 1);
      rs_output_item.uncorrectable <= 1'b0;
    end
    @(posedge clk);
    rs_output_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Back-to-back bursts
  // ==========================================================================
  // The sink holds TREADY low while whole packets of several carriers are
  // stored, then takes every beat. Only the first packet is granted before
  // the release, so the model orders the rest by round robin from its carrier.
  sink_mode_e sink_mode = SINK_RANDOM;
  bit         burst_open = 1'b0;
  int         burst_expected          [$];
  int         burst_seen              [$];
  longint     burst_first_cycle;
  longint     burst_last_cycle;
  int         bursts_checked = 0;

  function automatic void model_burst_order(input int first, input carrier_counts_t queued,
                                            ref int order[$]);
    int last;
    bit found;
    order.delete();
    order.push_back(first);
    last = first;
    do begin
      found = 1'b0;
      for (int offset = 1; offset <= NUM_CARRIERS && !found; offset++) begin
        int carrier;
        carrier = (last + offset) % NUM_CARRIERS;
        if (queued[carrier] != 0) begin
          queued[carrier]--;
          order.push_back(carrier);
          last  = carrier;
          found = 1'b1;
        end
      end
    end while (found);
  endfunction

  task automatic run_burst(input carrier_counts_t counts);
    carrier_counts_t queued;
    int first;
    int total;
    int longest;
    first = -1;
    total = 0;
    longest = 0;
    queued = '{default: 0};
    sink_mode = SINK_HOLD;
    repeat (2) @(posedge clk);

    // Packets in rounds over the carriers, so every carrier is queued
    foreach (counts[carrier]) longest = (counts[carrier] > longest) ? counts[carrier] : longest;
    for (int round = 0; round < longest; round++) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (counts[carrier] > round) begin
          send_packet(carrier);
          if (first < 0) first = carrier;
          else queued[carrier]++;
          total++;
          repeat (BURST_SPACING) @(posedge clk);
        end
      end
    end

    // Release, then every beat up to the last TLAST in consecutive clocks
    model_burst_order(first, queued, burst_expected);
    burst_seen.delete();
    burst_open = 1'b1;
    sink_mode  = SINK_TAKE;
    wait (burst_seen.size() == total);
    @(posedge clk);
    burst_open = 1'b0;
    sink_mode  = SINK_RANDOM;
    if (burst_seen != burst_expected) begin
      fail($sformatf("burst order %p, model %p", burst_seen, burst_expected));
    end
    if (burst_last_cycle - burst_first_cycle + 1 != longint'(total * PACKET_BYTES)) begin
      fail($sformatf(
           "burst of %0d packets took %0d clocks, model %0d",
           total,
           burst_last_cycle - burst_first_cycle + 1,
           total * PACKET_BYTES
           ));
    end
    $display("burst of %0d packets in order %p, %0d clocks", total, burst_seen,
             burst_last_cycle - burst_first_cycle + 1);
    bursts_checked++;
  endtask

  // ==========================================================================
  // Sink: random TREADY, carrier 0 stalled in long windows
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    case (sink_mode)
      SINK_HOLD: axis_tready <= 1'b0;
      SINK_TAKE: axis_tready <= 1'b1;
      default:   axis_tready <= ($urandom_range(99) < TREADY_PERCENT);
    endcase
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (carrier == STALLED) begin
        axis_carrier_ready[carrier] <= draining || ((cycle / 4000) % 3 == 2);
      end else begin
        axis_carrier_ready[carrier] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Restart with items of the old epoch still arriving
  // ==========================================================================
  // The decoder can still present items of the old epoch after a restart.
  // They come one every few clocks here, so each enters the input register
  // after clocks in which the unit held nothing of the old epoch. Idle must be
  // low in the two clocks after every clock in which such an item is presented.
  localparam int unsigned OLD_NUMBER = 16'hFFFF;
  localparam int unsigned OLD_ITEMS = 6;
  localparam int unsigned OLD_SPACING = 4;
  localparam int unsigned OLD_LEAD_BYTES = 10;

  bit late_restart_request = 1'b0;
  bit late_restart_done = 1'b0;
  int late_clock = -1;
  bit old_presented[2] = '{1'b0, 1'b0};
  int idle_checks = 0;

  task automatic restart_with_old_items();
    int old_epoch;
    int index;
    old_epoch = int'(epochs[RESTARTED]);
    for (index = 0; index < OLD_LEAD_BYTES; index++) begin
      @(posedge clk);
      present_old_byte(old_epoch, index);
    end
    @(negedge clk);
    late_restart_request = 1'b1;
    for (int item = 0; item < OLD_ITEMS; item++) begin
      @(posedge clk);
      present_old_byte(old_epoch, index);
      index++;
      @(posedge clk);
      rs_output_valid <= 1'b0;
      repeat (OLD_SPACING - 2) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    late_restart_done = 1'b1;
  endtask

  task automatic present_old_byte(input int epoch, input int index);
    rs_output_valid <= 1'b1;
    rs_output_item.tag.carrier <= svk_carrier_t'(RESTARTED);
    rs_output_item.tag.epoch <= svk_epoch_t'(epoch);
    rs_output_item.data <= packet_byte(RESTARTED, OLD_NUMBER, index);
    rs_output_item.first <= (index == 0);
    rs_output_item.last <= 1'b0;
    rs_output_item.uncorrectable <= 1'b0;
  endtask

  // Restart of one carrier while its packet is on the bus, and the late
  // restart above. Clock 0 of the late restart is the one with regs_restart.
  always @(posedge clk) begin
    bit presented;
    presented = rs_output_valid && (int'(rs_output_item.tag.carrier) == RESTARTED) &&
                (rs_output_item.tag.epoch != svk_epoch_t'(epochs[RESTARTED]));
    if (rst_n && late_clock >= 2 && (old_presented[0] || old_presented[1])) begin
      idle_checks++;
      if (output_regs_idle[RESTARTED]) begin
        fail($sformatf(
             "idle in clock %0d after the restart with an item of the old epoch held", late_clock));
      end
    end
    if (late_clock >= 0) late_clock++;
    old_presented[1] = old_presented[0];
    old_presented[0] = presented;

    regs_restart <= '0;
    if (late_restart_request) begin
      late_restart_request = 1'b0;
      late_clock = 0;
      regs_restart[RESTARTED] <= 1'b1;
      epochs[RESTARTED] = epochs[RESTARTED] + 1;
    end
    if (!restart_done && axis_tvalid && axis_tid == RESTARTED && rx_count > 20 &&
        svk_output_checker_pkg::complete_slots[RESTARTED] != 0) begin
      restart_done            <= 1'b1;
      restart_cycle           <= cycle;
      restart_number          <= rx_number;
      regs_restart[RESTARTED] <= 1'b1;
      epochs[RESTARTED] = epochs[RESTARTED] + 1;
    end
  end

  // ==========================================================================
  // Monitor and scoreboard
  // ==========================================================================
  int          rx_count;
  int          rx_carrier;
  int          rx_number;
  bit          rx_user;
  bit          stall_seen;
  logic [15:0] held;

  initial begin
    rx_count   = 0;
    stall_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (output_regs_delivered[carrier]) delivered_events[carrier]++;
        if (output_regs_dropped[carrier]) dropped_events[carrier]++;
      end
    end
    if (!rst_n && axis_tvalid) fail("TVALID in reset");
    if (rst_n && axis_tvalid && !axis_tready) begin
      stall_seen = 1'b1;
    end
    if (rst_n && axis_tvalid && axis_tready && burst_open) begin
      if (rx_count == 0 && burst_seen.size() == 0) burst_first_cycle = cycle;
      if (axis_tlast) begin
        burst_seen.push_back(int'(axis_tid));
        burst_last_cycle = cycle;
      end
    end
    if (rst_n && axis_tvalid && axis_tready) begin
      if (rx_count == 0) begin
        rx_carrier = int'(axis_tid);
        rx_user    = axis_tuser;
        if (axis_tdata != 8'h47) fail("byte 0 is not 0x47");
      end else begin
        if (int'(axis_tid) != rx_carrier) fail("TID changes inside a packet");
        if (axis_tuser != rx_user) fail("TUSER changes inside a packet");
        if (rx_count == 2) rx_number = int'(axis_tdata);
        if (rx_count == 3) rx_number += int'(axis_tdata) << 8;
        if (rx_count >= 4 && axis_tdata != packet_byte(rx_carrier, rx_number, rx_count)) begin
          fail($sformatf("carrier %0d packet %0d byte %0d corrupt", rx_carrier, rx_number, rx_count
               ));
        end
        if (rx_count == 1 && int'(axis_tdata) != rx_carrier) fail("packet under the wrong TID");
      end
      rx_count++;
      if (axis_tlast != (rx_count == PACKET_BYTES)) fail($sformatf("TLAST at byte %0d", rx_count));
      if (rx_count == PACKET_BYTES) begin
        rx_count = 0;
        finish_packet();
      end
    end
  end

  task automatic finish_packet();
    if (rx_number <= last_number[rx_carrier]) begin
      fail($sformatf(
           "carrier %0d packet %0d after %0d: duplicate or reordered",
           rx_carrier,
           rx_number,
           last_number[rx_carrier]
           ));
    end
    if (flag_of[rx_carrier][rx_number] != rx_user) fail("TUSER does not match the flag");
    if (rx_user && rx_carrier == POLICY) fail("uncorrectable packet sent despite drop policy");
    if (rx_carrier == RESTARTED && rx_number == OLD_NUMBER) begin
      fail("packet of the old epoch delivered after the late restart");
    end
    if (restart_done && rx_carrier == RESTARTED && rx_number < restart_number) begin
      fail("packet buffered before the restart was delivered after it");
    end
    last_number[rx_carrier] = rx_number;
    delivered[rx_carrier]++;
  endtask

  // Stability of a presented beat
  always @(posedge clk) begin
    if (rst_n && axis_tvalid && !axis_tready) begin
      held <= {axis_tdata, axis_tlast, axis_tid, axis_tuser, 2'b01};
    end else begin
      held <= '0;
    end
    if (rst_n && held[0] && (!axis_tvalid ||
        held[15:2] != {axis_tdata, axis_tlast, axis_tid, axis_tuser})) begin
      fail("beat changed while TREADY was low");
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    wait (source_done);
    draining = 1'b1;
    repeat (5000) @(posedge clk);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      int lost;
      lost = sent[carrier] - delivered[carrier] - policy_dropped[carrier] - dropped_events[carrier];
      $display("carrier %0d: sent %0d delivered %0d dropped %0d policy %0d other %0d", carrier,
               sent[carrier], delivered[carrier], dropped_events[carrier], policy_dropped[carrier],
               lost);
      if (delivered_events[carrier] != delivered[carrier]) fail("delivered count");
      // Only packets buffered at the restart or the reset may vanish uncounted
      if (carrier == RESTARTED) begin
        if (lost < 1 || lost > 1 + reset_allowance[carrier]) begin
          fail($sformatf("carrier %0d lost %0d around the restart", carrier, lost));
        end
      end else if (lost < 0 || lost > reset_allowance[carrier]) begin
        fail($sformatf("carrier %0d lost %0d packets uncounted", carrier, lost));
      end
      // The restarted carrier gets a burst faster than the bus and may drop
      if (carrier != STALLED && carrier != RESTARTED && dropped_events[carrier] != 0) begin
        fail($sformatf("carrier %0d dropped while its sink was ready", carrier));
      end
      if (!output_regs_idle[carrier]) fail("not idle at the end");
    end
    if (dropped_events[STALLED] == 0) fail("stalled carrier never dropped");
    if (!restart_done) fail("restart never happened");
    if (!late_restart_done || idle_checks != 2 * OLD_ITEMS - 1) begin
      fail($sformatf("late restart checked idle in %0d clocks", idle_checks));
    end
    if (!reset_done || !bus_busy_at_reset) fail("reset in mid-traffic never happened");
    if (!stall_seen) fail("TREADY never stalled a beat");
    if (bursts_checked != 2) fail("bursts not run");
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED output");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule

// ============================================================================
// svk_top_tb.sv : top-level testbench of svk_demod_top
// ============================================================================

`timescale 1ns / 1ps

module svk_top_tb
  import svk_pkg::*;
  import svk_top_scoreboard_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned INPUT_WIDTH  = 14,
  parameter int unsigned SOFT_WIDTH   = 4
);

  localparam real         CLOCK_PERIOD = 3.0;
  localparam real         SAMPLE_LEAD  = 0.1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT ports
  // --------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          adc_valid;
  logic signed [INPUT_WIDTH-1:0] adc_i;
  logic signed [INPUT_WIDTH-1:0] adc_q;
  logic                          apb_psel;
  logic                          apb_penable;
  logic                          apb_pwrite;
  logic [15:0]                   apb_paddr;
  logic [31:0]                   apb_pwdata;
  logic [3:0]                    apb_pstrb;
  logic [2:0]                    apb_pprot;
  logic [31:0]                   apb_prdata;
  logic                          apb_pready;
  logic                          apb_pslverr;
  logic                          axis_tvalid;
  logic                          axis_tready;
  logic [7:0]                    axis_tdata;
  logic                          axis_tlast;
  logic [CARRIER_BITS-1:0]       axis_tid;
  logic                          axis_tuser;
  logic [NUM_CARRIERS-1:0]       axis_carrier_ready;
  logic                          irq;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  svk_demod_top #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .INPUT_WIDTH (INPUT_WIDTH),
    .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .adc_valid         (adc_valid),
    .adc_i             (adc_i),
    .adc_q             (adc_q),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_prdata        (apb_prdata),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .axis_tvalid       (axis_tvalid),
    .axis_tready       (axis_tready),
    .axis_tdata        (axis_tdata),
    .axis_tlast        (axis_tlast),
    .axis_tid          (axis_tid),
    .axis_tuser        (axis_tuser),
    .axis_carrier_ready(axis_carrier_ready),
    .irq               (irq)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string                 test_dir;
  int                    results_fd;
  longint unsigned       cycle;
  longint unsigned       watchdog_limit;
  int unsigned           errors;
  string                 first_error;
  svk_carrier_scoreboard scoreboard[NUM_CARRIERS];

  function automatic void fail(string reason);
    errors++;
    if (first_error == "") first_error = reason;
    $display("[%0t] ERROR %s", $time, reason);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      fail($sformatf("watchdog expired at cycle %0d", cycle));
      finish_test();
    end
  end

  // --------------------------------------------------------------------------
  // ADC interface model
  // --------------------------------------------------------------------------
  int              adc_fd;
  bit              adc_running;
  bit              adc_exhausted;
  int unsigned     adc_gap_percent;
  longint unsigned adc_samples;

  // Inputs change on the falling edge so that they are stable at every rising edge.
  always @(negedge clk) begin
    logic [15:0] sample_i;
    logic [15:0] sample_q;
    if (adc_running && !adc_exhausted && $urandom_range(99) >= adc_gap_percent) begin
      if ($fscanf(adc_fd, "%h %h", sample_i, sample_q) == 2) begin
        adc_valid = 1'b1;
        adc_i     = sample_i[INPUT_WIDTH-1:0];
        adc_q     = sample_q[INPUT_WIDTH-1:0];
        adc_samples++;
      end else begin
        adc_exhausted = 1'b1;
        adc_valid     = 1'b0;
        $display("[%0t] adc: stimulus ends after %0d samples", $time, adc_samples);
      end
    end else begin
      adc_valid = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // AXI4-Stream sink
  // --------------------------------------------------------------------------
  int unsigned ready_percent;
  int unsigned stalls_per_100k;
  int unsigned stall_max;
  int unsigned stall_left;
  packet_t     rx_packet;
  int unsigned rx_count;
  bit          rx_tuser;
  int unsigned delivered[NUM_CARRIERS];
  int unsigned delivered_tuser[NUM_CARRIERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count = 0;
    end else if (axis_tvalid && axis_tready) begin
      if (rx_count < PACKET_BYTES) rx_packet[rx_count] = axis_tdata;
      if (rx_count == 0) rx_tuser = axis_tuser;
      rx_count++;
      if (axis_tlast) begin
        if (rx_count == PACKET_BYTES && 32'(axis_tid) < NUM_CARRIERS) begin
          delivered[axis_tid]++;
          if (rx_tuser) delivered_tuser[axis_tid]++;
          scoreboard[axis_tid].receive(rx_packet, rx_tuser);
          $fdisplay(results_fd, "rx %0d %0d %0b %0d %08h", axis_tid, cycle, rx_tuser,
                    scoreboard[axis_tid].last_index, packet_checksum(rx_packet));
        end else begin
          fail($sformatf("packet of %0d bytes on TID %0d", rx_count, axis_tid));
        end
        rx_count = 0;
      end
    end
  end

  // FNV-1a over the packet bytes, so that runs can compare flagged packets too
  function automatic logic [31:0] packet_checksum(packet_t packet);
    logic [31:0] hash;
    hash = 32'h811C_9DC5;
    for (int unsigned k = 0; k < PACKET_BYTES; k++) hash = (hash ^ 32'(packet[k])) * 32'h0100_0193;
    return hash;
  endfunction

  always @(negedge clk) begin
    if (stall_left != 0) begin
      stall_left--;
      axis_tready = 1'b0;
    end else if (stalls_per_100k != 0 && $urandom_range(99_999) < stalls_per_100k) begin
      stall_left  = $urandom_range(stall_max, stall_max / 4);
      axis_tready = 1'b0;
    end else begin
      axis_tready = $urandom_range(99) < ready_percent;
    end
  end

  // --------------------------------------------------------------------------
  // APB4 driver
  // --------------------------------------------------------------------------
  // Drives on the falling edge and samples just before the rising edge, so the
  // result does not depend on the order of processes at the edge.
  task automatic apb_transfer(input bit write, input logic [15:0] address,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output bit slverr, output int unsigned wait_states);
    if (!at_falling_edge) @(negedge clk);
    at_falling_edge = 1'b0;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = write ? wdata : $urandom;
    apb_pstrb   = 4'hF;
    apb_pprot   = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    wait_states = 0;
    forever begin
      #(CLOCK_PERIOD / 2 - SAMPLE_LEAD);
      if (apb_pready === 1'b1) break;
      wait_states++;
      @(negedge clk);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  // A transfer whose setup phase is the first cycle after rst_n rises has its
  // first access cycle while the block is still in reset, one wait state more.
  bit after_reset;
  bit at_falling_edge;

  task automatic check_waits(logic [15:0] address, int unsigned waits, int unsigned expected);
    if (after_reset) begin
      $fdisplay(results_fd, "first_access_waits %0d", waits);
      if (waits != expected + 1)
        fail($sformatf("apb 0x%04h after reset: %0d wait states, expected %0d", address,
                       waits, expected + 1));
      after_reset = 1'b0;
    end else if (waits != expected) begin
      fail($sformatf("apb 0x%04h: %0d wait states, expected %0d", address, waits, expected));
    end
  endtask

  task automatic apb_write(logic [15:0] address, logic [31:0] data, bit expect_error,
                           int unsigned expected_waits);
    logic [31:0] rdata;
    bit          slverr;
    int unsigned waits;
    apb_transfer(1'b1, address, data, rdata, slverr, waits);
    if (slverr !== expect_error)
      fail($sformatf("apb write 0x%04h = 0x%08h: PSLVERR %0b, expected %0b", address, data,
                     slverr, expect_error));
    check_waits(address, waits, expected_waits);
  endtask

  task automatic apb_read(logic [15:0] address, output logic [31:0] data, input bit expect_error);
    bit          slverr;
    int unsigned waits;
    apb_transfer(1'b0, address, 32'h0, data, slverr, waits);
    if (slverr !== expect_error)
      fail($sformatf("apb read 0x%04h: PSLVERR %0b, expected %0b", address, slverr,
                     expect_error));
    check_waits(address, waits, 1);
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Asserts rst_n between clock edges, as an asynchronous source would, and
  // releases it on a falling edge so that the next operation drives its setup
  // phase in the first cycle after the release.
  task automatic pulse_reset(int unsigned cycles);
    @(posedge clk);
    #(CLOCK_PERIOD * 0.3);
    rst_n       = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n       = 1'b1;
    after_reset = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) scoreboard[c].resync();
    $fdisplay(results_fd, "reset %0d", cycle);
    at_falling_edge = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Program interpreter
  // --------------------------------------------------------------------------
  function automatic bit parse_status(string word);
    return word == "ERROR";
  endfunction

  task automatic run_program(string path);
    int          fd;
    string       line;
    string       op;
    string       word;
    string       name;
    string       where;
    int          labelled_carrier;
    logic [31:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] rdata;
    longint      count;
    longint      limit;
    longint      start;
    int          fields;
    int          line_number;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      op = "";
      word = "OKAY";
      fields = $sscanf(line, "%s", op);
      if (fields < 1 || op.len() == 0 || op.substr(0, 0) == "#") continue;

      case (op)
        "write": begin
          fields = $sscanf(line, "%s %h %h %s %d", op, address, data, word, count);
          apb_write(address[15:0], data, parse_status(word), int'(count));
        end
        "read": begin
          fields = $sscanf(line, "%s %h %h %h %s", op, address, data, mask, word);

          // a read of a carrier register ends with the carrier and register name
          where = "";
          if ($sscanf(line, "%s %h %h %h %s %d %s", op, address, data, mask, word,
                      labelled_carrier, name) == 7)
            where = $sformatf("carrier %0d %s: ", labelled_carrier, name);

          apb_read(address[15:0], rdata, parse_status(word));
          if ((rdata & mask) !== (data & mask))
            fail($sformatf("%sapb read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h",
                           where, address[15:0], rdata, data, mask));
        end
        "poll": begin
          // an optional sixth field sets the poll interval, 64 cycles unless given
          int unsigned interval;
          int unsigned given;
          string       ignored;
          fields = $sscanf(line, "%s %h %h %h %d", op, address, data, mask, limit);
          interval = 64;
          if ($sscanf(line, "%s %h %h %h %d %d", ignored, address, data, mask, limit,
                      given) == 6)
            interval = given;

          // the scan fails as a whole on a line without the label
          where = "";
          if ($sscanf(line, "%s %h %h %h %d %d %d %s", ignored, address, data, mask, limit,
                      given, labelled_carrier, name) == 8)
            where = $sformatf("carrier %0d %s: ", labelled_carrier, name);

          start = longint'(cycle);
          forever begin
            apb_read(address[15:0], rdata, 1'b0);
            if ((rdata & mask) === (data & mask)) break;
            if (longint'(cycle) - start > limit) begin
              fail($sformatf("%spoll 0x%04h: 0x%08h after %0d cycles, waiting for 0x%08h/0x%08h",
                             where, address[15:0], rdata, limit, data, mask));
              break;
            end
            repeat (interval) @(posedge clk);
          end
        end
        "capture": begin
          fields = $sscanf(line, "%s %h %s", op, address, name);
          apb_read(address[15:0], rdata, 1'b0);
          $fdisplay(results_fd, "capture %s 0x%08h %0d", name, rdata, cycle);
        end
        "mer_windows": begin
          // Records count consecutive MER windows. The value latched when the
          // step starts is a baseline, and the first change closes a window that
          // began before the step, so it is skipped.
          logic [31:0] error_first;
          logic [31:0] error_again;
          logic [31:0] signal;
          logic [31:0] error_last;
          int          seen;
          int          mer_carrier;
          fields = $sscanf(line, "%s %h %h %d %d %d", op, address, mask, count, limit,
                           mer_carrier);
          start = longint'(cycle);
          seen  = -1;
          apb_read(address[15:0], error_last, 1'b0);
          while (seen < int'(count) && longint'(cycle) - start <= limit) begin
            apb_read(address[15:0], error_first, 1'b0);
            apb_read(mask[15:0], signal, 1'b0);
            apb_read(address[15:0], error_again, 1'b0);
            if (error_first == error_again && error_first != error_last) begin
              if (seen >= 0) $fdisplay(results_fd, "mer_window %0d 0x%08h 0x%08h %0d %0d", seen,
                                       error_first, signal, cycle, mer_carrier);
              seen++;
              error_last = error_first;
            end
            repeat (2000) @(posedge clk);
          end
          if (seen < int'(count))
            fail($sformatf("%0d of %0d MER windows within %0d cycles", seen < 0 ? 0 : seen,
                           count, limit));
        end
        "build": begin
          int carriers;
          int input_width;
          int soft_width;
          fields = $sscanf(line, "%s %d %d %d", op, carriers, input_width, soft_width);
          if (carriers != int'(NUM_CARRIERS) || input_width != int'(INPUT_WIDTH) ||
              soft_width != int'(SOFT_WIDTH))
            fail($sformatf("scenario for build %0d_%0d_%0d run on build %0d_%0d_%0d", carriers,
                           input_width, soft_width, NUM_CARRIERS, INPUT_WIDTH, SOFT_WIDTH));
        end
        "irq_expect": begin
          // irq is registered, so it follows a register change one clock later
          fields = $sscanf(line, "%s %d", op, data);
          repeat (2) @(posedge clk);
          @(negedge clk);
          at_falling_edge = 1'b1;
          $fdisplay(results_fd, "irq %0b expected %0d %0d", irq, data, cycle);
          if (irq !== data[0])
            fail($sformatf("irq %0b, expected %0d", irq, data[0]));
        end
        "count_check": begin
          // A packet that completes during the read may or may not be counted
          // yet, so the value must lie between the counts before and after.
          int unsigned count_before;
          int unsigned count_after;
          fields = $sscanf(line, "%s %h %d %s", op, address, data, name);
          count_before = (name == "tuser") ? delivered_tuser[data] : delivered[data];
          apb_read(address[15:0], rdata, 1'b0);
          count_after = (name == "tuser") ? delivered_tuser[data] : delivered[data];
          $fdisplay(results_fd, "count %0d %s 0x%08h %0d %0d %0d", data, name, rdata, count_before,
                    count_after, cycle);
          if (rdata + 1 < count_before || rdata > count_after)
            fail($sformatf("carrier %0d: %s counter 0x%08h, testbench saw %0d to %0d", data,
                           name, rdata, count_before, count_after));
        end
        "expect_tuser": begin
          fields = $sscanf(line, "%s %d %s", op, address, name);
          scoreboard[address].load_tuser({test_dir, "/", name});
        end
        "wait": begin
          fields = $sscanf(line, "%s %d", op, count);
          repeat (count) @(posedge clk);
        end
        "at_cycle": begin
          // the next operation starts at a planned cycle, the same in every run
          fields = $sscanf(line, "%s %d", op, count);
          if (longint'(cycle) > count)
            fail($sformatf("program line %0d: cycle %0d already past at %0d", line_number,
                           count, cycle));
          while (longint'(cycle) < count) @(posedge clk);
          at_falling_edge = 1'b0;
        end
        "mark": begin
          fields = $sscanf(line, "%s %s", op, name);
          $fdisplay(results_fd, "mark %s %0d", name, cycle);
        end
        "event_count": begin
          // Counts the events of one carrier over a span of cycles, each bit of
          // the mask on its own. A pending bit is counted and cleared by W1C at
          // every poll, so events of one kind must be more than a poll apart.
          int unsigned event_counts[32];
          int unsigned waits;
          fields = $sscanf(line, "%s %h %h %d %d %s", op, address, mask, limit, waits, name);
          foreach (event_counts[k]) event_counts[k] = 0;
          start = longint'(cycle);
          while (longint'(cycle) - start <= limit) begin
            apb_read(address[15:0], rdata, 1'b0);
            for (int unsigned k = 0; k < 32; k++) begin
              if (mask[k] && rdata[k]) event_counts[k]++;
            end
            if ((rdata & mask) != 0) apb_write(address[15:0], rdata & mask, 1'b0, waits);
            repeat (64) @(posedge clk);
          end
          for (int unsigned k = 0; k < 32; k++) begin
            if (mask[k]) $fdisplay(results_fd, "event_count %s %0d %0d %0d", name, k,
                                   event_counts[k], cycle);
          end
        end
        "event_trace": begin
          // As event_count, with one record per event seen and the cycle of
          // its poll, so that an event can be timed against a stimulus step
          int unsigned waits;
          fields = $sscanf(line, "%s %h %h %d %d %s", op, address, mask, limit, waits, name);
          start = longint'(cycle);
          while (longint'(cycle) - start <= limit) begin
            apb_read(address[15:0], rdata, 1'b0);
            for (int unsigned k = 0; k < 32; k++) begin
              if (mask[k] && rdata[k])
                $fdisplay(results_fd, "event_time %s %0d %0d", name, k, cycle);
            end
            if ((rdata & mask) != 0) apb_write(address[15:0], rdata & mask, 1'b0, waits);
            repeat (16) @(posedge clk);
          end
          $fdisplay(results_fd, "event_trace_end %s %0d", name, cycle);
        end
        "budget": begin
          fields = $sscanf(line, "%s %d", op, count);
          watchdog_limit = cycle + longint'(count);
          $display("[%0t] watchdog at cycle %0d", $time, watchdog_limit);
        end
        "packets": begin
          // the limit is an absolute cycle, so later steps still have time to run
          fields = $sscanf(line, "%s %d %d %d", op, address, count, limit);
          while (scoreboard[address].good_aligned < count &&
                 scoreboard[address].errors == 0 &&
                 longint'(cycle) < limit)
            @(posedge clk);
          $fdisplay(results_fd, "packets %0d %0d %0d", address,
                    scoreboard[address].good_aligned, cycle);
          if (scoreboard[address].good_aligned < count)
            fail($sformatf("carrier %0d: %0d of %0d packets after lock by cycle %0d",
                           address, scoreboard[address].good_aligned, count, limit));
          else
            $display("[%0t] carrier %0d: %0d packets after lock at cycle %0d", $time,
                     address, count, cycle);
        end
        "packets_more": begin
          // count more good packets from now on, up to an absolute cycle
          int unsigned good_before;
          fields = $sscanf(line, "%s %d %d %d", op, address, count, limit);
          good_before = scoreboard[address].good_aligned;
          while (scoreboard[address].good_aligned < good_before + count &&
                 scoreboard[address].errors == 0 &&
                 longint'(cycle) < limit)
            @(posedge clk);
          $fdisplay(results_fd, "packets_more %0d %0d %0d %0d", address, good_before,
                    scoreboard[address].good_aligned, cycle);
          if (scoreboard[address].good_aligned < good_before + count)
            fail($sformatf("carrier %0d: %0d of %0d packets after cycle %0d by cycle %0d",
                           address, scoreboard[address].good_aligned - good_before, count,
                           cycle, limit));
        end
        "expect": begin
          fields = $sscanf(line, "%s %d %s", op, address, name);
          scoreboard[address].expected.delete();
          scoreboard[address].resync();
          scoreboard[address].load({test_dir, "/", name});
        end
        "identical": begin
          fields = $sscanf(line, "%s %d %d", op, address, data);
          scoreboard[address].identical = data[0];
        end
        "gaps": begin
          fields = $sscanf(line, "%s %d", op, address);
          scoreboard[address].gaps_allowed = 1'b1;
        end
        "resync": begin
          fields = $sscanf(line, "%s %d", op, address);
          scoreboard[address].resync();
        end
        "sink": begin
          fields = $sscanf(line, "%s %d %d %d", op, ready_percent, stalls_per_100k, stall_max);
        end
        "carrier_ready": begin
          fields = $sscanf(line, "%s %h", op, data);
          @(negedge clk);
          axis_carrier_ready = data[NUM_CARRIERS-1:0];
        end
        "adc_gap": begin
          fields = $sscanf(line, "%s %d", op, adc_gap_percent);
        end
        "reset": begin
          fields = $sscanf(line, "%s %d", op, count);
          pulse_reset(int'(count));
        end
        "reset_in_packet": begin
          fields = $sscanf(line, "%s %d %d", op, count, limit);
          start = longint'(cycle);
          while (!(axis_tvalid && rx_count > 16) && longint'(cycle) - start <= limit)
            @(posedge clk);
          if (!(axis_tvalid && rx_count > 16))
            fail("no packet in flight for the reset");
          pulse_reset(int'(count));
        end
        "finish": begin
          break;
        end
        default: fail($sformatf("program line %0d: unknown operation '%s'", line_number, op));
      endcase
      if (fields < 2 && op != "finish")
        fail($sformatf("program line %0d: malformed '%s'", line_number, line));
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic finish_test();
    $fdisplay(results_fd, "testbench_errors %0d", errors);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (scoreboard[c].errors != 0) begin
        $fdisplay(results_fd, "scoreboard_errors %0d %0d %s", c, scoreboard[c].errors,
                  scoreboard[c].first_error);
        errors += scoreboard[c].errors;
        if (first_error == "")
          first_error = $sformatf("carrier %0d: %s", c, scoreboard[c].first_error);
      end
      if (delivered[c] != 0) begin
        $fdisplay(results_fd, "delivered %0d %0d good %0d aligned %0d tuser_before_lock %0d",
                  c, delivered[c], scoreboard[c].good_total, scoreboard[c].good_aligned,
                  scoreboard[c].bad_before_lock);
        $fdisplay(results_fd, "span %0d %0d %0d %0d %0d", c, scoreboard[c].first_index,
                  scoreboard[c].next_index, scoreboard[c].tuser_seen, delivered_tuser[c]);
        if (scoreboard[c].gaps_allowed)
          $fdisplay(results_fd, "gaps %0d %0d %0d %0d %0d", c, scoreboard[c].flagged,
                    scoreboard[c].skipped, scoreboard[c].lost, scoreboard[c].extra);
      end
    end
    $fdisplay(results_fd, "cycles %0d", cycle);
    $fdisplay(results_fd, "adc_samples %0d", adc_samples);
    if (errors == 0) begin
      $fdisplay(results_fd, "sim PASSED");
      $display("SIM PASSED after %0d cycles", cycle);
    end else begin
      $fdisplay(results_fd, "sim FAILED %s", first_error);
      $display("TEST FAILED %s (%0d errors, cycle %0d)", first_error, errors, cycle);
    end
    $fclose(results_fd);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    cycle          = 0;
    errors         = 0;
    first_error    = "";
    watchdog_limit = 64'd2_000_000;
    adc_running    = 1'b0;
    adc_exhausted  = 1'b0;
    adc_samples    = 0;
    adc_gap_percent = 0;
    ready_percent  = 100;
    stalls_per_100k = 0;
    stall_max      = 1000;
    stall_left     = 0;
    rx_count       = 0;
    after_reset    = 1'b0;
    at_falling_edge = 1'b0;

    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      scoreboard[c] = new(c);
      delivered[c]  = 0;
      delivered_tuser[c] = 0;
    end
    results_fd = $fopen({test_dir, "/results.txt"}, "w");
    adc_fd     = $fopen({test_dir, "/stimulus.txt"}, "r");
    if (adc_fd == 0) fail("cannot open stimulus.txt");

    // a falling edge on rst_n, so that asynchronous resets act before the first clock
    rst_n              = 1'b1;
    adc_valid          = 1'b0;
    adc_i              = '0;
    adc_q              = '0;
    apb_psel           = 1'b0;
    apb_penable        = 1'b0;
    apb_pwrite         = 1'b0;
    apb_paddr          = '0;
    apb_pwdata         = '0;
    apb_pstrb          = '0;
    apb_pprot          = '0;
    axis_tready        = 1'b0;
    axis_carrier_ready = '1;
    #(CLOCK_PERIOD / 10);
    rst_n              = 1'b0;

    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n           = 1'b1;
    after_reset     = 1'b1;
    at_falling_edge = 1'b1;
    adc_running = 1'b1;
    run_program({test_dir, "/program.txt"});
    finish_test();
  end

endmodule

// ----------------------------------------------------------------------------
// Protocol checkers bound into the DUT
// ----------------------------------------------------------------------------
bind svk_demod_top svk_top_apb_checker u_top_apb_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .apb_psel   (apb_psel),
  .apb_penable(apb_penable),
  .apb_pwrite (apb_pwrite),
  .apb_paddr  (apb_paddr),
  .apb_pwdata (apb_pwdata),
  .apb_pstrb  (apb_pstrb),
  .apb_prdata (apb_prdata),
  .apb_pready (apb_pready),
  .apb_pslverr(apb_pslverr)
);

bind svk_demod_top svk_top_axis_checker #(
  .NUM_CARRIERS(NUM_CARRIERS),
  .CARRIER_BITS(svk_pkg::CARRIER_BITS),
  .PACKET_BYTES(svk_pkg::PACKET_BYTES)
) u_top_axis_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .axis_tvalid       (axis_tvalid),
  .axis_tready       (axis_tready),
  .axis_tdata        (axis_tdata),
  .axis_tlast        (axis_tlast),
  .axis_tid          (axis_tid),
  .axis_tuser        (axis_tuser),
  .axis_carrier_ready(axis_carrier_ready)
);

// requests of an earlier preload, recorded for the verdict
bind svk_acq svk_top_acq_monitor #(
  .NUM_CARRIERS(NUM_CARRIERS)
) u_top_acq_monitor (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .regs_restart               (regs_restart),
  .carrier_acq_request        (carrier_acq_request),
  .carrier_acq_request_parity (carrier_acq_request_parity),
  .resolver_acq_request       (resolver_acq_request),
  .resolver_acq_request_parity(resolver_acq_request_parity),
  .carrier_acq_preloaded      (carrier_acq_preloaded)
);

// held clocks of the handshakes between the symbol-rate units, for the verdict
bind svk_timing svk_top_hold_monitor #(
  .NAME("engine_timing")
) u_top_hold_engine_timing (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(engine_timing_valid),
  .ready(engine_timing_ready)
);

bind svk_carrier svk_top_hold_monitor #(
  .NAME("timing_carrier")
) u_top_hold_timing_carrier (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(timing_carrier_valid),
  .ready(timing_carrier_ready)
);

bind svk_resolver svk_top_hold_monitor #(
  .NAME("carrier_resolver")
) u_top_hold_carrier_resolver (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(carrier_resolver_valid),
  .ready(carrier_resolver_ready)
);

bind svk_resolver svk_top_hold_monitor #(
  .NAME("resolver_viterbi")
) u_top_hold_resolver_viterbi (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(resolver_viterbi_valid),
  .ready(resolver_viterbi_ready)
);

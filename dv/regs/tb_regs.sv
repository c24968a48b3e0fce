// ============================================================================
// tb_regs.sv : svk_regs testbench, replays an operation list and logs outputs
// ============================================================================

module tb_regs
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned INPUT_WIDTH  = 14,
    parameter int unsigned SOFT_WIDTH   = 4
);

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned APB_TIMEOUT = 1000;

  logic                                         clk;
  logic                                         rst_n;
  logic                                         apb_psel;
  logic                                         apb_penable;
  logic                                         apb_pwrite;
  logic                [            15:0]       apb_paddr;
  logic                [            31:0]       apb_pwdata;
  logic                [             3:0]       apb_pstrb;
  logic                [             2:0]       apb_pprot;
  logic                [            31:0]       apb_prdata;
  logic                                         apb_pready;
  logic                                         apb_pslverr;
  svk_carrier_config_t [NUM_CARRIERS-1:0]       regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0]       regs_state;
  logic                [NUM_CARRIERS-1:0]       regs_restart;
  logic                [NUM_CARRIERS-1:0]       regs_acq_request;
  logic                                         regs_engine_coef_valid;
  svk_coef_address_t                            regs_engine_coef_address;
  logic                [  COEF_WIDTH-1:0]       regs_engine_coef_data;
  logic                                         regs_engine_norm_valid;
  svk_carrier_t                                 regs_engine_norm_carrier;
  logic                                         engine_regs_norm_valid;
  svk_carrier_t                                 engine_regs_norm_carrier;
  logic                                         engine_regs_norm_error;
  logic                [NUM_CARRIERS-1:0]       engine_regs_overrun;
  logic                                         acq_regs_result_valid;
  svk_acq_result_t                              acq_regs_result;
  logic                                         acq_regs_busy;
  svk_carrier_t                                 acq_regs_carrier;
  logic                [NUM_CARRIERS-1:0]       carrier_regs_lock;
  logic                [NUM_CARRIERS-1:0]       carrier_regs_lock_lost;
  logic                [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error;
  logic                [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal;
  logic                [NUM_CARRIERS-1:0][15:0] carrier_regs_noise;
  logic                [NUM_CARRIERS-1:0]       resolver_regs_lock;
  logic                [NUM_CARRIERS-1:0]       resolver_regs_held;
  logic                [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis;
  logic                [NUM_CARRIERS-1:0]       resolver_regs_slip;
  logic                [NUM_CARRIERS-1:0]       resolver_regs_timeout;
  logic                [NUM_CARRIERS-1:0]       framer_regs_lock;
  logic                [NUM_CARRIERS-1:0]       framer_regs_sync_loss;
  logic                [NUM_CARRIERS-1:0]       framer_regs_polarity_slip;
  logic                [NUM_CARRIERS-1:0]       framer_regs_hunt_overflow;
  logic                                         rs_regs_corrected_valid;
  svk_count_event_t                             rs_regs_corrected;
  logic                [NUM_CARRIERS-1:0]       rs_regs_uncorrectable;
  logic                [NUM_CARRIERS-1:0]       output_regs_delivered;
  logic                [NUM_CARRIERS-1:0]       output_regs_dropped;
  logic                [NUM_CARRIERS-1:0]       units_regs_idle;
  logic                                         burst_regs_status_valid;
  svk_burst_status_t                            burst_regs_status;
  svk_burst_state_e    [NUM_CARRIERS-1:0]       timing_regs_burst_state;
  logic                [NUM_CARRIERS-1:0]       carrier_regs_burst_abandoned;
  logic                [NUM_CARRIERS-1:0]       carrier_regs_burst_confirmed;
  logic                [NUM_CARRIERS-1:0]       framer_regs_sync_error;
  logic                                         irq;

  // Each carrier's idle level is carried by one unit input in turn, so every
  // input of the AND in the register file is exercised
  localparam int unsigned UNITS = 10;

  logic [UNITS-1:0][NUM_CARRIERS-1:0] unit_idle;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        unit_idle[unit][carrier] = (carrier % UNITS == unit) ? units_regs_idle[carrier] : 1'b1;
      end
    end
  end

  svk_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .INPUT_WIDTH (INPUT_WIDTH),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .regs_config              (regs_config),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .regs_acq_request         (regs_acq_request),
      .regs_engine_coef_valid   (regs_engine_coef_valid),
      .regs_engine_coef_address (regs_engine_coef_address),
      .regs_engine_coef_data    (regs_engine_coef_data),
      .regs_engine_norm_valid   (regs_engine_norm_valid),
      .regs_engine_norm_carrier (regs_engine_norm_carrier),
      .engine_regs_norm_valid   (engine_regs_norm_valid),
      .engine_regs_norm_carrier (engine_regs_norm_carrier),
      .engine_regs_norm_error   (engine_regs_norm_error),
      .engine_regs_overrun      (engine_regs_overrun),
      .acq_regs_result_valid    (acq_regs_result_valid),
      .acq_regs_result          (acq_regs_result),
      .acq_regs_busy            (acq_regs_busy),
      .acq_regs_carrier         (acq_regs_carrier),
      .carrier_regs_lock        (carrier_regs_lock),
      .carrier_regs_lock_lost   (carrier_regs_lock_lost),
      .carrier_regs_mer_error   (carrier_regs_mer_error),
      .carrier_regs_mer_signal  (carrier_regs_mer_signal),
      .carrier_regs_noise       (carrier_regs_noise),
      .resolver_regs_lock       (resolver_regs_lock),
      .resolver_regs_held       (resolver_regs_held),
      .resolver_regs_hypothesis (resolver_regs_hypothesis),
      .resolver_regs_slip       (resolver_regs_slip),
      .resolver_regs_timeout    (resolver_regs_timeout),
      .framer_regs_lock         (framer_regs_lock),
      .framer_regs_sync_loss    (framer_regs_sync_loss),
      .framer_regs_polarity_slip(framer_regs_polarity_slip),
      .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
      .rs_regs_corrected_valid  (rs_regs_corrected_valid),
      .rs_regs_corrected        (rs_regs_corrected),
      .rs_regs_uncorrectable    (rs_regs_uncorrectable),
      .output_regs_delivered    (output_regs_delivered),
      .output_regs_dropped      (output_regs_dropped),
      .engine_regs_idle         (unit_idle[0]),
      .timing_regs_idle         (unit_idle[1]),
      .acq_regs_idle            (unit_idle[2]),
      .carrier_regs_idle        (unit_idle[3]),
      .resolver_regs_idle       (unit_idle[4]),
      .viterbi_regs_idle        (unit_idle[5]),
      .framer_regs_idle         (unit_idle[6]),
      .rs_regs_idle             (unit_idle[7]),
      .output_regs_idle         (unit_idle[8]),
      .burst_regs_status_valid  (burst_regs_status_valid),
      .burst_regs_status        (burst_regs_status),
      .burst_regs_idle          (unit_idle[9]),
      .timing_regs_burst_state  (timing_regs_burst_state),
      .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
      .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed),
      .framer_regs_sync_error   (framer_regs_sync_error),
      .irq                      (irq)
  );

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================
  int unsigned raw_cycle = 0;
  int unsigned release_cycle;
  int unsigned cycle;
  int          log_file;
  int          op_file;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign cycle = raw_cycle - release_cycle;

  always @(posedge clk) begin
    raw_cycle <= raw_cycle + 1;
    if (raw_cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED watchdog at cycle %0d", raw_cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Output log, sampled in the middle of each cycle
  // ==========================================================================
  svk_carrier_config_t [NUM_CARRIERS-1:0] config_seen;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] state_seen;
  logic                                   irq_seen;
  logic                                   log_enable;

  // Sampled 2 ns after the falling edge so that the drive of that edge has settled
  always @(negedge clk) begin
    #2;
    if (log_enable && rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (regs_restart[c]) begin
          $fdisplay(log_file, "RESTART %0d %0d %0d %0d %h", cycle, c, regs_state[c].enable,
                    regs_state[c].epoch, regs_config[c]);
        end else if ((regs_state[c] != state_seen[c]) || (regs_config[c] != config_seen[c])) begin
          $fdisplay(log_file, "CHANGE %0d %0d %0d %0d %h", cycle, c, regs_state[c].enable,
                    regs_state[c].epoch, regs_config[c]);
        end
      end
      if (regs_acq_request != '0) begin
        $fdisplay(log_file, "ACQREQ %0d %h", cycle, regs_acq_request);
      end
      if (regs_engine_norm_valid) begin
        $fdisplay(log_file, "NORMREQ %0d %0d", cycle, regs_engine_norm_carrier);
      end
      if (regs_engine_coef_valid) begin
        $fdisplay(log_file, "COEF %0d %0d %0d %0d %h", cycle, regs_engine_coef_address.carrier,
                  regs_engine_coef_address.bank, regs_engine_coef_address.index,
                  regs_engine_coef_data);
      end
      if (irq != irq_seen) begin
        $fdisplay(log_file, "IRQ %0d %0d", cycle, irq);
      end
    end
    config_seen = regs_config;
    state_seen  = regs_state;
    irq_seen    = irq;
  end

  // ==========================================================================
  // Input drive, every change at the falling edge
  // ==========================================================================
  task automatic clear_pulses();
    engine_regs_norm_valid    = 1'b0;
    engine_regs_norm_carrier  = '0;
    engine_regs_norm_error    = 1'b0;
    engine_regs_overrun       = '0;
    acq_regs_result_valid     = 1'b0;
    acq_regs_result           = '0;
    carrier_regs_lock_lost    = '0;
    resolver_regs_slip        = '0;
    resolver_regs_timeout     = '0;
    framer_regs_sync_loss     = '0;
    framer_regs_polarity_slip = '0;
    framer_regs_hunt_overflow = '0;
    rs_regs_corrected_valid   = 1'b0;
    rs_regs_corrected         = '0;
    rs_regs_uncorrectable     = '0;
    output_regs_delivered     = '0;
    output_regs_dropped       = '0;
    burst_regs_status_valid   = 1'b0;
    burst_regs_status         = '0;
    carrier_regs_burst_abandoned = '0;
    carrier_regs_burst_confirmed = '0;
    framer_regs_sync_error    = '0;
  endtask

  task automatic clear_levels();
    acq_regs_busy            = 1'b0;
    acq_regs_carrier         = '0;
    carrier_regs_lock        = '0;
    carrier_regs_mer_error   = '0;
    carrier_regs_mer_signal  = '0;
    carrier_regs_noise       = '0;
    resolver_regs_lock       = '0;
    resolver_regs_held       = '0;
    resolver_regs_hypothesis = '0;
    framer_regs_lock         = '0;
    units_regs_idle          = '1;
    timing_regs_burst_state  = '{default: BURST_WAITING};
  endtask

  task automatic apb_idle();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = 16'(~0);
    apb_pwdata  = $urandom;
    apb_pstrb   = 4'h0;
    apb_pprot   = 3'(~0);
  endtask

  // One pulse field of an operation line: name then values
  task automatic apply_pulse(string name, int a, int b, int c, int d);
    case (name)
      "ov": engine_regs_overrun = NUM_CARRIERS'(a);
      "ll": carrier_regs_lock_lost = NUM_CARRIERS'(a);
      "sl": resolver_regs_slip = NUM_CARRIERS'(a);
      "rt": resolver_regs_timeout = NUM_CARRIERS'(a);
      "ps": framer_regs_polarity_slip = NUM_CARRIERS'(a);
      "sy": framer_regs_sync_loss = NUM_CARRIERS'(a);
      "un": rs_regs_uncorrectable = NUM_CARRIERS'(a);
      "de": output_regs_delivered = NUM_CARRIERS'(a);
      "dr": output_regs_dropped = NUM_CARRIERS'(a);
      "ho": framer_regs_hunt_overflow = NUM_CARRIERS'(a);
      "ab": carrier_regs_burst_abandoned = NUM_CARRIERS'(a);
      "cf": carrier_regs_burst_confirmed = NUM_CARRIERS'(a);
      "se": framer_regs_sync_error = NUM_CARRIERS'(a);
      // carrier, metric with on_time at bit 16, frequency, offset
      "bs": begin
        burst_regs_status_valid   = 1'b1;
        burst_regs_status.carrier = svk_carrier_t'(a);
        burst_regs_status.metric  = BURST_METRIC_WIDTH'(b);
        burst_regs_status.on_time = b[16];
        burst_regs_status.frequency = PHASE_WIDTH'(c);
        burst_regs_status.offset  = BURST_OFFSET_WIDTH'(d);
      end
      "co": begin
        rs_regs_corrected_valid   = 1'b1;
        rs_regs_corrected.carrier = svk_carrier_t'(a);
        rs_regs_corrected.count   = 4'(b);
      end
      "no": begin
        engine_regs_norm_valid   = 1'b1;
        engine_regs_norm_carrier = svk_carrier_t'(a);
        engine_regs_norm_error   = b[0];
      end
      "aq": begin
        acq_regs_result_valid     = 1'b1;
        acq_regs_result.carrier   = svk_carrier_t'(a);
        acq_regs_result.bin       = BIN_WIDTH'(b);
        acq_regs_result.frequency = 32'(c);
      end
      default: begin
        $display("TEST FAILED unknown pulse %s", name);
        $fatal(1);
      end
    endcase
  endtask

  task automatic apply_level(string name, int a, int b, int c);
    case (name)
      "idle":  units_regs_idle = NUM_CARRIERS'(a);
      "lock":  carrier_regs_lock = NUM_CARRIERS'(a);
      "rlock": resolver_regs_lock = NUM_CARRIERS'(a);
      "hlock": resolver_regs_held = NUM_CARRIERS'(a);
      "flock": framer_regs_lock = NUM_CARRIERS'(a);
      "abusy": begin
        acq_regs_busy    = a[0];
        acq_regs_carrier = svk_carrier_t'(b);
      end
      "hyp":   resolver_regs_hypothesis[a] = HYPOTHESIS_BITS'(b);
      "mer": begin
        carrier_regs_mer_error[a]  = 32'(b);
        carrier_regs_mer_signal[a] = 32'(c);
      end
      "noise": carrier_regs_noise[a] = 16'(b);
      "bstate": timing_regs_burst_state[a] = svk_burst_state_e'(b);
      default: begin
        $display("TEST FAILED unknown level %s", name);
        $fatal(1);
      end
    endcase
  endtask

  // Reads the pulse list that ends an operation line and drives it
  task automatic drive_pulse_list(int count);
    string name;
    int    a;
    int    b;
    int    c;
    int    d;
    for (int i = 0; i < count; i++) begin
      void'($fscanf(op_file, " %s %d %d %d %d", name, a, b, c, d));
      apply_pulse(name, a, b, c, d);
    end
  endtask

  // APB transfer with optional pulses in its completion clock
  task automatic apb_transfer(bit write, int address, int data, int strobe, int pulse_count);
    int unsigned waits;
    string       names [4];
    int          values[4] [4];
    for (int i = 0; i < pulse_count; i++) begin
      void'($fscanf(
          op_file,
          " %s %d %d %d %d",
          names[i],
          values[i][0],
          values[i][1],
          values[i][2],
          values[i][3]
      ));
    end
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = 16'(address);
    apb_pwdata  = write ? 32'(data) : $urandom;
    apb_pstrb   = write ? 4'(strobe) : 4'h0;
    apb_pprot   = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    waits       = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > APB_TIMEOUT) begin
        $display("TEST FAILED APB transfer to %h never completed", address);
        $fatal(1);
      end
    end
    for (int i = 0; i < pulse_count; i++) begin
      apply_pulse(names[i], values[i][0], values[i][1], values[i][2], values[i][3]);
    end
    $fdisplay(log_file, "APB %0d %0d %04h %08h %08h %0d %0d", cycle, write, 16'(address),
              write ? 32'(data) : 32'h0, apb_prdata, apb_pslverr, waits);
    @(negedge clk);
    clear_pulses();
    apb_idle();
  endtask

  // ==========================================================================
  // Counter preset through the hierarchy
  // ==========================================================================
  // The preset is written to one counter of every carrier, so nothing of the
  // design is read back here.
  logic [NUM_CARRIERS-1:0][31:0] force_value;

  task automatic force_counter(int counter, logic [31:0] value);
    force_value = {NUM_CARRIERS{value}};
    case (counter)
      0: force u_dut.u_events.g_counter[0].count_q = force_value;
      1: force u_dut.u_events.g_counter[1].count_q = force_value;
      2: force u_dut.u_events.g_counter[2].count_q = force_value;
      3: force u_dut.u_events.g_counter[3].count_q = force_value;
      4: force u_dut.u_events.g_counter[4].count_q = force_value;
      5: force u_dut.u_events.g_counter[5].count_q = force_value;
      6: force u_dut.u_events.g_counter[6].count_q = force_value;
      7: force u_dut.u_events.g_counter[7].count_q = force_value;
      8: force u_dut.u_events.g_counter[8].count_q = force_value;
      9: force u_dut.u_events.g_counter[9].count_q = force_value;
      10: force u_dut.u_events.g_counter[10].count_q = force_value;
      11: force u_dut.u_events.g_counter[11].count_q = force_value;
      12: force u_dut.u_events.g_counter[12].count_q = force_value;
      13: force u_dut.u_events.g_counter[13].count_q = force_value;
      default: force u_dut.u_events.g_counter[14].count_q = force_value;
    endcase
  endtask

  task automatic release_counter(int counter);
    case (counter)
      0: release u_dut.u_events.g_counter[0].count_q;
      1: release u_dut.u_events.g_counter[1].count_q;
      2: release u_dut.u_events.g_counter[2].count_q;
      3: release u_dut.u_events.g_counter[3].count_q;
      4: release u_dut.u_events.g_counter[4].count_q;
      5: release u_dut.u_events.g_counter[5].count_q;
      6: release u_dut.u_events.g_counter[6].count_q;
      7: release u_dut.u_events.g_counter[7].count_q;
      8: release u_dut.u_events.g_counter[8].count_q;
      9: release u_dut.u_events.g_counter[9].count_q;
      10: release u_dut.u_events.g_counter[10].count_q;
      11: release u_dut.u_events.g_counter[11].count_q;
      12: release u_dut.u_events.g_counter[12].count_q;
      13: release u_dut.u_events.g_counter[13].count_q;
      default: release u_dut.u_events.g_counter[14].count_q;
    endcase
  endtask

  // ==========================================================================
  // Operation list
  // ==========================================================================
  initial begin
    string op_name;
    string op_path;
    string log_path;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;

    if (!$value$plusargs("ops=%s", op_path)) op_path = "ops.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "sim.log";
    op_file  = $fopen(op_path, "r");
    log_file = $fopen(log_path, "w");
    if (op_file == 0) begin
      $display("TEST FAILED cannot open %s", op_path);
      $fatal(1);
    end

    release_cycle = 0;
    log_enable    = 1'b0;
    rst_n         = 1'b1;
    #1 rst_n = 1'b0;
    clear_pulses();
    clear_levels();
    apb_idle();

    while ($fscanf(
        op_file, " %s", op_name
    ) == 1) begin
      case (op_name)
        // Reset low for a clocks, cycle count restarts at release
        "RESET": begin
          void'($fscanf(op_file, " %d", a));
          @(negedge clk);
          #1 rst_n = 1'b0;
          apb_idle();
          clear_pulses();
          repeat (a) @(negedge clk);
          rst_n         = 1'b1;
          release_cycle = raw_cycle;
          log_enable    = 1'b1;
          $fdisplay(log_file, "RELEASE");
        end
        // Reset with a read whose setup is in the last reset clock
        "RESETREAD": begin
          void'($fscanf(op_file, " %d %h", a, b));
          @(negedge clk);
          #1 rst_n = 1'b0;
          apb_idle();
          clear_pulses();
          repeat (a - 1) @(negedge clk);
          apb_psel   = 1'b1;
          apb_pwrite = 1'b0;
          apb_paddr  = 16'(b);
          apb_pstrb  = 4'h0;
          @(negedge clk);
          rst_n         = 1'b1;
          release_cycle = raw_cycle;
          log_enable    = 1'b1;
          apb_penable   = 1'b1;
          $fdisplay(log_file, "RELEASE");
          e = 0;
          while (!apb_pready) begin
            @(negedge clk);
            e++;
          end
          $fdisplay(log_file, "APB %0d 0 %04h 00000000 %08h %0d %0d", cycle, 16'(b), apb_prdata,
                    apb_pslverr, e);
          @(negedge clk);
          apb_idle();
        end
        // Write whose access phase is cut by reset after a clocks, reset held b clocks
        "ABORT": begin
          void'($fscanf(op_file, " %h %h %d %d", c, d, a, b));
          apb_psel    = 1'b1;
          apb_penable = 1'b0;
          apb_pwrite  = 1'b1;
          apb_paddr   = 16'(c);
          apb_pwdata  = 32'(d);
          apb_pstrb   = 4'hF;
          @(negedge clk);
          apb_penable = 1'b1;
          repeat (a) @(negedge clk);
          #1 rst_n = 1'b0;
          #1;
          if (apb_pready !== 1'b0) begin
            $display("TEST FAILED PREADY high during reset");
            $fatal(1);
          end
          apb_idle();
          repeat (b) @(negedge clk);
          rst_n         = 1'b1;
          release_cycle = raw_cycle;
          $fdisplay(log_file, "RELEASE");
        end
        "W": begin
          void'($fscanf(op_file, " %h %h %h %d", a, b, c, d));
          apb_transfer(1'b1, a, b, c, d);
        end
        "R": begin
          void'($fscanf(op_file, " %h %d", a, d));
          apb_transfer(1'b0, a, 0, 0, d);
        end
        // Counter preset of every carrier for the saturation test, one clock
        "FORCE": begin
          void'($fscanf(op_file, " %d %h", a, c));
          force_counter(a, 32'(c));
          @(negedge clk);
          release_counter(a);
        end
        "WAIT": begin
          void'($fscanf(op_file, " %d", a));
          repeat (a) @(negedge clk);
        end
        // One clock with the listed pulses
        "P": begin
          void'($fscanf(op_file, " %d", a));
          drive_pulse_list(a);
          @(negedge clk);
          clear_pulses();
        end
        // Level change, takes no clock
        "L": begin
          void'($fscanf(op_file, " %s %d %d %d", op_name, a, b, c));
          apply_level(op_name, a, b, c);
        end
        default: begin
          $display("TEST FAILED unknown operation %s", op_name);
          $fatal(1);
        end
      endcase
    end

    repeat (8) @(negedge clk);
    $fdisplay(log_file, "END %0d", cycle);
    $fclose(log_file);
    $display("SIMULATION DONE");
    $finish;
  end

endmodule

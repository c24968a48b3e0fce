// ============================================================================
// svk_burst_tb.sv : svk_burst testbench driven from vector files
// ============================================================================

module svk_burst_tb;
  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned WATCHDOG = 40_000_000;

  localparam int KIND_ITEM = 0;
  localparam int KIND_REARM = 1;
  localparam int KIND_RESTART = 2;
  localparam int KIND_STALE = 3;
  localparam int KIND_RESET = 4;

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
  // Configuration
  // ==========================================================================
  string directory;
  int    record;
  int    clock;

  task automatic load_config();
    int          file;
    int          carrier;
    int          modulation;
    int          threshold;
    int          reference;
    logic [63:0] rate;
    file = $fopen({directory, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open config");
    regs_config = '0;
    regs_state  = '0;
    while ($fscanf(
        file, "%d %d %d %d %h", carrier, modulation, threshold, reference, rate
    ) == 5) begin
      regs_config[carrier].burst_mode      = 1'b1;
      regs_config[carrier].modulation      = svk_modulation_e'(modulation);
      regs_config[carrier].burst_threshold = 16'(threshold);
      regs_config[carrier].agc_reference   = 16'(reference);
      regs_config[carrier].burst_rate      = BURST_RATE_WIDTH'(rate);
      regs_state[carrier].enable           = 1'b1;
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Line: clock kind carrier on_time count i q. Every event of one clock is
  // applied at the falling edge before that clock's rising edge. A stale item
  // carries the epoch before the carrier's last restart.
  // A reset holds rst_n low for one clock, and the carriers it names are
  // restarted in the clock after it, as a START would do.
  int                      last_clock;
  logic [NUM_CARRIERS-1:0] reset_restart;

  task automatic next_clock();
    @(negedge clk);
    rst_n              = 1'b1;
    timing_burst_valid = 1'b0;
    timing_burst_rearm = '0;
    regs_restart       = reset_restart;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (reset_restart[c]) regs_state[c].epoch = regs_state[c].epoch + 1'b1;
    end
    reset_restart = '0;
  endtask

  task automatic drive();
    int file;
    int at;
    int kind;
    int carrier;
    int on_time;
    int count;
    int value_i;
    int value_q;
    int fields;
    file = $fopen({directory, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "TEST FAILED cannot open stimulus");
    fields =
        $fscanf(file, "%d %d %d %d %d %d %d", at, kind, carrier, on_time, count, value_i, value_q);
    while (fields == 7) begin
      next_clock();
      while (clock + 1 < at) next_clock();
      while (fields == 7 && at == clock + 1) begin
        case (kind)
          KIND_ITEM, KIND_STALE: begin
            if (timing_burst_valid) $fatal(1, "TEST FAILED two items in clock %0d", at);
            timing_burst_valid            = 1'b1;
            timing_burst_item.tag.carrier = svk_carrier_t'(carrier);
            timing_burst_item.tag.epoch   = regs_state[carrier].epoch - (kind == KIND_STALE);
            timing_burst_item.on_time     = on_time[0];
            timing_burst_item.count       = BURST_COUNT_BITS'(count);
            timing_burst_item.value.i     = SYMBOL_WIDTH'(value_i);
            timing_burst_item.value.q     = SYMBOL_WIDTH'(value_q);
          end
          KIND_REARM: timing_burst_rearm[carrier] = 1'b1;
          KIND_RESTART: begin
            regs_restart[carrier]     = 1'b1;
            regs_state[carrier].epoch = regs_state[carrier].epoch + 1'b1;
          end
          KIND_RESET: begin
            rst_n                  = 1'b0;
            reset_restart[carrier] = 1'b1;
          end
          default:    $fatal(1, "TEST FAILED unknown event kind %0d", kind);
        endcase
        last_clock = at;
        fields = $fscanf(file, "%d %d %d %d %d %d %d", at, kind, carrier, on_time, count, value_i,
                         value_q);
      end
    end
    if (fields != -1) $fatal(1, "TEST FAILED unparsed stimulus after clock %0d", last_clock);
    next_clock();
    next_clock();
    $fclose(file);
  endtask

  // ==========================================================================
  // Record
  // ==========================================================================
  // Clock n is the rising edge at which the stimulus of clock n is sampled.
  logic [      NUM_CARRIERS-1:0] idle_seen;
  logic [BURST_OFFSET_WIDTH-1:0] offset_bits;

  // The offset is printed as its unsigned bits, because Verilator formats a
  // signed member of a packed struct with stray upper bits.
  assign offset_bits = burst_regs_status.offset;

  logic started;

  always @(posedge clk) begin
    if (started) clock <= clock + 1;
    if (rst_n) begin
      if (burst_timing_valid) begin
        $fdisplay(record, "H %0d %0d %0d %0d %0d %0d %0d %0d", clock + 1,
                  burst_timing_item.tag.carrier, burst_timing_item.tag.epoch,
                  burst_timing_item.tau0, burst_timing_item.preload.frequency,
                  burst_timing_item.preload.phase, burst_timing_item.preload.gain,
                  burst_timing_item.preload.noise);
      end
      if (burst_regs_status_valid) begin
        $fdisplay(record, "S %0d %0d %0d %0d %0d %0d", clock + 1, burst_regs_status.carrier,
                  burst_regs_status.metric, burst_regs_status.frequency, offset_bits,
                  burst_regs_status.on_time);
      end
      if (clock == 0 || burst_regs_idle !== idle_seen) begin
        $fdisplay(record, "I %0d %h", clock + 1, burst_regs_idle);
        idle_seen <= burst_regs_idle;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int total;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("clocks=%d", total)) total = 0;
    record = $fopen({directory, "/record.txt"}, "w");
    if (record == 0) $fatal(1, "TEST FAILED cannot open record");
    load_config();
    rst_n              = 1'b0;
    clock              = 0;
    last_clock         = 0;
    idle_seen          = '0;
    reset_restart      = '0;
    started            = 1'b0;
    regs_restart       = '0;
    timing_burst_valid = 1'b0;
    timing_burst_item  = '0;
    timing_burst_rearm = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    started = 1'b1;

    fork
      drive();
      begin
        @(posedge clk);
        while (clock < WATCHDOG) @(posedge clk);
        $display("TEST FAILED watchdog after %0d clocks", WATCHDOG);
        $fclose(record);
        $finish;
      end
    join_any
    while (clock < total) @(posedge clk);
    @(negedge clk);
    $fdisplay(record, "D %0d", clock);
    $fclose(record);
    $display("simulation done, %0d clocks, last event at clock %0d", clock, last_clock);
    $finish;
  end

endmodule

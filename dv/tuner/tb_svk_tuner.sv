// ============================================================================
// tb_svk_tuner.sv : file-driven testbench for svk_tuner
// ============================================================================

module tb_svk_tuner;
  import svk_pkg::*;

  parameter int unsigned NUM_CARRIERS = 16;
  parameter int unsigned INPUT_WIDTH = 14;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_MARGIN = 1000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                                   adc_valid;
  logic signed         [ INPUT_WIDTH-1:0] adc_i;
  logic signed         [ INPUT_WIDTH-1:0] adc_q;
  logic                [NUM_CARRIERS-1:0] tuner_engine_valid;
  svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample;

  svk_tuner #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .INPUT_WIDTH (INPUT_WIDTH)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_config        (regs_config),
      .regs_state         (regs_state),
      .regs_restart       (regs_restart),
      .adc_valid          (adc_valid),
      .adc_i              (adc_i),
      .adc_q              (adc_q),
      .tuner_engine_valid (tuner_engine_valid),
      .tuner_engine_sample(tuner_engine_sample)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================
  int unsigned cycle_limit;
  int unsigned clock_count;

  initial clock_count = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (cycle_limit != 0 && clock_count > cycle_limit + WATCHDOG_MARGIN) begin
      $display("TEST FAILED watchdog at clock %0d", clock_count);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Stimulus and capture
  // ==========================================================================
  // Stimulus: one hex word per cycle, {valid, i[15:0], q[15:0]}.
  // Events: "cycle carrier enable restart nco_word ratio", cycle order;
  // carrier -1 holds reset for enable cycles.
  string              stimulus_name;
  string              events_name;
  string              output_name;
  int                 stimulus_file;
  int                 events_file;
  int                 output_file;
  int unsigned        cycles;
  logic        [32:0] stimulus_word;
  int                 event_cycle;
  int                 event_carrier;
  int                 event_enable;
  int                 event_restart;
  logic        [31:0] event_word;
  int                 event_ratio;
  logic               event_ready;
  int unsigned        reset_left;
  svk_sample_t        output_sample;
  int                 output_i;
  int                 output_q;

  task automatic read_event();
    event_ready = ($fscanf(
        events_file,
        "%d %d %d %d %h %d\n",
        event_cycle,
        event_carrier,
        event_enable,
        event_restart,
        event_word,
        event_ratio
    ) == 6);
  endtask

  initial begin
    if (!$value$plusargs(
            "stimulus=%s", stimulus_name
        ) || !$value$plusargs(
            "events=%s", events_name
        ) || !$value$plusargs(
            "output=%s", output_name
        ) || !$value$plusargs(
            "cycles=%d", cycles
        )) begin
      $display("TEST FAILED missing plusargs");
      $fatal(1);
    end
    cycle_limit   = cycles + RESET_CYCLES;
    stimulus_file = $fopen(stimulus_name, "r");
    events_file   = $fopen(events_name, "r");
    output_file   = $fopen(output_name, "w");
    if (stimulus_file == 0 || events_file == 0 || output_file == 0) begin
      $display("TEST FAILED cannot open files");
      $fatal(1);
    end

    rst_n        = 1'b0;
    regs_config  = '0;
    regs_state   = '0;
    regs_restart = '0;
    adc_valid    = 1'b0;
    adc_i        = '0;
    adc_q        = '0;
    reset_left   = 0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_config[carrier].cic_ratio = CIC_RATIO_WIDTH'(MIN_CIC_RATIO);
    end
    read_event();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      regs_restart = '0;
      if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end
      while (event_ready && event_cycle == int'(cycle)) begin
        if (event_carrier < 0) begin
          rst_n      = 1'b0;
          reset_left = event_enable;
        end else begin
          regs_state[event_carrier].enable = event_enable[0];
          if (event_restart != 0) begin
            regs_restart[event_carrier]          = 1'b1;
            regs_state[event_carrier].epoch      = regs_state[event_carrier].epoch + 1'b1;
            regs_config[event_carrier].nco_word  = event_word;
            regs_config[event_carrier].cic_ratio = CIC_RATIO_WIDTH'(event_ratio);
          end
        end
        read_event();
      end

      if ($fscanf(stimulus_file, "%h\n", stimulus_word) != 1) begin
        $display("TEST FAILED stimulus ends at cycle %0d", cycle);
        $fatal(1);
      end
      adc_valid = stimulus_word[32];
      adc_i     = stimulus_word[16+:INPUT_WIDTH];
      adc_q     = stimulus_word[0+:INPUT_WIDTH];

      #1;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (tuner_engine_valid[carrier]) begin
          output_sample = tuner_engine_sample[carrier];
          output_i      = output_sample.i;
          output_q      = output_sample.q;
          $fwrite(output_file, "%0d %0d %0d %0d\n", cycle, carrier, output_i, output_q);
        end
      end
      @(negedge clk);
    end

    $fclose(output_file);
    $display("simulation done: %0d cycles", cycles);
    $finish;
  end

endmodule

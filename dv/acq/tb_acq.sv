// ============================================================================
// tb_acq.sv : svk_acq unit testbench, replays a command file
// ============================================================================

module tb_acq;

  import svk_pkg::*;

  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned WAIT_LIMIT = 200_000;
  // Clocks from the transfer of the last used item to the result
  localparam int unsigned RESULT_LATENCY = 2087;
  localparam int unsigned RESULT_LATENCY_8PSK = 2090;

  logic                                   clk;
  logic                                   rst_n;
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                [NUM_CARRIERS-1:0] regs_acq_request;
  logic                [NUM_CARRIERS-1:0] carrier_acq_request;
  logic                [NUM_CARRIERS-1:0] carrier_acq_request_parity;
  logic                [NUM_CARRIERS-1:0] resolver_acq_request;
  logic                [NUM_CARRIERS-1:0] resolver_acq_request_parity;
  logic                [NUM_CARRIERS-1:0] preload_parity;
  logic                [NUM_CARRIERS-1:0] carrier_stale;
  logic                [NUM_CARRIERS-1:0] resolver_stale;
  logic                [NUM_CARRIERS-1:0] carrier_acq_preloaded;
  logic                                   timing_acq_valid;
  logic                                   timing_acq_ready;
  svk_interp_item_t                       timing_acq_item;
  logic                                   acq_carrier_valid;
  svk_preload_item_t                      acq_carrier_item;
  logic                                   acq_regs_result_valid;
  svk_acq_result_t                        acq_regs_result;
  logic                                   acq_regs_busy;
  svk_carrier_t                           acq_regs_carrier;
  logic                [NUM_CARRIERS-1:0] acq_regs_idle;

  svk_acq #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_config                (regs_config),
      .regs_state                 (regs_state),
      .regs_restart               (regs_restart),
      .regs_acq_request           (regs_acq_request),
      .carrier_acq_request        (carrier_acq_request),
      .carrier_acq_request_parity (carrier_acq_request_parity),
      .resolver_acq_request       (resolver_acq_request),
      .resolver_acq_request_parity(resolver_acq_request_parity),
      .carrier_acq_preloaded      (carrier_acq_preloaded),
      .timing_carrier_valid       (timing_acq_valid),
      .timing_carrier_ready       (timing_acq_ready),
      .timing_carrier_item        (timing_acq_item),
      .acq_carrier_valid          (acq_carrier_valid),
      .acq_carrier_item           (acq_carrier_item),
      .acq_regs_result_valid      (acq_regs_result_valid),
      .acq_regs_result            (acq_regs_result),
      .acq_regs_busy              (acq_regs_busy),
      .acq_regs_carrier           (acq_regs_carrier),
      .acq_regs_idle              (acq_regs_idle)
  );

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================
  int unsigned cycle;
  int unsigned errors;
  int unsigned results;
  int          results_file;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Output monitor
  // ==========================================================================
  int unsigned  stale_clocks[NUM_CARRIERS];
  logic         busy_q;
  svk_carrier_t carrier_q;

  task automatic error(input string text);
    errors++;
    $display("TB ERROR cycle %0d: %s", cycle, text);
  endtask

  // The frame buffer write follows the transfer of a used item by one clock
  int unsigned last_item_cycle;

  always @(posedge clk) begin
    if (svk_acq_checker_pkg::frame_write) begin
      last_item_cycle <= cycle - 1;
    end
    if (rst_n && acq_regs_result_valid === 1'b1 && cycle - last_item_cycle != ((
            regs_config[acq_regs_result.carrier].modulation == MOD_8PSK) ?
            RESULT_LATENCY_8PSK : RESULT_LATENCY)) begin
      error($sformatf("result %0d clocks after the last item", cycle - last_item_cycle));
    end
  end

  // Accumulator of the last pass and the fold correlation, published by the
  // bound checker so that the model checks every bin and not only the peak
  always @(posedge clk) begin
    if (rst_n && acq_regs_result_valid === 1'b1) begin
      $fwrite(results_file, "A");
      for (int position = 0; position < 1024; position++) begin
        $fwrite(results_file, " %0d", svk_acq_checker_pkg::spectrum[position]);
      end
      $fdisplay(results_file, "\nK %0d", svk_acq_checker_pkg::fold_correlation);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      busy_q    <= acq_regs_busy;
      carrier_q <= acq_regs_carrier;
      if (acq_regs_busy && !busy_q) begin
        $fdisplay(results_file, "J %0d %0d", cycle, acq_regs_carrier);
      end
      if (acq_carrier_valid !== acq_regs_result_valid) begin
        error("preload and result valid differ");
      end
      if (acq_regs_result_valid === 1'b1) begin
        automatic int unsigned carrier = acq_regs_result.carrier;
        automatic
        int
        shift = (regs_config[carrier].modulation == MOD_BPSK) ? 21 :
            (regs_config[carrier].modulation == MOD_8PSK) ? 19 : 20;
        automatic logic signed [BIN_WIDTH-1:0] bin_value = acq_regs_result.bin;
        automatic int bin_number = int'(bin_value);
        automatic logic [31:0] word = 32'(bin_number) << shift;
        results++;
        $fdisplay(results_file, "R %0d %0d %0d %0d %0d", cycle, carrier,
                  acq_carrier_item.tag.epoch, bin_number, acq_regs_result.frequency);
        if (acq_carrier_item.tag.carrier != acq_regs_result.carrier) begin
          error("preload carrier differs from result carrier");
        end
        if (acq_carrier_item.frequency != acq_regs_result.frequency) begin
          error("preload word differs from result word");
        end
        if (word != acq_regs_result.frequency) begin
          error($sformatf(
                "frequency word %h is not bin %0d shifted", acq_regs_result.frequency, bin_number));
        end
        if (!regs_state[carrier].enable || regs_state[carrier].epoch != acq_carrier_item.tag.epoch) begin
          error("result for a disabled carrier or a stale epoch");
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        // Idle is registered and reports the job of the previous clock
        if (!acq_regs_idle[c] && !(busy_q && carrier_q == c)) begin
          error($sformatf("carrier %0d not idle without a job", c));
        end
        stale_clocks[c] <= acq_regs_idle[c] ? 0 : stale_clocks[c] + 1;
        if (stale_clocks[c] > 1) begin
          error($sformatf("job of carrier %0d kept a stale epoch", c));
        end
      end
    end else begin
      busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Carrier recovery applies each preload a set number of clocks after it
  // ==========================================================================
  int unsigned preload_delay;
  int unsigned apply_count[NUM_CARRIERS];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      carrier_acq_preloaded[c] <= rst_n && apply_count[c] == 1;
      if (!rst_n) begin
        apply_count[c] = 0;
      end else if (acq_carrier_valid === 1'b1 && acq_carrier_item.tag.carrier == CARRIER_BITS'(c)) begin
        apply_count[c] = preload_delay;
      end else if (apply_count[c] != 0) begin
        apply_count[c]--;
      end
    end
  end

  // ==========================================================================
  // Preload parity, counted as carrier recovery counts it
  // ==========================================================================
  // Requests carry the parity of the last preload applied, or the other one
  // where the stimulus plays a symbol issued before that preload.
  always @(posedge clk) begin
    if (!rst_n) begin
      preload_parity <= '0;
    end else begin
      preload_parity <= ~regs_restart & (preload_parity ^ carrier_acq_preloaded);
    end
  end

  assign carrier_acq_request_parity  = preload_parity ^ carrier_stale;
  assign resolver_acq_request_parity = preload_parity ^ resolver_stale;

  // ==========================================================================
  // Command replay
  // ==========================================================================
  task automatic step();
    @(posedge clk);
    #1;
    timing_acq_valid     = 1'b0;
    timing_acq_ready     = 1'b1;
    regs_acq_request     = '0;
    carrier_acq_request  = '0;
    resolver_acq_request = '0;
    carrier_stale        = '0;
    resolver_stale       = '0;
    regs_restart         = '0;
  endtask

  initial begin
    string       stimulus_path;
    string       results_path;
    string       op;
    int          file;
    int          count;
    int          carrier;
    int          a;
    int          b;
    int          c;
    int          d;
    int          e;
    int unsigned wait_start;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) stimulus_path = "stimulus.txt";
    if (!$value$plusargs("results=%s", results_path)) results_path = "results.txt";
    file = $fopen(stimulus_path, "r");
    results_file = $fopen(results_path, "w");
    if (file == 0 || results_file == 0) begin
      $display("TEST FAILED cannot open %s or %s", stimulus_path, results_path);
      $fatal(1);
    end

    cycle                 = 0;
    errors                = 0;
    results               = 0;
    rst_n                 = 1'b0;
    regs_config           = '0;
    regs_state            = '0;
    regs_restart          = '0;
    regs_acq_request      = '0;
    carrier_acq_request   = '0;
    resolver_acq_request  = '0;
    carrier_stale         = '0;
    resolver_stale        = '0;
    carrier_acq_preloaded = '0;
    preload_delay         = 10;
    timing_acq_valid      = 1'b0;
    timing_acq_ready      = 1'b1;
    timing_acq_item       = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    while ($fscanf(
        file, "%s", op
    ) == 1) begin
      case (op)
        "C": begin
          count = $fscanf(file, "%d %d %d %d", carrier, a, b, c);
          regs_config[carrier].modulation = svk_modulation_e'(a);
          regs_config[carrier].acq_frames = 5'(b);
          regs_config[carrier].acq_settle = 16'(c);
        end
        "S": begin
          count                      = $fscanf(file, "%d %d %d %d", carrier, a, b, c);
          regs_state[carrier].enable = 1'(a);
          regs_state[carrier].epoch  = 2'(b);
          regs_restart[carrier]      = 1'(c);
          step();
        end
        "R": begin
          count                = $fscanf(file, "%h %h %h", a, b, c);
          regs_acq_request     = NUM_CARRIERS'(a);
          carrier_acq_request  = NUM_CARRIERS'(b);
          resolver_acq_request = NUM_CARRIERS'(c);
          step();
        end
        "O": begin
          count                = $fscanf(file, "%h %h", a, b);
          carrier_acq_request  = NUM_CARRIERS'(a);
          resolver_acq_request = NUM_CARRIERS'(b);
          carrier_stale        = NUM_CARRIERS'(a);
          resolver_stale       = NUM_CARRIERS'(b);
          step();
        end
        "P": begin
          count = $fscanf(file, "%d", a);
          preload_delay = a;
        end
        "I", "N": begin
          count = $fscanf(file, "%d %d %d %d %d %d %d", carrier, a, b, c, d, e, wait_start);
          timing_acq_valid = 1'b1;
          timing_acq_item.tag.carrier = CARRIER_BITS'(carrier);
          timing_acq_item.tag.epoch = EPOCH_BITS'(a);
          timing_acq_item.mid.i = 16'(b);
          timing_acq_item.mid.q = 16'(c);
          timing_acq_item.on_time.i = 16'(d);
          timing_acq_item.on_time.q = 16'(e);
          timing_acq_ready = (op == "I");
          step();
          repeat (wait_start) step();
        end
        "T": begin
          count = $fscanf(file, "%d", a);
          repeat (a) step();
        end
        "B": begin
          count = $fscanf(file, "%d", carrier);
          wait_start = cycle;
          while (!(acq_regs_busy && acq_regs_carrier == carrier)) begin
            if (cycle - wait_start > WAIT_LIMIT) begin
              $display("TEST FAILED no job of carrier %0d", carrier);
              $fatal(1);
            end
            step();
          end
        end
        "W": begin
          count = $fscanf(file, "%d", a);
          wait_start = cycle;
          while (results < a) begin
            if (cycle - wait_start > WAIT_LIMIT) begin
              $display("TEST FAILED result %0d never came", a);
              $fatal(1);
            end
            step();
          end
        end
        "X": begin
          count = $fscanf(file, "%d", a);
          rst_n = 1'b0;
          repeat (a) step();
          rst_n = 1'b1;
        end
        "M": begin
          count = $fgets(op, file);
          $display("TB MARK cycle %0d:%s", cycle, op.substr(0, op.len() - 2));
          $fdisplay(results_file, "M %0d%s", cycle, op.substr(0, op.len() - 2));
        end
        default: begin
          $display("TEST FAILED unknown command %s", op);
          $fatal(1);
        end
      endcase
    end

    repeat (20) step();
    $fdisplay(results_file, "E %0d %0d", cycle, errors);
    $fclose(results_file);
    $display("TB DONE cycle %0d results %0d errors %0d", cycle, results, errors);
    $finish;
  end

endmodule

// ============================================================================
// tb_svk_context_store.sv : random traffic test of svk_context_store
// ============================================================================

module tb_svk_context_store;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned SHAPES = 4;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Stores of several shapes, each with its own scoreboard
  // ==========================================================================
  int errors       [SHAPES];
  int reads        [SHAPES];
  int forwarded    [SHAPES];
  int restarted    [SHAPES];
  int initial_reads[SHAPES];

  for (genvar index = 0; index < SHAPES; index++) begin : g_shape
    localparam int unsigned NUM_CARRIERS = (index == 0) ? 16 : (index == 1) ? 16 :
                                           (index == 2) ? 5 : 2;
    localparam int unsigned WIDTH = (index == 0) ? 89 : (index == 1) ? 209 : (index == 2) ? 12 : 8;
    localparam int unsigned READ_LATENCY = (index == 2) ? 2 : (index == 3) ? 3 : 1;
    localparam int unsigned INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
    localparam logic [WIDTH-1:0] INITIAL = {(WIDTH + 7) / 8{8'ha5}};

    typedef logic [WIDTH-1:0] word_t;

    logic        [NUM_CARRIERS-1:0] regs_restart;
    logic                           read_enable;
    logic        [  INDEX_BITS-1:0] read_carrier;
    word_t                          read_data;
    logic                           write_enable;
    logic        [  INDEX_BITS-1:0] write_carrier;
    word_t                          write_data;
    word_t                          model         [NUM_CARRIERS];
    logic        [READ_LATENCY-1:0] pending;
    int                             owner         [READ_LATENCY];
    logic        [READ_LATENCY-1:0] touched;
    int unsigned                    random_state;

    svk_context_store #(
        .NUM_CARRIERS(NUM_CARRIERS),
        .WIDTH       (WIDTH),
        .INITIAL     (INITIAL),
        .READ_LATENCY(READ_LATENCY)
    ) u_store (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_restart (regs_restart),
        .read_enable  (read_enable),
        .read_carrier (read_carrier),
        .read_data    (read_data),
        .write_enable (write_enable),
        .write_carrier(write_carrier),
        .write_data   (write_data)
    );

    function automatic int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    function automatic word_t random_word();
      word_t word;
      word = '0;
      for (int part = 0; part < WIDTH; part += 32) begin
        word = (word << 32) | word_t'(next_random());
      end
      return word;
    endfunction

    // Stimulus on the falling edge. Writes often hit the carrier just read, so
    // that the forwarding cases are frequent.
    initial begin
      random_state  = 32'h2545F491 + index * 32'h01000193;
      regs_restart  = '0;
      read_enable   = 1'b0;
      read_carrier  = '0;
      write_enable  = 1'b0;
      write_carrier = '0;
      write_data    = '0;
      forever begin
        @(negedge clk);
        read_enable = (next_random() % 4) != 0;
        read_carrier = INDEX_BITS'(next_random() % NUM_CARRIERS);
        write_enable = (next_random() % 3) != 0;
        write_carrier = ((next_random() % 3) == 0) ? read_carrier :
                                                     INDEX_BITS'(next_random() % NUM_CARRIERS);
        write_data = random_word();
        regs_restart = '0;
        if ((next_random() % 50) == 0) begin
          regs_restart[next_random()%NUM_CARRIERS] = 1'b1;
        end
      end
    end

    // Model: the word of each carrier after every clock, and the reads in flight
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
          model[carrier] <= INITIAL;
        end
        pending <= '0;
        touched <= '0;
      end else begin
        if (write_enable) begin
          model[write_carrier] <= write_data;
        end
        for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
          if (regs_restart[carrier]) begin
            model[carrier] <= INITIAL;
          end
        end
        pending[0] <= read_enable;
        owner[0]   <= int'(read_carrier);
        touched[0] <= read_enable && write_enable && (write_carrier == read_carrier);
        for (int stage = 1; stage < READ_LATENCY; stage++) begin
          pending[stage] <= pending[stage-1];
          owner[stage] <= owner[stage-1];
          touched[stage] <= touched[stage-1] ||
                            (write_enable && (int'(write_carrier) == owner[stage-1]));
        end
      end
    end

    always @(negedge clk) begin
      if (rst_n && pending[READ_LATENCY-1]) begin
        reads[index]++;
        if (touched[READ_LATENCY-1]) begin
          forwarded[index]++;
        end
        if (model[owner[READ_LATENCY-1]] == INITIAL) begin
          initial_reads[index]++;
        end
        if (read_data !== model[owner[READ_LATENCY-1]]) begin
          errors[index]++;
          if (errors[index] <= 5) begin
            $display("shape %0d cycle %0d: carrier %0d read %h, expected %h", index, cycle,
                     owner[READ_LATENCY-1], read_data, model[owner[READ_LATENCY-1]]);
          end
        end
      end
      restarted[index] += $countones(regs_restart);
    end
  end

  // ==========================================================================
  // Run, with a reset in mid-traffic
  // ==========================================================================
  initial begin
    int failed;
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle == CYCLES / 2) begin
        #1 rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    failed = 0;
    for (int index = 0; index < SHAPES; index++) begin
      $display(
          "shape %0d: %0d reads, %0d forwarded, %0d of an initial word, %0d restarts, %0d errors",
          index, reads[index], forwarded[index], initial_reads[index], restarted[index],
          errors[index]);
      if (errors[index] != 0 || forwarded[index] == 0 || initial_reads[index] == 0 ||
          restarted[index] == 0) begin
        failed = 1;
      end
    end
    if (failed != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

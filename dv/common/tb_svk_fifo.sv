// ============================================================================
// tb_svk_fifo.sv : random push, pop, flush and reset test of svk_fifo
// ============================================================================

module tb_svk_fifo;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned FIFOS = 4;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // FIFOs of several depths, each with its own scoreboard
  // ==========================================================================
  int pushes   [FIFOS];
  int pops     [FIFOS];
  int flushes  [FIFOS];
  int full_hits[FIFOS];

  for (genvar index = 0; index < FIFOS; index++) begin : g_fifo
    localparam int unsigned DEPTH = (index == 0) ? 1 : (index == 1) ? 2 : (index == 2) ? 5 : 8;
    localparam int unsigned LEVEL_BITS = $clog2(DEPTH + 1);

    logic                         flush;
    logic                         push_valid;
    logic                         push_ready;
    logic        [     WIDTH-1:0] push_data;
    logic                         pop_valid;
    logic                         pop_ready;
    logic        [     WIDTH-1:0] pop_data;
    logic        [LEVEL_BITS-1:0] level;
    logic        [     WIDTH-1:0] model        [$];
    int unsigned                  random_state;

    svk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .level     (level)
    );

    function automatic int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    // Stimulus on the falling edge; the pop side and push side change their
    // appetite in phases so the FIFO runs both full and empty.
    initial begin
      random_state = 32'h9E3779B9 + index * 32'h01000193;
      flush        = 1'b0;
      push_valid   = 1'b0;
      push_data    = '0;
      pop_ready    = 1'b0;
      forever begin
        int unsigned phase;
        @(negedge clk);
        phase      = (cycle / 500) % 3;
        push_valid = (next_random() % 4) < ((phase == 0) ? 3 : (phase == 1) ? 1 : 2);
        push_data  = WIDTH'(next_random());
        pop_ready  = (next_random() % 4) < ((phase == 0) ? 1 : (phase == 1) ? 3 : 2);
        flush      = (next_random() % 200) == 0;
      end
    end

    // Scoreboard on the rising edge, before the FIFO updates
    always @(posedge clk) begin
      if (rst_n) begin
        if (32'(level) != model.size()) begin
          $display("TEST FAILED fifo %0d level %0d, model %0d at cycle %0d", DEPTH, level,
                   model.size(), cycle);
          errors++;
        end
        if (pop_valid != (model.size() != 0) || push_ready != (model.size() < DEPTH)) begin
          $display("TEST FAILED fifo %0d flags at cycle %0d", DEPTH, cycle);
          errors++;
        end
        if (pop_valid && pop_ready) begin
          if (model.size() == 0 || pop_data != model[0]) begin
            $display("TEST FAILED fifo %0d popped %h at cycle %0d", DEPTH, pop_data, cycle);
            errors++;
          end else begin
            void'(model.pop_front());
          end
          pops[index]++;
        end
        if (model.size() == DEPTH) full_hits[index]++;
        if (flush) begin
          model.delete();
          flushes[index]++;
        end else if (push_valid && push_ready) begin
          model.push_back(push_data);
          pushes[index]++;
        end
      end else begin
        model.delete();
      end
    end
  end

  // ==========================================================================
  // Reset in mid-traffic and watchdog
  // ==========================================================================
  int resets;

  initial begin
    errors = 0;
    resets = 0;
    cycle  = 0;
    for (int index = 0; index < FIFOS; index++) begin
      pushes[index]    = 0;
      pops[index]      = 0;
      flushes[index]   = 0;
      full_hits[index] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      // asynchronous assertion between edges
      if (cycle % 7919 == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    for (int index = 0; index < FIFOS; index++) begin
      if (pushes[index] < 1000 || pops[index] < 1000 || flushes[index] < 20 ||
          full_hits[index] < 100) begin
        $display("TEST FAILED fifo %0d saw too little traffic", index);
        errors++;
      end
      $display("fifo %0d: %0d pushes, %0d pops, %0d flushes, %0d clocks full", index,
               pushes[index], pops[index], flushes[index], full_hits[index]);
    end
    if (resets < 4) begin
      $display("TEST FAILED only %0d resets", resets);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED common_fifo");
    $finish;
  end

  initial begin
    #(20 * CYCLES + 100000);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule

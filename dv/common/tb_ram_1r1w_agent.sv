// ============================================================================
// tb_ram_1r1w_agent.sv : random traffic and model for one svk_ram_1r1w
// ============================================================================

module tb_ram_1r1w_agent #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          BYPASS       = 1'b0,
    parameter  bit          FORCE_MACROS = 1'b0,
    parameter  int unsigned SEED         = 1,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  int   trace_file,
    output int   errors,
    output int   checked_reads
);

  logic                    write_enable;
  logic [ADDRESS_BITS-1:0] write_address;
  logic [       WIDTH-1:0] write_data;
  logic                    read_enable;
  logic [ADDRESS_BITS-1:0] read_address;
  logic [       WIDTH-1:0] read_data;

  localparam string KIND = FORCE_MACROS ? "1r1w-forced" : "1r1w";

  svk_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .BYPASS      (BYPASS),
      .FORCE_MACROS(FORCE_MACROS)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

`ifdef SVK_ASAP7_MACROS
  if (FORCE_MACROS || DEPTH * WIDTH > 4096) begin : g_report
    initial begin
      $display("shape %s %0d %0d split %0d %0d %0d", KIND, DEPTH, WIDTH, u_ram.g_macro.MAIN_WIDTH,
               u_ram.g_macro.MAIN_CHOICE, u_ram.g_macro.REST_CHOICE);
    end
  end
`endif

  // ==========================================================================
  // Traffic from a private generator, identical in both views
  // ==========================================================================
  longint unsigned random_state;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 64) begin
      longint unsigned chunk;
      chunk = next_random();
      for (int offset = 0; offset < 64 && bit_index + offset < WIDTH; offset++) begin
        word[bit_index+offset] = chunk[offset];
      end
    end
    return word;
  endfunction

  // ==========================================================================
  // Model: written words and the expected read port
  // ==========================================================================
  logic [WIDTH-1:0] model_memory   [DEPTH];
  logic             model_written  [DEPTH];
  logic [WIDTH-1:0] expected_data;
  logic             expected_known;
  int               cycle;

  initial begin
    random_state   = 64'h2545F4914F6CDD1D ^ 64'(SEED);
    errors         = 0;
    checked_reads  = 0;
    cycle          = 0;
    expected_known = 1'b0;
    expected_data  = '0;
    write_enable   = 1'b0;
    read_enable    = 1'b0;
    write_address  = '0;
    read_address   = '0;
    write_data     = '0;
    for (int index = 0; index < DEPTH; index++) model_written[index] = 1'b0;
  end

  // Drive on the falling edge; a third of the writes hit the read address
  always @(negedge clk) begin
    cycle++;
    read_enable  = (next_random() % 10) < 6;
    read_address = ADDRESS_BITS'(next_random() % DEPTH);
    write_enable = (next_random() % 10) < 5;
    if ((next_random() % 3) == 0) begin
      write_address = read_address;
    end else begin
      write_address = ADDRESS_BITS'(next_random() % DEPTH);
    end
    write_data = random_word();
  end

  // Check the read port every clock, then step the model
  always @(posedge clk) begin
    if (expected_known) begin
      $fwrite(trace_file, "%s %0d %0d %0d %h\n", KIND, DEPTH, WIDTH, cycle, read_data);
      if (read_data !== expected_data) begin
        errors++;
        if (errors < 5) begin
          $display("TEST FAILED 1r1w %0dx%0d read %h, expected %h at cycle %0d", DEPTH, WIDTH,
                   read_data, expected_data, cycle);
        end
      end
    end

    if (read_enable) begin
      if (BYPASS && write_enable && write_address == read_address) begin
        expected_known = 1'b1;
        expected_data  = write_data;
      end else begin
        expected_known = model_written[read_address];
        expected_data  = model_memory[read_address];
      end
      if (expected_known) checked_reads++;
    end
    if (write_enable) begin
      model_memory[write_address]  = write_data;
      model_written[write_address] = 1'b1;
    end
  end

endmodule

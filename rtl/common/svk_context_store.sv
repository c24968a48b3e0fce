// ============================================================================
// svk_context_store.sv : per-carrier context store with write forwarding
// ============================================================================

module svk_context_store
  import svk_ram_pkg::*;
#(
    parameter  int unsigned             NUM_CARRIERS = 16,
    parameter  int unsigned             WIDTH        = 32,
    parameter  logic        [WIDTH-1:0] INITIAL      = '0,
    parameter  int unsigned             READ_LATENCY = 1,
    localparam int unsigned             INDEX_BITS   = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] regs_restart,

    input  logic                  read_enable,
    input  logic [INDEX_BITS-1:0] read_carrier,
    output logic [     WIDTH-1:0] read_data,

    input logic                  write_enable,
    input logic [INDEX_BITS-1:0] write_carrier,
    input logic [     WIDTH-1:0] write_data
);

  // ==========================================================================
  // Placement
  // ==========================================================================
  // The store goes on register-file macros when their footprint is below the
  // flop estimate of 0.8 um^2 a bit, which holds for the 16-carrier build and
  // not for the small builds. Footprints are in 0.001 um^2.
  localparam longint unsigned FLOP_BIT_FOOTPRINT = 800;
  localparam longint unsigned FLOP_FOOTPRINT = 64'(NUM_CARRIERS) * 64'(WIDTH) * FLOP_BIT_FOOTPRINT;
  localparam longint unsigned MACRO_FOOTPRINT = part_footprint(
      CLASS_1R1W, NUM_CARRIERS, WIDTH, best_choice(CLASS_1R1W, NUM_CARRIERS, WIDTH)
  );
  localparam bit ON_MACROS = MACRO_FOOTPRINT < FLOP_FOOTPRINT;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [WIDTH-1:0] word_t;

  // ==========================================================================
  // Written flags
  // ==========================================================================
  // A context holds a word from its first write after a restart. Until then
  // every read returns INITIAL, and a restart in the clock of a write wins.
  logic [NUM_CARRIERS-1:0] carrier_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_written <= '0;
    end else begin
      if (write_enable) begin
        carrier_written[write_carrier] <= 1'b1;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          carrier_written[carrier] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic  [READ_LATENCY:1] stage_written;
  word_t [READ_LATENCY:1] stage_word;
  word_t                  memory_read_data;

  // The RAM bypass forwards a write in the clock of the read
  svk_ram_1r1w #(
      .DEPTH       (NUM_CARRIERS),
      .WIDTH       (WIDTH),
      .BYPASS      (1'b1),
      .FORCE_MACROS(ON_MACROS)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_carrier),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_carrier),
      .read_data    (memory_read_data)
  );

  always_ff @(posedge clk) begin
    if (read_enable) begin
      stage_written[1] <= !regs_restart[read_carrier] &&
                          (carrier_written[read_carrier] ||
                           (write_enable && (write_carrier == read_carrier)));
    end
  end

  assign stage_word[1] = memory_read_data;

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  // Each extra stage takes the write and the restart of its clock, so a read
  // returns the context as it stands in the clock before its data.
  if (READ_LATENCY > 1) begin : g_pipeline
    logic   [READ_LATENCY-1:1] stage_read;
    index_t [READ_LATENCY-1:1] stage_carrier;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_read <= '0;
      end else begin
        stage_read[1] <= read_enable;
        for (int stage = 2; stage < READ_LATENCY; stage++) begin
          stage_read[stage] <= stage_read[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        stage_carrier[1] <= read_carrier;
      end
    end

    for (genvar stage = 2; stage <= READ_LATENCY; stage++) begin : g_stage
      logic write_hit;

      assign write_hit = write_enable && (write_carrier == stage_carrier[stage-1]);

      always_ff @(posedge clk) begin
        if (stage_read[stage-1]) begin
          stage_written[stage] <= !regs_restart[stage_carrier[stage-1]] &&
                                  (stage_written[stage-1] || write_hit);
          stage_word[stage] <= write_hit ? write_data : stage_word[stage-1];
        end
      end

      if (stage < READ_LATENCY) begin : g_carrier
        always_ff @(posedge clk) begin
          if (stage_read[stage-1]) begin
            stage_carrier[stage] <= stage_carrier[stage-1];
          end
        end
      end
    end
  end

  assign read_data = stage_written[READ_LATENCY] ? stage_word[READ_LATENCY] : INITIAL;

endmodule

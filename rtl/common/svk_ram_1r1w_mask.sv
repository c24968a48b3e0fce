// ============================================================================
// svk_ram_1r1w_mask.sv : one-read one-write RAM wrapper with bit mask
// ============================================================================

module svk_ram_1r1w_mask
  import svk_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          FORCE_MACROS = 1'b0,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic                    write_enable,
    input logic [ADDRESS_BITS-1:0] write_address,
    input logic [       WIDTH-1:0] write_data,
    input logic [       WIDTH-1:0] write_mask,

    input  logic                    read_enable,
    input  logic [ADDRESS_BITS-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  // ==========================================================================
  // View
  // ==========================================================================
  // Synthesis defines SVK_ASAP7_MACROS. Arrays of up to FLOP_LIMIT_BITS stay
  // in flops in both views unless FORCE_MACROS is set.
`ifdef SVK_ASAP7_MACROS
  localparam bit MACRO_VIEW = 1'b1;
`else
  localparam bit MACRO_VIEW = 1'b0;
`endif
  localparam bit USE_MACROS = MACRO_VIEW && (FORCE_MACROS || (DEPTH * WIDTH > FLOP_LIMIT_BITS));

  logic [WIDTH-1:0] memory_read_data;

  if (!USE_MACROS) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    // Array, contents undefined at start
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= (memory[write_address] & ~write_mask) | (write_data & write_mask);
      end
      if (read_enable) begin
        memory_read_data <= memory[read_address];
      end
    end

  end else begin : g_macro
    localparam int unsigned SPLIT = best_split(CLASS_1R1W, DEPTH, WIDTH);
    localparam int unsigned PARTS = (SPLIT == 0) ? 1 : 2;
    localparam int unsigned SPLIT_WIDTH = macro_width(CLASS_1R1W, (SPLIT == 0) ? 0 : SPLIT - 1);
    localparam int unsigned MAIN_WIDTH = (SPLIT == 0) ? WIDTH : (WIDTH / SPLIT_WIDTH) * SPLIT_WIDTH;
    localparam int unsigned MAIN_CHOICE = (SPLIT == 0) ? best_choice(
        CLASS_1R1W, DEPTH, WIDTH
    ) : (SPLIT - 1) << CHOICE_FOLD_BITS;
    localparam int unsigned REST_CHOICE = (SPLIT == 0) ? 0 : best_choice(
        CLASS_1R1W, DEPTH, WIDTH - MAIN_WIDTH
    );

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned PART_LSB = (part == 0) ? 0 : MAIN_WIDTH;
      localparam int unsigned PART_WIDTH = (part == 0) ? MAIN_WIDTH : WIDTH - MAIN_WIDTH;
      localparam int unsigned CHOICE = (part == 0) ? MAIN_CHOICE : REST_CHOICE;
      localparam int unsigned MACRO = CHOICE >> CHOICE_FOLD_BITS;
      localparam int unsigned FOLD_BITS = CHOICE % (1 << CHOICE_FOLD_BITS);
      localparam int unsigned FOLD = 1 << FOLD_BITS;
      localparam int unsigned LANE_BITS = (FOLD_BITS > 0) ? FOLD_BITS : 1;
      localparam int unsigned MACRO_DEPTH = macro_depth(CLASS_1R1W, MACRO);
      localparam int unsigned MACRO_WIDTH = macro_width(CLASS_1R1W, MACRO);
      localparam int unsigned MACRO_ADDRESS_BITS = $clog2(MACRO_DEPTH);
      localparam int unsigned WORDS = (DEPTH + FOLD - 1) / FOLD;
      localparam int unsigned WORD_ADDRESS_BITS = ADDRESS_BITS - FOLD_BITS;
      localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COLUMNS = (PART_WIDTH * FOLD + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
      localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam bit GATED = (ROWS > 1) || (FOLD > 1);

      // ========================================================================
      // Address split: lane by the low bits, rows by the upper bits
      // ========================================================================
      logic [ WORD_ADDRESS_BITS-1:0]                   word_write_address;
      logic [ WORD_ADDRESS_BITS-1:0]                   word_read_address;
      /* verilator lint_off UNUSEDSIGNAL */
      // A single row without a fold takes the ports directly
      logic [         LANE_BITS-1:0]                   write_lane;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [         LANE_BITS-1:0]                   read_lane;
      logic [         LANE_BITS-1:0]                   read_lane_q;
      logic [MACRO_ADDRESS_BITS-1:0]                   tile_write_address;
      logic [MACRO_ADDRESS_BITS-1:0]                   tile_read_address;
      logic [          ROW_BITS-1:0]                   write_row;
      logic [          ROW_BITS-1:0]                   read_row;
      logic [          ROW_BITS-1:0]                   read_row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Padding columns of the last macro are never read
      logic [              ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
      /* verilator lint_on UNUSEDSIGNAL */

      if (FOLD_BITS > 0) begin : g_lanes
        assign write_lane         = write_address[FOLD_BITS-1:0];
        assign read_lane          = read_address[FOLD_BITS-1:0];
        assign word_write_address = write_address[ADDRESS_BITS-1:FOLD_BITS];
        assign word_read_address  = read_address[ADDRESS_BITS-1:FOLD_BITS];
      end else begin : g_single_lane
        assign write_lane         = '0;
        assign read_lane          = '0;
        assign word_write_address = write_address;
        assign word_read_address  = read_address;
      end

      if (ROWS > 1) begin : g_rows
        assign write_row          = word_write_address[WORD_ADDRESS_BITS-1:MACRO_ADDRESS_BITS];
        assign read_row           = word_read_address[WORD_ADDRESS_BITS-1:MACRO_ADDRESS_BITS];
        assign tile_write_address = word_write_address[MACRO_ADDRESS_BITS-1:0];
        assign tile_read_address  = word_read_address[MACRO_ADDRESS_BITS-1:0];
      end else begin : g_single_row
        assign write_row          = '0;
        assign read_row           = '0;
        assign tile_write_address = MACRO_ADDRESS_BITS'(word_write_address);
        assign tile_read_address  = MACRO_ADDRESS_BITS'(word_read_address);
      end

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q  <= read_row;
          read_lane_q <= read_lane;
        end
      end

      assign memory_read_data[PART_LSB+:PART_WIDTH] =
          row_read_data[read_row_q][read_lane_q*PART_WIDTH+:PART_WIDTH];

      // ========================================================================
      // Macro array
      // ========================================================================
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        logic                          row_write;
        logic                          row_read;
        logic [MACRO_ADDRESS_BITS-1:0] row_write_address;
        logic [MACRO_ADDRESS_BITS-1:0] row_read_address;
        logic [      PADDED_WIDTH-1:0] row_write_data;
        logic [      PADDED_WIDTH-1:0] row_write_mask;

        assign row_write = write_enable & (write_row == ROW_BITS'(row));
        assign row_read  = read_enable & (read_row == ROW_BITS'(row));

        // Addresses, data and masks are gated by the row and lane select, so
        // every row has drivers of its own and no net fans out to the whole
        // array before placement buffers it. Idle rows see no toggling.
        if (GATED) begin : g_gated
          assign row_write_address = tile_write_address & {MACRO_ADDRESS_BITS{row_write}};
          assign row_read_address  = tile_read_address & {MACRO_ADDRESS_BITS{row_read}};

          always_comb begin
            row_write_data = '0;
            row_write_mask = '0;
            for (int lane = 0; lane < FOLD; lane++) begin
              logic lane_write;
              lane_write = row_write && (32'(write_lane) == lane);
              row_write_data[lane*PART_WIDTH+:PART_WIDTH] =
                  write_data[PART_LSB+:PART_WIDTH] & {PART_WIDTH{lane_write}};
              row_write_mask[lane*PART_WIDTH+:PART_WIDTH] =
                  write_mask[PART_LSB+:PART_WIDTH] & {PART_WIDTH{lane_write || FOLD == 1}};
            end
          end
        end else begin : g_direct
          assign row_write_address = tile_write_address;
          assign row_read_address  = tile_read_address;
          assign row_write_data    = PADDED_WIDTH'(write_data[PART_LSB+:PART_WIDTH]);
          assign row_write_mask    = PADDED_WIDTH'(write_mask[PART_LSB+:PART_WIDTH]);
        end

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] tile_write_data;
          logic [MACRO_WIDTH-1:0] tile_write_mask;
          logic [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = row_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign tile_write_mask = row_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (row_read_address),
                .waddr_in (row_write_address),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rdata_out(tile_read_data)
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (row_read_address),
                .waddr_in (row_write_address),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rdata_out(tile_read_data)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (row_read_address),
                .waddr_in (row_write_address),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rdata_out(tile_read_data)
            );
          end
        end
      end
    end
  end

  // A read in the clock of a write to the same word returns the old word
  assign read_data = memory_read_data;

endmodule

// ============================================================================
// svk_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module svk_ram_1rw
  import svk_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          FORCE_MACROS = 1'b0,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [ADDRESS_BITS-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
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

  if (!USE_MACROS) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    // Read data holds until the next read
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) begin
          memory[address] <= write_data;
        end else begin
          read_data <= memory[address];
        end
      end
    end

  end else begin : g_macro
    localparam int unsigned SPLIT = best_split(CLASS_1RW, DEPTH, WIDTH);
    localparam int unsigned PARTS = (SPLIT == 0) ? 1 : 2;
    localparam int unsigned SPLIT_WIDTH = macro_width(CLASS_1RW, (SPLIT == 0) ? 0 : SPLIT - 1);
    localparam int unsigned MAIN_WIDTH = (SPLIT == 0) ? WIDTH : (WIDTH / SPLIT_WIDTH) * SPLIT_WIDTH;
    localparam int unsigned MAIN_CHOICE = (SPLIT == 0) ? best_choice(
        CLASS_1RW, DEPTH, WIDTH
    ) : (SPLIT - 1) << CHOICE_FOLD_BITS;
    localparam int unsigned REST_CHOICE = (SPLIT == 0) ? 0 : best_choice(
        CLASS_1RW, DEPTH, WIDTH - MAIN_WIDTH
    );

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned PART_LSB = (part == 0) ? 0 : MAIN_WIDTH;
      localparam int unsigned PART_WIDTH = (part == 0) ? MAIN_WIDTH : WIDTH - MAIN_WIDTH;
      localparam int unsigned CHOICE = (part == 0) ? MAIN_CHOICE : REST_CHOICE;
      localparam int unsigned MACRO = CHOICE >> CHOICE_FOLD_BITS;
      localparam int unsigned MACRO_DEPTH = macro_depth(CLASS_1RW, MACRO);
      localparam int unsigned MACRO_WIDTH = macro_width(CLASS_1RW, MACRO);
      localparam int unsigned MACRO_ADDRESS_BITS = $clog2(MACRO_DEPTH);
      localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COLUMNS = (PART_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
      localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

      // ========================================================================
      // Address split: rows by the upper address bits
      // ========================================================================
      logic [MACRO_ADDRESS_BITS-1:0]                   tile_address;
      logic [          ROW_BITS-1:0]                   row;
      logic [          ROW_BITS-1:0]                   read_row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Padding columns of the last macro are never read
      logic [              ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROWS > 1) begin : g_rows
        assign row          = address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS];
        assign tile_address = address[MACRO_ADDRESS_BITS-1:0];
      end else begin : g_single_row
        assign row          = '0;
        assign tile_address = MACRO_ADDRESS_BITS'(address);
      end

      // The macros keep their read data through write and idle clocks
      always_ff @(posedge clk) begin
        if (enable && !write_enable) begin
          read_row_q <= row;
        end
      end

      assign read_data[PART_LSB+:PART_WIDTH] = row_read_data[read_row_q][PART_WIDTH-1:0];

      // ========================================================================
      // Macro array
      // ========================================================================
      for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
        logic                          row_enable;
        logic                          row_write;
        logic [MACRO_ADDRESS_BITS-1:0] row_address;
        logic [      PADDED_WIDTH-1:0] row_write_data;

        assign row_enable = enable & (row == ROW_BITS'(row_index));
        assign row_write  = row_enable & write_enable;

        // With several rows the address and data are gated by the row select,
        // so every row has drivers of its own and no net fans out to the
        // whole array before placement buffers it.
        if (ROWS > 1) begin : g_gated
          assign row_address = tile_address & {MACRO_ADDRESS_BITS{row_enable}};
          assign row_write_data = PADDED_WIDTH'(write_data[PART_LSB+:PART_WIDTH] &
                                                {PART_WIDTH{row_write}});
        end else begin : g_direct
          assign row_address    = tile_address;
          assign row_write_data = PADDED_WIDTH'(write_data[PART_LSB+:PART_WIDTH]);
        end

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] tile_write_data;
          logic [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = row_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_read_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == 0) begin : g_ram7_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 1) begin : g_ram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 2) begin : g_ram7_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 3) begin : g_ram7_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 4) begin : g_ram7_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 5) begin : g_ram7_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 6) begin : g_ram7_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 7) begin : g_ram7_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 8) begin : g_ram7_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 9) begin : g_ram_256x128
            fakeram_256x128 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 10) begin : g_ram_256x64
            fakeram_256x64 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 11) begin : g_ram_32x46
            fakeram_32x46 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 12) begin : g_ram_512x8
            fakeram_512x8 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 13) begin : g_ram_64x20
            fakeram_64x20 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else begin : g_ram_64x22
            fakeram_64x22 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (row_write),
                .addr_in(row_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
        end
      end
    end
  end

endmodule

// ============================================================================
// svk_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module svk_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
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
  // Synthesis defines SVK_ASAP7_MACROS; arrays of up to FLOP_LIMIT_BITS stay
  // in flops in both views.
`ifdef SVK_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Macro types, in the order of the instances below
  localparam int unsigned MACRO_TYPES = 15;

  function automatic int unsigned macro_depth(input int unsigned index);
    unique case (index)
      0:       return 128;
      1:       return 2048;
      2:       return 256;
      3:       return 256;
      4:       return 256;
      5:       return 64;
      6:       return 64;
      7:       return 64;
      8:       return 64;
      9:       return 256;
      10:      return 256;
      11:      return 32;
      12:      return 512;
      13:      return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned index);
    unique case (index)
      0:       return 64;
      1:       return 39;
      2:       return 256;
      3:       return 32;
      4:       return 34;
      5:       return 21;
      6:       return 25;
      7:       return 256;
      8:       return 28;
      9:       return 128;
      10:      return 64;
      11:      return 46;
      12:      return 8;
      13:      return 20;
      default: return 22;
    endcase
  endfunction
  // Outline plus a 2 um placement halo on every side, in 0.001 um^2
  function automatic longint unsigned macro_footprint(input int unsigned index);
    unique case (index)
      0:       return 530432;
      1:       return 4150698;
      2:       return 3278000;
      3:       return 568560;
      4:       return 594780;
      5:       return 144552;
      6:       return 171100;
      7:       return 1892300;
      8:       return 186300;
      9:       return 1823360;
      10:      return 953120;
      11:      return 153216;
      12:      return 376280;
      13:      return 141664;
      default: return 150328;
    endcase
  endfunction

  // Single-port macros have no write mask, so words are never folded
  localparam int unsigned FOLD_LIMIT_BITS = 0;

  // A choice is the macro type times 8 plus log2 of the fold.
  function automatic int unsigned part_tiles(input int unsigned width, input int unsigned choice);
    int unsigned index;
    int unsigned fold_bits;
    int unsigned words;
    index     = choice / 8;
    fold_bits = choice % 8;
    words     = (DEPTH + (1 << fold_bits) - 1) >> fold_bits;
    return ((words + macro_depth(
        index
    ) - 1) / macro_depth(
        index
    )) * (((width << fold_bits) + macro_width(
        index
    ) - 1) / macro_width(
        index
    ));
  endfunction

  function automatic longint unsigned part_footprint(input int unsigned width,
                                                     input int unsigned choice);
    return 64'(part_tiles(width, choice)) * macro_footprint(choice / 8);
  endfunction

  function automatic bit better(input longint unsigned footprint, input int unsigned tiles,
                                input longint unsigned best_footprint,
                                input int unsigned best_tiles);
    return footprint < best_footprint || (footprint == best_footprint && tiles < best_tiles);
  endfunction

  // Least footprint, then fewest macros, then the earlier type and fold
  function automatic int unsigned best_choice(input int unsigned width);
    int unsigned best = 0;
    for (int unsigned index = 0; index < MACRO_TYPES; index++) begin
      for (int unsigned fold_bits = 0; fold_bits <= FOLD_LIMIT_BITS; fold_bits++) begin
        int unsigned choice;
        choice = index * 8 + fold_bits;
        if ((fold_bits == 0 || (width << fold_bits) <= macro_width(
                index
            )) && better(
                part_footprint(
                    width, choice
                ),
                part_tiles(
                    width, choice
                ),
                part_footprint(
                    width, best
                ),
                part_tiles(
                    width, best)
            )) begin
          best = choice;
        end
      end
    end
    return best;
  endfunction

  // Split into whole columns of one type and a rest that chooses again, when
  // that beats a single choice. The result is the type plus one, or 0.
  function automatic int unsigned best_split();
    int unsigned     best = 0;
    longint unsigned best_footprint;
    int unsigned     best_tiles;
    best_footprint = part_footprint(WIDTH, best_choice(WIDTH));
    best_tiles     = part_tiles(WIDTH, best_choice(WIDTH));
    for (int unsigned index = 0; index < MACRO_TYPES; index++) begin
      int unsigned     main;
      int unsigned     rest;
      longint unsigned footprint;
      int unsigned     tiles;
      main = (WIDTH / macro_width(index)) * macro_width(index);
      rest = WIDTH - main;
      if (main != 0 && rest != 0) begin
        footprint = part_footprint(main, index * 8) + part_footprint(rest, best_choice(rest));
        tiles     = part_tiles(main, index * 8) + part_tiles(rest, best_choice(rest));
        if (better(footprint, tiles, best_footprint, best_tiles)) begin
          best           = index + 1;
          best_footprint = footprint;
          best_tiles     = tiles;
        end
      end
    end
    return best;
  endfunction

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
    localparam int unsigned SPLIT = best_split();
    localparam int unsigned PARTS = (SPLIT == 0) ? 1 : 2;
    localparam int unsigned SPLIT_WIDTH = macro_width((SPLIT == 0) ? 0 : SPLIT - 1);
    localparam int unsigned MAIN_WIDTH = (SPLIT == 0) ? WIDTH : (WIDTH / SPLIT_WIDTH) * SPLIT_WIDTH;
    localparam int unsigned MAIN_CHOICE = (SPLIT == 0) ? best_choice(WIDTH) : (SPLIT - 1) * 8;
    localparam int unsigned REST_CHOICE = (SPLIT == 0) ? 0 : best_choice(WIDTH - MAIN_WIDTH);

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned PART_LSB = (part == 0) ? 0 : MAIN_WIDTH;
      localparam int unsigned PART_WIDTH = (part == 0) ? MAIN_WIDTH : WIDTH - MAIN_WIDTH;
      localparam int unsigned CHOICE = (part == 0) ? MAIN_CHOICE : REST_CHOICE;
      localparam int unsigned MACRO = CHOICE / 8;
      localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
      localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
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
      logic [      PADDED_WIDTH-1:0]                   padded_write_data;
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

      assign padded_write_data = PADDED_WIDTH'(write_data[PART_LSB+:PART_WIDTH]);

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
        logic row_enable;

        assign row_enable = enable & (row == ROW_BITS'(row_index));

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] tile_write_data;
          logic [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_read_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == 0) begin : g_ram7_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 1) begin : g_ram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 2) begin : g_ram7_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 3) begin : g_ram7_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 4) begin : g_ram7_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 5) begin : g_ram7_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 6) begin : g_ram7_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 7) begin : g_ram7_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 8) begin : g_ram7_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 9) begin : g_ram_256x128
            fakeram_256x128 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 10) begin : g_ram_256x64
            fakeram_256x64 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 11) begin : g_ram_32x46
            fakeram_32x46 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 12) begin : g_ram_512x8
            fakeram_512x8 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == 13) begin : g_ram_64x20
            fakeram_64x20 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end else begin : g_ram_64x22
            fakeram_64x22 u_macro (
                .clk   (clk),
                .ce_in (row_enable),
                .we_in (write_enable),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
        end
      end
    end
  end

endmodule

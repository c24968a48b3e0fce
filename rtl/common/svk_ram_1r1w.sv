// ============================================================================
// svk_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module svk_ram_1r1w #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          BYPASS       = 1'b0,
    localparam int unsigned ADDRESS_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic                    write_enable,
    input logic [ADDRESS_BITS-1:0] write_address,
    input logic [       WIDTH-1:0] write_data,

    input  logic                    read_enable,
    input  logic [ADDRESS_BITS-1:0] read_address,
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
  localparam int unsigned MACRO_TYPES = 3;

  function automatic int unsigned macro_depth(input int unsigned index);
    unique case (index)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned index);
    unique case (index)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  // Outline plus a 2 um placement halo on every side, in 0.001 um^2
  function automatic longint unsigned macro_footprint(input int unsigned index);
    unique case (index)
      0:       return 464736;
      1:       return 395520;
      default: return 209664;
    endcase
  endfunction

  // Narrow words are folded, FOLD of them to a macro word, with the write
  // mask selecting the lane.
  localparam int unsigned FOLD_LIMIT_BITS = 6;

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

  logic [WIDTH-1:0] memory_read_data;
  logic             bypass_hit;
  logic [WIDTH-1:0] bypass_data;

  if (!USE_MACROS) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    // Array, contents undefined at start
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        memory_read_data <= memory[read_address];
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
      localparam int unsigned FOLD_BITS = CHOICE % 8;
      localparam int unsigned FOLD = 1 << FOLD_BITS;
      localparam int unsigned LANE_BITS = (FOLD_BITS > 0) ? FOLD_BITS : 1;
      localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
      localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
      localparam int unsigned MACRO_ADDRESS_BITS = $clog2(MACRO_DEPTH);
      localparam int unsigned WORDS = (DEPTH + FOLD - 1) / FOLD;
      localparam int unsigned WORD_ADDRESS_BITS = ADDRESS_BITS - FOLD_BITS;
      localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COLUMNS = (PART_WIDTH * FOLD + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
      localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

      // ========================================================================
      // Address split: lane by the low bits, rows by the upper bits
      // ========================================================================
      logic [ WORD_ADDRESS_BITS-1:0]                   word_write_address;
      logic [ WORD_ADDRESS_BITS-1:0]                   word_read_address;
      logic [         LANE_BITS-1:0]                   write_lane;
      logic [         LANE_BITS-1:0]                   read_lane;
      logic [         LANE_BITS-1:0]                   read_lane_q;
      logic [MACRO_ADDRESS_BITS-1:0]                   tile_write_address;
      logic [MACRO_ADDRESS_BITS-1:0]                   tile_read_address;
      logic [          ROW_BITS-1:0]                   write_row;
      logic [          ROW_BITS-1:0]                   read_row;
      logic [          ROW_BITS-1:0]                   read_row_q;
      logic [      PADDED_WIDTH-1:0]                   padded_write_data;
      logic [      PADDED_WIDTH-1:0]                   padded_write_mask;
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

      // Every lane carries the write data, the mask picks the one written
      always_comb begin
        padded_write_data = '0;
        padded_write_mask = '0;
        for (int lane = 0; lane < FOLD; lane++) begin
          padded_write_data[lane*PART_WIDTH+:PART_WIDTH] = write_data[PART_LSB+:PART_WIDTH];
          padded_write_mask[lane*PART_WIDTH+:PART_WIDTH] = {PART_WIDTH{32'(write_lane) == lane}};
        end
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
        logic row_write;
        logic row_read;

        assign row_write = write_enable & (write_row == ROW_BITS'(row));
        assign row_read  = read_enable & (read_row == ROW_BITS'(row));

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] tile_write_data;
          logic [MACRO_WIDTH-1:0] tile_write_mask;
          logic [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign tile_write_mask = padded_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (tile_read_address),
                .waddr_in (tile_write_address),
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
                .raddr_in (tile_read_address),
                .waddr_in (tile_write_address),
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
                .raddr_in (tile_read_address),
                .waddr_in (tile_write_address),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rdata_out(tile_read_data)
            );
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read-during-write bypass
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (read_enable) begin
      bypass_hit  <= BYPASS && write_enable && (write_address == read_address);
      bypass_data <= write_data;
    end
  end

  assign read_data = bypass_hit ? bypass_data : memory_read_data;

endmodule

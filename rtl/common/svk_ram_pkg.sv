// ============================================================================
// svk_ram_pkg.sv : ASAP7 macro table and tiling choice
// ============================================================================

package svk_ram_pkg;

  // --------------------------------------------------------------------------
  // Flop limit and macro classes
  // --------------------------------------------------------------------------
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  typedef enum logic {
    CLASS_1R1W,
    CLASS_1RW
  } macro_class_e;

  // A choice is the macro type times 8 plus log2 of the fold
  localparam int unsigned CHOICE_FOLD_BITS = 3;

  // --------------------------------------------------------------------------
  // Macro table, in the order of the instances in the wrappers
  // --------------------------------------------------------------------------
  function automatic int unsigned macro_types(input macro_class_e kind);
    return (kind == CLASS_1R1W) ? 3 : 15;
  endfunction

  function automatic int unsigned macro_depth(input macro_class_e kind, input int unsigned index);
    if (kind == CLASS_1R1W) begin
      unique case (index)
        0:       return 128;
        1:       return 64;
        default: return 32;
      endcase
    end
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

  function automatic int unsigned macro_width(input macro_class_e kind, input int unsigned index);
    if (kind == CLASS_1R1W) begin
      unique case (index)
        0:       return 64;
        1:       return 64;
        default: return 46;
      endcase
    end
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
  function automatic longint unsigned macro_footprint(input macro_class_e kind,
                                                      input int unsigned index);
    if (kind == CLASS_1R1W) begin
      unique case (index)
        0:       return 464736;
        1:       return 395520;
        default: return 209664;
      endcase
    end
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

  // Narrow 1R1W words are folded, up to 64 to a macro word, with the write
  // mask selecting the lane. Single-port macros have no mask.
  function automatic int unsigned fold_limit_bits(input macro_class_e kind);
    return (kind == CLASS_1R1W) ? 6 : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Tiling cost of one part
  // --------------------------------------------------------------------------
  function automatic int unsigned part_tiles(input macro_class_e kind, input int unsigned depth,
                                             input int unsigned width, input int unsigned choice);
    int unsigned index;
    int unsigned fold_bits;
    int unsigned words;
    int unsigned rows;
    int unsigned columns;
    index     = choice >> CHOICE_FOLD_BITS;
    fold_bits = choice % (1 << CHOICE_FOLD_BITS);
    words     = (depth + (1 << fold_bits) - 1) >> fold_bits;
    rows      = (words + macro_depth(kind, index) - 1) / macro_depth(kind, index);
    columns   = ((width << fold_bits) + macro_width(kind, index) - 1) / macro_width(kind, index);
    return rows * columns;
  endfunction

  function automatic longint unsigned part_footprint(
      input macro_class_e kind, input int unsigned depth, input int unsigned width,
      input int unsigned choice);
    return 64'(part_tiles(kind, depth, width, choice)) *
        macro_footprint(kind, choice >> CHOICE_FOLD_BITS);
  endfunction

  function automatic bit better(input longint unsigned footprint, input int unsigned tiles,
                                input longint unsigned best_footprint,
                                input int unsigned best_tiles);
    return footprint < best_footprint || (footprint == best_footprint && tiles < best_tiles);
  endfunction

  // --------------------------------------------------------------------------
  // Choices
  // --------------------------------------------------------------------------
  // Least footprint, then fewest macros, then the earlier type and fold
  function automatic int unsigned best_choice(input macro_class_e kind, input int unsigned depth,
                                              input int unsigned width);
    int unsigned best = 0;
    for (int unsigned index = 0; index < macro_types(kind); index++) begin
      for (int unsigned fold_bits = 0; fold_bits <= fold_limit_bits(kind); fold_bits++) begin
        int unsigned choice;
        choice = (index << CHOICE_FOLD_BITS) + fold_bits;
        if ((fold_bits == 0 || (width << fold_bits) <= macro_width(
                kind, index
            )) && better(
                part_footprint(
                    kind, depth, width, choice
                ),
                part_tiles(
                    kind, depth, width, choice
                ),
                part_footprint(
                    kind, depth, width, best
                ),
                part_tiles(
                    kind, depth, width, best)
            )) begin
          best = choice;
        end
      end
    end
    return best;
  endfunction

  // Whole columns of one type and a rest that chooses again, when that beats
  // a single choice. The result is the type plus one, or 0 for no split.
  function automatic int unsigned best_split(input macro_class_e kind, input int unsigned depth,
                                             input int unsigned width);
    int unsigned     best;
    longint unsigned best_footprint;
    int unsigned     best_tiles;
    best           = 0;
    best_footprint = part_footprint(kind, depth, width, best_choice(kind, depth, width));
    best_tiles     = part_tiles(kind, depth, width, best_choice(kind, depth, width));
    for (int unsigned index = 0; index < macro_types(kind); index++) begin
      int unsigned     main;
      int unsigned     rest;
      longint unsigned footprint;
      int unsigned     tiles;
      main = (width / macro_width(kind, index)) * macro_width(kind, index);
      rest = width - main;
      if (main != 0 && rest != 0) begin
        footprint = part_footprint(kind, depth, main, index << CHOICE_FOLD_BITS) +
            part_footprint(kind, depth, rest, best_choice(kind, depth, rest));
        tiles = part_tiles(kind, depth, main, index << CHOICE_FOLD_BITS) +
            part_tiles(kind, depth, rest, best_choice(kind, depth, rest));
        if (better(footprint, tiles, best_footprint, best_tiles)) begin
          best           = index + 1;
          best_footprint = footprint;
          best_tiles     = tiles;
        end
      end
    end
    return best;
  endfunction

endpackage

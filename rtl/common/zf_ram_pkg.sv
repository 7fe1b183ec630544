// RAM macro catalogue and tiling choice

// Every user takes only part of the catalogue
/* verilator lint_off UNUSEDPARAM */
package zf_ram_pkg;

  // Macros of the platform
  typedef enum logic [4:0] {
    FAKERAM7_256X256,
    FAKERAM7_64X256,
    FAKERAM7_2048X39,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_128X64,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_512X8,
    FAKERAM_32X46,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46
  } zf_ram_macro_e;

  localparam int unsigned NUM_MACROS = 18;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Placement halo on every side of a macro, in nm
  localparam longint unsigned MACRO_HALO_NM = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned outline_x_nm;
    int unsigned outline_y_nm;
    logic        regfile;
  } macro_info_t;

  // Shape and LEF outline of a macro
  function automatic macro_info_t macro_info(zf_ram_macro_e macro);
    case (macro)
      FAKERAM7_256X256:   return '{256, 256, 33250, 84000, 1'b0};
      FAKERAM7_64X256:    return '{64, 256, 33250, 46800, 1'b0};
      FAKERAM7_2048X39:   return '{2048, 39, 20330, 166600, 1'b0};
      FAKERAM7_256X32:    return '{256, 32, 8360, 42000, 1'b0};
      FAKERAM7_256X34:    return '{256, 34, 8930, 42000, 1'b0};
      FAKERAM7_128X64:    return '{128, 64, 16720, 21600, 1'b0};
      FAKERAM7_64X21:     return '{64, 21, 5510, 11200, 1'b0};
      FAKERAM7_64X25:     return '{64, 25, 13110, 6000, 1'b0};
      FAKERAM7_64X28:     return '{64, 28, 14630, 6000, 1'b0};
      FAKERAM_256X128:    return '{256, 128, 16720, 84000, 1'b0};
      FAKERAM_256X64:     return '{256, 64, 16720, 42000, 1'b0};
      FAKERAM_512X8:      return '{512, 8, 4180, 42000, 1'b0};
      FAKERAM_32X46:      return '{32, 46, 6080, 11200, 1'b0};
      FAKERAM_64X20:      return '{64, 20, 5320, 11200, 1'b0};
      FAKERAM_64X22:      return '{64, 22, 5890, 11200, 1'b0};
      FAKEREGFILE_128X64: return '{128, 64, 8360, 33600, 1'b1};
      FAKEREGFILE_64X64:  return '{64, 64, 8360, 28000, 1'b1};
      FAKEREGFILE_32X46:  return '{32, 46, 6080, 16800, 1'b1};
    endcase
  endfunction

  function automatic int unsigned macro_depth(zf_ram_macro_e macro);
    return macro_info(macro).depth;
  endfunction

  function automatic int unsigned macro_width(zf_ram_macro_e macro);
    return macro_info(macro).width;
  endfunction

  function automatic int unsigned tile_rows(zf_ram_macro_e macro, int unsigned depth);
    return (depth + macro_depth(macro) - 1) / macro_depth(macro);
  endfunction

  function automatic int unsigned tile_cols(zf_ram_macro_e macro, int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  // Pick the macro whose tiling takes the least placed area, counting the
  // halo, so that a shape does not end up as hundreds of tiny macros. Ties
  // go to the tiling with fewer macros.
  function automatic zf_ram_macro_e pick_macro(int unsigned depth, int unsigned width,
                                               logic regfile);
    zf_ram_macro_e best;
    longint unsigned best_area;
    longint unsigned best_tiles;
    longint unsigned tiles;
    longint unsigned area;
    int unsigned rows;
    int unsigned cols;
    macro_info_t info;
    logic found;

    best = FAKERAM7_256X256;
    best_area = 0;
    best_tiles = 0;
    found = 1'b0;
    for (int unsigned index = 0; index < NUM_MACROS; index++) begin
      info = macro_info(zf_ram_macro_e'(index));
      if (info.regfile == regfile) begin
        rows = (depth + info.depth - 1) / info.depth;
        cols = (width + info.width - 1) / info.width;
        tiles = longint'(rows) * longint'(cols);
        area = tiles * (longint'(info.outline_x_nm) + 2 * MACRO_HALO_NM) *
            (longint'(info.outline_y_nm) + 2 * MACRO_HALO_NM);
        if (!found || area < best_area || (area == best_area && tiles < best_tiles)) begin
          found = 1'b1;
          best = zf_ram_macro_e'(index);
          best_area = area;
          best_tiles = tiles;
        end
      end
    end
    return best;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */

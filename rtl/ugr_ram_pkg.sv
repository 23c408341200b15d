package ugr_ram_pkg;

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned AREA_MARGIN_PERCENT = 5;
  localparam int unsigned MACRO_KINDS_MAX = 9;

  // area is the liberty cell area in thousandths of a square micron
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  typedef macro_t [MACRO_KINDS_MAX-1:0] macro_table_t;

  // single-port fakeram7 macros of the platform
  localparam int unsigned SP_MACRO_KINDS = 9;
  localparam macro_table_t SP_MACROS = {
    macro_t'{depth: 64, width: 21, area: 56435},
    macro_t'{depth: 64, width: 25, area: 67185},
    macro_t'{depth: 64, width: 28, area: 75247},
    macro_t'{depth: 2048, width: 39, area: 3353857},
    macro_t'{depth: 256, width: 34, area: 365484},
    macro_t'{depth: 256, width: 32, area: 343985},
    macro_t'{depth: 128, width: 64, area: 343985},
    macro_t'{depth: 64, width: 256, area: 1517411},
    macro_t'{depth: 256, width: 256, area: 2751883}
  };

  // 1R1W fakeregfile macros of the platform
  localparam int unsigned RF_MACRO_KINDS = 3;
  localparam macro_table_t RF_MACROS = {
    {(MACRO_KINDS_MAX - RF_MACRO_KINDS) {macro_t'('0)}},
    macro_t'{depth: 32, width: 46, area: 82413},
    macro_t'{depth: 64, width: 64, area: 229324},
    macro_t'{depth: 128, width: 64, area: 275188}
  };

  function automatic int unsigned macro_tiles(int unsigned width, int unsigned depth,
                                              int unsigned macro_width, int unsigned macro_depth);
    return ((width + macro_width - 1) / macro_width) * ((depth + macro_depth - 1) / macro_depth);
  endfunction

  // Of the tilings within AREA_MARGIN_PERCENT of the least area, take the one with the fewest
  // macros, then the smaller. Fewer large macros place and route more easily than many small ones
  // of nearly the same area.
  function automatic int unsigned pick_macro(int unsigned width, int unsigned depth,
                                             macro_table_t macros, int unsigned kinds);
    int unsigned least_area = '1;
    int unsigned best_area = '1;
    int unsigned best_tiles = '1;
    int unsigned best_kind = 0;
    longint area_limit;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      int unsigned tiles = macro_tiles(width, depth, macros[kind].width, macros[kind].depth);
      int unsigned area = tiles * macros[kind].area;
      if (area < least_area) begin
        least_area = area;
      end
    end
    area_limit = longint'(least_area) * (100 + longint'(AREA_MARGIN_PERCENT));

    for (int unsigned kind = 0; kind < kinds; kind++) begin
      int unsigned tiles = macro_tiles(width, depth, macros[kind].width, macros[kind].depth);
      int unsigned area = tiles * macros[kind].area;
      bit near_least = longint'(area) * 100 <= area_limit;
      if (near_least && (tiles < best_tiles || (tiles == best_tiles && area < best_area))) begin
        best_area  = area;
        best_tiles = tiles;
        best_kind  = kind;
      end
    end
    return best_kind;
  endfunction

endpackage

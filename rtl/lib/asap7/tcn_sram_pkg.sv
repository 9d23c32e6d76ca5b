package tcn_sram_pkg;

  typedef struct packed {
    logic        two_port;
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } tcn_macro_t;

  // platform macros; area is the LEF outline grown by the 2 um placement halo, in um^2
  localparam int unsigned MACROS = 15;
  localparam tcn_macro_t MACRO_LIST[MACROS] = '{
      '{two_port: 1'b0, depth: 2048, width: 39, area: 4151},
      '{two_port: 1'b0, depth: 256, width: 256, area: 3278},
      '{two_port: 1'b0, depth: 64, width: 256, area: 1892},
      '{two_port: 1'b0, depth: 256, width: 32, area: 569},
      '{two_port: 1'b0, depth: 256, width: 34, area: 595},
      '{two_port: 1'b0, depth: 128, width: 64, area: 530},
      '{two_port: 1'b0, depth: 64, width: 21, area: 145},
      '{two_port: 1'b0, depth: 64, width: 25, area: 171},
      '{two_port: 1'b0, depth: 64, width: 28, area: 186},
      '{two_port: 1'b0, depth: 256, width: 128, area: 1823},
      '{two_port: 1'b0, depth: 256, width: 64, area: 953},
      '{two_port: 1'b0, depth: 512, width: 8, area: 376},
      '{two_port: 1'b1, depth: 128, width: 64, area: 465},
      '{two_port: 1'b1, depth: 64, width: 64, area: 396},
      '{two_port: 1'b1, depth: 32, width: 46, area: 210}
  };

  function automatic int unsigned macro_tiles(int unsigned depth, int unsigned width,
                                              int unsigned macro_depth, int unsigned macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // the macro of the given port type whose tiling takes fewest macros, then least area; the
  // count comes first because every macro adds its own power ring, pin access and halo
  function automatic int unsigned pick_macro(int unsigned depth, int unsigned width,
                                             logic two_port);
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    best       = MACROS;
    best_count = 0;
    best_area  = 0;
    for (int unsigned m = 0; m < MACROS; m++) begin
      int unsigned count;
      int unsigned area;
      count = macro_tiles(depth, width, MACRO_LIST[m].depth, MACRO_LIST[m].width);
      area  = count * MACRO_LIST[m].area;
      if ((MACRO_LIST[m].two_port == two_port)
          && ((best == MACROS) || (count < best_count)
              || ((count == best_count) && (area < best_area)))) begin
        best       = m;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

endpackage

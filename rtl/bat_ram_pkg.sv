// =============================================================================
// bat_ram_pkg.sv: ASAP7 RAM macro table and tile choice
// =============================================================================

package bat_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FLOP_MAX_BITS = 4096;

  // A 1R1W array needing more register-file tiles than this is refused
  localparam int RF_MAX_TILES = 4;

  // ===========================================================================
  // One-port macros
  // ===========================================================================
  // The cost is the footprint with the 2 um placement halo on every side, in
  // units of 0.01 um2, from the macro LEF sizes.
  localparam int SP_MACROS = 9;

  localparam int SP_2048X39 = 0;
  localparam int SP_256X256 = 1;
  localparam int SP_256X32 = 2;
  localparam int SP_256X34 = 3;
  localparam int SP_128X64 = 4;
  localparam int SP_64X21 = 5;
  localparam int SP_64X25 = 6;
  localparam int SP_64X28 = 7;
  localparam int SP_64X256 = 8;

  localparam int SP_DEPTH[SP_MACROS] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int SP_WIDTH[SP_MACROS] = '{39, 256, 32, 34, 64, 21, 25, 28, 256};
  localparam int SP_COST[SP_MACROS] = '{
      415070,
      327800,
      56856,
      59478,
      53043,
      14455,
      17110,
      18630,
      189230
  };

  // ===========================================================================
  // Register-file macros, one read and one write port
  // ===========================================================================
  localparam int RF_MACROS = 3;

  localparam int RF_128X64 = 0;
  localparam int RF_64X64 = 1;
  localparam int RF_32X46 = 2;

  localparam int RF_DEPTH[RF_MACROS] = '{128, 64, 32};
  localparam int RF_WIDTH[RF_MACROS] = '{64, 64, 46};
  localparam int RF_COST[RF_MACROS] = '{46474, 39552, 20966};

  // ===========================================================================
  // Tile choice
  // ===========================================================================
  function automatic int tiles(int depth, int width, int tile_depth, int tile_width);
    return ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
  endfunction

  function automatic int sp_pick(int depth, int width);
    int best = 0;
    longint best_cost = -1;
    for (int macro = 0; macro < SP_MACROS; macro++) begin
      longint cost = longint'(tiles(
          depth, width, SP_DEPTH[macro], SP_WIDTH[macro]
      )) * SP_COST[macro];
      if (best_cost < 0 || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int rf_pick(int depth, int width);
    int best = 0;
    longint best_cost = -1;
    for (int macro = 0; macro < RF_MACROS; macro++) begin
      longint cost = longint'(tiles(
          depth, width, RF_DEPTH[macro], RF_WIDTH[macro]
      )) * RF_COST[macro];
      if (best_cost < 0 || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage

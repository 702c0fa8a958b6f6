// =============================================================================
// bpdc_ram_macro_pkg.sv : macro tile table and tile choice
// =============================================================================

`ifdef BPDC_MACROS

package bpdc_ram_macro_pkg;

  // ===========================================================================
  // Tile table
  // ===========================================================================

  // Arrays of more bits than this are tiled from macros, smaller ones stay
  // in flops
  localparam int unsigned MacroMinBits = 4096;

  // fakeram7_128x64, _256x32, _256x34, _64x256, _256x256, _2048x39, then
  // fakeregfile_32x46, _64x64, _128x64
  localparam int unsigned NumTiles = 9;
  localparam int unsigned SpFirst = 0;
  localparam int unsigned SpKinds = 6;
  localparam int unsigned RegfileFirst = 6;
  localparam int unsigned RegfileKinds = 3;

  localparam int unsigned TileDepths[NumTiles] = '{128, 256, 256, 64, 256, 2048, 32, 64, 128};
  localparam int unsigned TileWidths[NumTiles] = '{64, 32, 34, 256, 256, 39, 46, 64, 64};
  localparam int unsigned TileAreas[NumTiles] = '{344, 344, 365, 1517, 2752, 3354, 82, 229, 275};
  localparam bit TileMasked[NumTiles] = '{0, 0, 0, 0, 0, 0, 1, 1, 1};

  // Every tile also costs its halo, straps and a leg of the read mux. This is
  // counted as a fixed area so that a few large tiles beat many small ones.
  localparam int unsigned TileOverhead = 400;

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  // Narrow entries are packed several to a tile word and written under the
  // tile's bit mask. The count is a power of two so that the address splits.
  // Tiles without a bit mask hold one entry a word.
  function automatic int unsigned pack_count(int unsigned kind, int unsigned width);
    int unsigned count;
    count = 1;
    if (TileMasked[kind]) begin
      while (2 * count * width <= TileWidths[kind]) begin
        count = 2 * count;
      end
    end
    return count;
  endfunction

  function automatic int unsigned tile_cost(int unsigned kind, int unsigned depth,
                                            int unsigned width);
    int unsigned words;
    int unsigned rows;
    int unsigned cols;
    words = (depth + pack_count(kind, width) - 1) / pack_count(kind, width);
    rows  = (words + TileDepths[kind] - 1) / TileDepths[kind];
    cols  = (pack_count(kind, width) * width + TileWidths[kind] - 1) / TileWidths[kind];
    return rows * cols * (TileAreas[kind] + TileOverhead);
  endfunction

  // Index from first, the earlier kind on a tie
  function automatic int unsigned cheapest_kind(int unsigned first, int unsigned kinds,
                                                int unsigned depth, int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < kinds; kind++) begin
      if (tile_cost(first + kind, depth, width) < tile_cost(first + best, depth, width)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage

`endif

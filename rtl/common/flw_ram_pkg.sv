// =============================================================================
// flw_ram_pkg.sv : RAM wrapper macro choice and tiling
// =============================================================================

package flw_ram_pkg;

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  // Every wrapper offers three shapes, with their Liberty area in 0.001 um2
  localparam int SHAPES = 3;

  typedef struct packed {
    int     depth;
    int     width;
    longint area;
  } shape_t;

  typedef shape_t shape_table_t[SHAPES];

  // Macro choice of one array, with the tiling that the wrapper builds
  typedef struct packed {
    bit use_macros;
    int shape;
    int macro_depth;
    int macro_width;
    int rows;
    int columns;
    int tiled_bits;
  } tiling_t;

  // Arrays of up to 4,096 bits, and those shallower than 16 words, whose
  // macros would leave most rows empty, are built from registers
  localparam int REGISTER_BITS = 4096;
  localparam int REGISTER_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  // Smallest macro area in whole um2, then fewest macros
  function automatic int pick_shape(shape_table_t shapes, int depth, int width);
    int best = 0;
    int best_count = tiles(depth, shapes[0].depth) * tiles(width, shapes[0].width);
    longint best_area = longint'(best_count) * shapes[0].area / 1000;
    for (int s = 1; s < SHAPES; s++) begin
      int count = tiles(depth, shapes[s].depth) * tiles(width, shapes[s].width);
      longint area = longint'(count) * shapes[s].area / 1000;
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best = s;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic tiling_t choose_tiling(shape_table_t shapes, int depth, int width);
    tiling_t tiling;
    tiling.use_macros = (depth * width > REGISTER_BITS) && (depth >= REGISTER_DEPTH);
    tiling.shape = pick_shape(shapes, depth, width);
    tiling.macro_depth = shapes[tiling.shape].depth;
    tiling.macro_width = shapes[tiling.shape].width;
    if (tiling.use_macros) begin
      tiling.rows = tiles(depth, tiling.macro_depth);
      tiling.columns = tiles(width, tiling.macro_width);
      tiling.tiled_bits = tiling.rows * tiling.columns * tiling.macro_depth * tiling.macro_width;
    end else begin
      tiling.rows = 0;
      tiling.columns = 0;
      tiling.tiled_bits = depth * width;
    end
    return tiling;
  endfunction

endpackage

package ks_ram_pkg;

  // arrays up to this size stay in flops
  localparam int FLOP_BITS_MAX = 4096;

  // one-port macros
  localparam int SP_MACROS = 15;
  localparam int SP_DEPTH[SP_MACROS] = '{
      256,
      64,
      256,
      256,
      128,
      256,
      256,
      2048,
      512,
      32,
      64,
      64,
      64,
      64,
      64
  };
  localparam int SP_WIDTH[SP_MACROS] = '{
      256,
      256,
      128,
      64,
      64,
      32,
      34,
      39,
      8,
      46,
      28,
      25,
      22,
      21,
      20
  };

  // LEF outlines in units of 10 nm
  localparam int SP_SIZE_X[SP_MACROS] = '{
      3325,
      3325,
      1672,
      1672,
      1672,
      836,
      893,
      2033,
      418,
      608,
      1463,
      1311,
      589,
      551,
      532
  };
  localparam int SP_SIZE_Y[SP_MACROS] = '{
      8400,
      4680,
      8400,
      4200,
      2160,
      4200,
      4200,
      16660,
      4200,
      1120,
      600,
      600,
      1120,
      1120,
      1120
  };

  // 1R1W macros
  localparam int RF_MACROS = 3;
  localparam int RF_DEPTH[RF_MACROS] = '{128, 64, 32};
  localparam int RF_WIDTH[RF_MACROS] = '{64, 64, 46};
  localparam int RF_SIZE_X[RF_MACROS] = '{836, 836, 608};
  localparam int RF_SIZE_Y[RF_MACROS] = '{3360, 2800, 1680};

  // Tilings are compared by outline plus the 2 um placement halo on each side, so that a few large
  // macros win over many small ones of the same bit area.
  localparam longint HALO = 400;

  function automatic int ceil_div(input int value, input int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int tiles(input int width, input int depth, input int macro_width,
                               input int macro_depth);
    return ceil_div(width, macro_width) * ceil_div(depth, macro_depth);
  endfunction

  function automatic longint footprint(input int count, input int size_x, input int size_y);
    return longint'(count) * (longint'(size_x) + HALO) * (longint'(size_y) + HALO);
  endfunction

  function automatic int sp_macro(input int width, input int depth);
    int best;
    best = 0;
    for (int m = 1; m < SP_MACROS; m++) begin
      int count;
      int best_count;
      count = tiles(width, depth, SP_WIDTH[m], SP_DEPTH[m]);
      best_count = tiles(width, depth, SP_WIDTH[best], SP_DEPTH[best]);
      if (footprint(
              count, SP_SIZE_X[m], SP_SIZE_Y[m]
          ) < footprint(
              best_count, SP_SIZE_X[best], SP_SIZE_Y[best]
          ))
        best = m;
    end
    return best;
  endfunction

  // Entries a 1R1W macro word holds side by side, written one at a time through the write mask.
  // Only a power of two is taken, so that the entry is picked by the low address bits.
  function automatic int rf_pack(input int width, input int depth, input int macro_width,
                                 input int macro_depth);
    int best;
    best = 1;
    for (int pack = 2; pack * width <= macro_width; pack *= 2) begin
      if (tiles(
              width * pack, ceil_div(depth, pack), macro_width, macro_depth
          ) < tiles(
              width * best, ceil_div(depth, best), macro_width, macro_depth
          ))
        best = pack;
    end
    return best;
  endfunction

  function automatic int rf_tiles(input int width, input int depth, input int macro_width,
                                  input int macro_depth);
    int pack;
    pack = rf_pack(width, depth, macro_width, macro_depth);
    return tiles(width * pack, ceil_div(depth, pack), macro_width, macro_depth);
  endfunction

  function automatic int rf_macro(input int width, input int depth);
    int best;
    best = 0;
    for (int m = 1; m < RF_MACROS; m++) begin
      if (footprint(
              rf_tiles(width, depth, RF_WIDTH[m], RF_DEPTH[m]), RF_SIZE_X[m], RF_SIZE_Y[m]
          ) < footprint(
              rf_tiles(
                  width, depth, RF_WIDTH[best], RF_DEPTH[best]
              ),
              RF_SIZE_X[best],
              RF_SIZE_Y[best]
          ))
        best = m;
    end
    return best;
  endfunction

  function automatic bit use_flops(input int width, input int depth);
    return width * depth <= FLOP_BITS_MAX;
  endfunction

  // An index past the last entry reads with its top bit cleared, so that a flop array whose depth
  // is no power of two gives a defined entry from any state, as the equivalence check with x free
  // needs. The width must be the one that the depth needs, so that the folded index lies below the
  // depth. An index below the depth passes unchanged.
  function automatic int unsigned index_in_range(input int unsigned index, input int unsigned depth,
                                                 input int unsigned width);
    return (index >= depth) ? index & ~(32'd1 << (width - 1)) : index;
  endfunction

endpackage

package lmj_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FlopLimitBits = 4096;

  // placement halo on every side of a macro, in nm
  localparam longint unsigned MacroHaloNm = 2000;

  // single port macros, in order of preference on a tie
  localparam int unsigned SpMacros = 9;

  localparam int unsigned SpDepth[SpMacros] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int unsigned SpWidth[SpMacros] = '{39, 256, 32, 34, 64, 21, 25, 256, 28};
  localparam longint unsigned SpSizeXNm[SpMacros] = '{
      20330,
      33250,
      8360,
      8930,
      16720,
      5510,
      13110,
      33250,
      14630
  };
  localparam longint unsigned SpSizeYNm[SpMacros] = '{
      166600,
      84000,
      42000,
      42000,
      21600,
      11200,
      6000,
      46800,
      6000
  };

  // one read one write macros
  localparam int unsigned RfMacros = 3;

  localparam int unsigned RfDepth[RfMacros] = '{128, 64, 32};
  localparam int unsigned RfWidth[RfMacros] = '{64, 64, 46};
  localparam longint unsigned RfSizeXNm[RfMacros] = '{8360, 8360, 6080};
  localparam longint unsigned RfSizeYNm[RfMacros] = '{33600, 28000, 16800};

  // larger one read one write arrays need banking by the caller
  localparam int unsigned RfMaxTiles = 8;

  function automatic int unsigned ceil_div(input int unsigned value, input int unsigned step);
    return (value + step - 1) / step;
  endfunction

  function automatic longint unsigned tiled_area(
      input int unsigned depth, input int unsigned width, input int unsigned macro_depth,
      input int unsigned macro_width, input longint unsigned size_x, input longint unsigned size_y);
    longint unsigned tiles;
    tiles = longint'(ceil_div(depth, macro_depth)) * longint'(ceil_div(width, macro_width));
    return tiles * (size_x + 2 * MacroHaloNm) * (size_y + 2 * MacroHaloNm);
  endfunction

  // smallest footprint with halos wins
  function automatic int unsigned sp_macro_select(input int unsigned depth,
                                                  input int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = tiled_area(depth, width, SpDepth[0], SpWidth[0], SpSizeXNm[0], SpSizeYNm[0]);
    for (int unsigned index = 1; index < SpMacros; index++) begin
      area = tiled_area(depth, width, SpDepth[index], SpWidth[index], SpSizeXNm[index],
                        SpSizeYNm[index]);
      if (area < best_area) begin
        best = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_macro_select(input int unsigned depth,
                                                  input int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = tiled_area(depth, width, RfDepth[0], RfWidth[0], RfSizeXNm[0], RfSizeYNm[0]);
    for (int unsigned index = 1; index < RfMacros; index++) begin
      area = tiled_area(depth, width, RfDepth[index], RfWidth[index], RfSizeXNm[index],
                        RfSizeYNm[index]);
      if (area < best_area) begin
        best = index;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage

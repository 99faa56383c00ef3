// ASAP7 memory macro shapes and the choice of tile for a RAM wrapper.
package mxl_ram_pkg;

  // Arrays of this size or less are built from flops. The layout build is
  // limited by its cell count, so it puts arrays above 1 Kbit into macros.
`ifdef MXL_LAYOUT
  localparam int unsigned MaxFlopBits = 1024;
`else
  localparam int unsigned MaxFlopBits = 4096;
`endif

  typedef longint unsigned area_t;

  // Placement halo on every side of a macro, in nm. It is counted in the
  // footprint because a grid of small macros loses more area to halos than it
  // saves in bit cells.
  localparam area_t HaloNm = 2000;

  // Macro outline from its LEF SIZE line, in nm
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  // SINGLE-PORT MACROS
  localparam int unsigned NumSpShapes = 15;
  localparam macro_shape_t SpShapes[NumSpShapes] = '{
      '{depth: 2048, width: 39, size_x: 20330, size_y: 166600},  // fakeram7_2048x39
      '{depth: 256, width: 256, size_x: 33250, size_y: 84000},  // fakeram7_256x256
      '{depth: 64, width: 256, size_x: 33250, size_y: 46800},  // fakeram7_64x256
      '{depth: 128, width: 64, size_x: 16720, size_y: 21600},  // fakeram7_128x64
      '{depth: 256, width: 32, size_x: 8360, size_y: 42000},  // fakeram7_256x32
      '{depth: 256, width: 34, size_x: 8930, size_y: 42000},  // fakeram7_256x34
      '{depth: 64, width: 21, size_x: 5510, size_y: 11200},  // fakeram7_64x21
      '{depth: 64, width: 25, size_x: 13110, size_y: 6000},  // fakeram7_64x25
      '{depth: 64, width: 28, size_x: 14630, size_y: 6000},  // fakeram7_64x28
      '{depth: 256, width: 128, size_x: 16720, size_y: 84000},  // fakeram_256x128
      '{depth: 256, width: 64, size_x: 16720, size_y: 42000},  // fakeram_256x64
      '{depth: 32, width: 46, size_x: 6080, size_y: 11200},  // fakeram_32x46
      '{depth: 512, width: 8, size_x: 4180, size_y: 42000},  // fakeram_512x8
      '{depth: 64, width: 20, size_x: 5320, size_y: 11200},  // fakeram_64x20
      '{depth: 64, width: 22, size_x: 5890, size_y: 11200}  // fakeram_64x22
  };

  // REGISTER FILE MACROS
  localparam int unsigned NumRfShapes = 3;
  localparam macro_shape_t RfShapes[NumRfShapes] = '{
      '{depth: 128, width: 64, size_x: 8360, size_y: 33600},  // fakeregfile_128x64
      '{depth: 64, width: 64, size_x: 8360, size_y: 28000},  // fakeregfile_64x64
      '{depth: 32, width: 46, size_x: 6080, size_y: 16800}  // fakeregfile_32x46
  };

  // TILE CHOICE
  function automatic area_t tile_area(macro_shape_t shape, int unsigned depth, int unsigned width);
    area_t rows;
    area_t cols;
    area_t footprint;
    rows = (area_t'(depth) + area_t'(shape.depth) - 1) / area_t'(shape.depth);
    cols = (area_t'(width) + area_t'(shape.width) - 1) / area_t'(shape.width);
    footprint = (area_t'(shape.size_x) + 2 * HaloNm) * (area_t'(shape.size_y) + 2 * HaloNm);
    return rows * cols * footprint;
  endfunction

  // Smallest footprint wins, the earlier entry on a tie.
  function automatic int unsigned sp_shape(int unsigned depth, int unsigned width);
    int unsigned best;
    area_t       best_area;
    best = 0;
    best_area = tile_area(SpShapes[0], depth, width);
    for (int unsigned i = 1; i < NumSpShapes; i++) begin
      if (tile_area(SpShapes[i], depth, width) < best_area) begin
        best = i;
        best_area = tile_area(SpShapes[i], depth, width);
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_shape(int unsigned depth, int unsigned width);
    int unsigned best;
    area_t       best_area;
    best = 0;
    best_area = tile_area(RfShapes[0], depth, width);
    for (int unsigned i = 1; i < NumRfShapes; i++) begin
      if (tile_area(RfShapes[i], depth, width) < best_area) begin
        best = i;
        best_area = tile_area(RfShapes[i], depth, width);
      end
    end
    return best;
  endfunction

endpackage

// Memory macros of the ASAP7 platform and the tiling that maps a RAM onto them
package wk_syn_macro_pkg;

  // Arrays up to this size stay in flops
  localparam int FlopMaxBits = 4096;

  // Halo kept clear round every macro, in nanometres per side
  localparam int HaloNm = 2000;

  // Single-port macros, no write mask
  typedef enum int {
    Ram64x20,
    Ram64x22,
    Ram32x46,
    Ram7x64x28,
    Ram7x128x64,
    Ram256x64,
    Ram256x128,
    Ram512x8,
    Ram7x2048x39
  } ram_kind_e;

  localparam int NumRamKinds = 9;

  // One read and one write port. We leave out fakeregfile_128x64: its model
  // starts the macro's own M4 supply stripes 48 nm from the signal pins, and
  // the router could not reach those pins without spacing faults.
  typedef enum int {
    Regfile32x46,
    Regfile64x64
  } regfile_kind_e;

  localparam int NumRegfileKinds = 2;

  typedef struct packed {
    int width;
    int depth;
    int x_nm;
    int y_nm;
  } macro_shape_t;

  function automatic macro_shape_t ram_shape(int kind);
    case (kind)
      Ram64x20: return '{20, 64, 5320, 11200};
      Ram64x22: return '{22, 64, 5890, 11200};
      Ram32x46: return '{46, 32, 6080, 11200};
      Ram7x64x28: return '{28, 64, 14630, 6000};
      Ram7x128x64: return '{64, 128, 16720, 21600};
      Ram256x64: return '{64, 256, 16720, 42000};
      Ram256x128: return '{128, 256, 16720, 84000};
      Ram512x8: return '{8, 512, 4180, 42000};
      default: return '{39, 2048, 20330, 166600};
    endcase
  endfunction

  function automatic macro_shape_t regfile_shape(int kind);
    case (kind)
      Regfile32x46: return '{46, 32, 6080, 16800};
      default: return '{64, 64, 8360, 28000};
    endcase
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Die area taken by a tiling, halos included, in square micrometres
  function automatic longint tiling_cost(macro_shape_t shape, int width, int depth);
    longint tiles;
    longint x_um;
    longint y_um;
    tiles = longint'(ceil_div(width, shape.width)) * longint'(ceil_div(depth, shape.depth));
    x_um  = longint'(shape.x_nm + 2 * HaloNm);
    y_um  = longint'(shape.y_nm + 2 * HaloNm);
    return tiles * x_um * y_um;
  endfunction

  // Cheapest tiling; a tie goes to the lower kind
  function automatic int best_ram(int width, int depth);
    int best = 0;
    for (int kind = 1; kind < NumRamKinds; kind++) begin
      if (tiling_cost(
              ram_shape(kind), width, depth
          ) < tiling_cost(
              ram_shape(best), width, depth
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

  function automatic int best_regfile(int width, int depth);
    int best = 0;
    for (int kind = 1; kind < NumRegfileKinds; kind++) begin
      if (tiling_cost(
              regfile_shape(kind), width, depth
          ) < tiling_cost(
              regfile_shape(best), width, depth
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage

// RAM macro selection

package yr_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Placement halo on every side of a macro, in nm
  localparam longint unsigned HALO_NM = 2000;

  typedef enum int unsigned {
    RAM_2048X39,
    RAM_256X256,
    RAM_64X256,
    RAM_256X128,
    RAM_256X64,
    RAM_256X32,
    RAM_128X64,
    RAM_512X8
  } ram_macro_e;
  localparam int unsigned NUM_RAM_MACROS = 8;

  typedef enum int unsigned {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46
  } regfile_macro_e;
  localparam int unsigned NUM_REGFILE_MACROS = 3;

  typedef struct packed {
    int unsigned    depth;
    int unsigned    width;
    longint unsigned width_nm;
    longint unsigned height_nm;
  } macro_shape_t;

  // Outlines from the PDK LEF files
  function automatic macro_shape_t ram_shape(ram_macro_e kind);
    case (kind)
      RAM_2048X39: return '{2048, 39, 20330, 166600};
      RAM_256X256: return '{256, 256, 33250, 84000};
      RAM_64X256:  return '{64, 256, 33250, 46800};
      RAM_256X128: return '{256, 128, 16720, 84000};
      RAM_256X64:  return '{256, 64, 16720, 42000};
      RAM_256X32:  return '{256, 32, 8360, 42000};
      RAM_128X64:  return '{128, 64, 16720, 21600};
      default:     return '{512, 8, 4180, 42000};
    endcase
  endfunction

  function automatic macro_shape_t regfile_shape(regfile_macro_e kind);
    case (kind)
      REGFILE_128X64: return '{128, 64, 8360, 33600};
      REGFILE_64X64:  return '{64, 64, 8360, 28000};
      default:        return '{32, 46, 6080, 16800};
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tile_count(int unsigned macro_width, int unsigned macro_depth,
                                             int unsigned width, int unsigned depth);
    return ceil_div(width, macro_width) * ceil_div(depth, macro_depth);
  endfunction

  function automatic longint unsigned tile_footprint(macro_shape_t shape, int unsigned width,
                                                     int unsigned depth);
    longint unsigned one;
    one = (shape.width_nm + 2 * HALO_NM) * (shape.height_nm + 2 * HALO_NM);
    return one * longint'(tile_count(shape.width, shape.depth, width, depth));
  endfunction

  // Take the fewest macros, then the smallest footprint. Deep arrays go to the deepest macro even
  // where its unused columns cost area, because hundreds of small tiles would crowd the floorplan.
  function automatic ram_macro_e pick_ram(int unsigned width, int unsigned depth);
    ram_macro_e best;
    longint unsigned best_area;
    int unsigned best_count;
    best = RAM_2048X39;
    best_area = '1;
    best_count = '1;
    for (int unsigned k = 0; k < NUM_RAM_MACROS; k++) begin
      macro_shape_t shape;
      longint unsigned area;
      int unsigned count;
      shape = ram_shape(ram_macro_e'(k));
      area  = tile_footprint(shape, width, depth);
      count = tile_count(shape.width, shape.depth, width, depth);
      if ((count < best_count) || ((count == best_count) && (area < best_area))) begin
        best = ram_macro_e'(k);
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  function automatic regfile_macro_e pick_regfile(int unsigned width, int unsigned depth);
    regfile_macro_e best;
    longint unsigned best_area;
    int unsigned best_count;
    best = REGFILE_128X64;
    best_area = '1;
    best_count = '1;
    for (int unsigned k = 0; k < NUM_REGFILE_MACROS; k++) begin
      macro_shape_t shape;
      longint unsigned area;
      int unsigned count;
      shape = regfile_shape(regfile_macro_e'(k));
      area  = tile_footprint(shape, width, depth);
      count = tile_count(shape.width, shape.depth, width, depth);
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best = regfile_macro_e'(k);
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage

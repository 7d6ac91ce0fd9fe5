// Memory macro selection

package mg_ram_pkg;

  // Arrays up to this size stay in flip-flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Single-port macros
  localparam int FAKERAM7_2048X39 = 0;
  localparam int FAKERAM7_256X256 = 1;
  localparam int FAKERAM7_64X256 = 2;
  localparam int FAKERAM7_128X64 = 3;
  localparam int FAKERAM7_256X32 = 4;
  localparam int FAKERAM7_256X34 = 5;
  localparam int FAKERAM7_64X21 = 6;
  localparam int FAKERAM7_64X25 = 7;
  localparam int FAKERAM7_64X28 = 8;
  localparam int SP_MACROS = 9;

  // One-read one-write register files
  localparam int FAKEREGFILE_128X64 = 0;
  localparam int FAKEREGFILE_64X64 = 1;
  localparam int FAKEREGFILE_32X46 = 2;
  localparam int RF_MACROS = 3;

  // No macro, the array stays in flip-flops
  localparam int NO_MACRO = -1;

  function automatic int unsigned sp_depth(int macro);
    case (macro)
      FAKERAM7_2048X39: return 2048;
      FAKERAM7_256X256, FAKERAM7_256X32, FAKERAM7_256X34: return 256;
      FAKERAM7_128X64: return 128;
      FAKERAM7_64X256, FAKERAM7_64X21, FAKERAM7_64X25, FAKERAM7_64X28: return 64;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned sp_width(int macro);
    case (macro)
      FAKERAM7_2048X39: return 39;
      FAKERAM7_256X256, FAKERAM7_64X256: return 256;
      FAKERAM7_128X64: return 64;
      FAKERAM7_256X32: return 32;
      FAKERAM7_256X34: return 34;
      FAKERAM7_64X21: return 21;
      FAKERAM7_64X25: return 25;
      FAKERAM7_64X28: return 28;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned rf_depth(int macro);
    case (macro)
      FAKEREGFILE_128X64: return 128;
      FAKEREGFILE_64X64: return 64;
      FAKEREGFILE_32X46: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned rf_width(int macro);
    case (macro)
      FAKEREGFILE_128X64, FAKEREGFILE_64X64: return 64;
      FAKEREGFILE_32X46: return 46;
      default: return 0;
    endcase
  endfunction

  // Footprints in square microns from the platform LEF, each grown by the
  // 2 um placement halo on every side, so small macros pay for their spacing
  function automatic int unsigned sp_area(int macro);
    case (macro)
      FAKERAM7_2048X39: return 4151;
      FAKERAM7_256X256: return 3278;
      FAKERAM7_64X256: return 1892;
      FAKERAM7_128X64: return 530;
      FAKERAM7_256X32: return 569;
      FAKERAM7_256X34: return 595;
      FAKERAM7_64X21: return 145;
      FAKERAM7_64X25: return 171;
      FAKERAM7_64X28: return 186;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned rf_area(int macro);
    case (macro)
      FAKEREGFILE_128X64: return 465;
      FAKEREGFILE_64X64: return 396;
      FAKEREGFILE_32X46: return 210;
      default: return 0;
    endcase
  endfunction

  // Area of all tiles that cover the array
  function automatic int unsigned tile_cost(int unsigned depth, int unsigned width,
                                            int unsigned macro_depth, int unsigned macro_width,
                                            int unsigned macro_area);
    int unsigned rows;
    int unsigned cols;
    rows = (depth + macro_depth - 1) / macro_depth;
    cols = (width + macro_width - 1) / macro_width;
    return rows * cols * macro_area;
  endfunction

  function automatic int pick_sp(int unsigned depth, int unsigned width);
    int best;
    int unsigned best_cost;
    int unsigned cost;
    best = NO_MACRO;
    best_cost = 0;
    if (depth * width <= FLOP_MAX_BITS) begin
      return NO_MACRO;
    end
    for (int macro = 0; macro < SP_MACROS; macro++) begin
      cost = tile_cost(depth, width, sp_depth(macro), sp_width(macro), sp_area(macro));
      if (best == NO_MACRO || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int pick_rf(int unsigned depth, int unsigned width);
    int best;
    int unsigned best_cost;
    int unsigned cost;
    best = NO_MACRO;
    best_cost = 0;
    if (depth * width <= FLOP_MAX_BITS) begin
      return NO_MACRO;
    end
    for (int macro = 0; macro < RF_MACROS; macro++) begin
      cost = tile_cost(depth, width, rf_depth(macro), rf_width(macro), rf_area(macro));
      if (best == NO_MACRO || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage

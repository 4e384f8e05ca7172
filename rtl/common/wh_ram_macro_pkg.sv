// wh_ram_macro_pkg: ASAP7 RAM macro shapes and the macro choice of the RAM wrappers.
//
// Function: lists the one-port RAM macros and the one-read one-write register-file macros
//   of the ASAP7 platform (depth, width, footprint), decides whether a WIDTH x DEPTH array
//   is built from them, and chooses the macro. A tiling of a shape is ceil(DEPTH/depth)
//   rows by ceil(WIDTH/width) columns; it holds the array at half its bits or better when
//   WIDTH x DEPTH is at least half the tiling's bits. An array is built from macros when a
//   shape holds it so, whatever its size, and also when it is above the flow's limit on
//   inferred arrays (FLOP_ARRAY_MAX_BITS) though no shape holds it so; otherwise it stays
//   in flops. The macro is the shape of least cost among those holding the array at half
//   its bits or better (among all shapes if none does). The cost of one tile is its
//   footprint grown by the macro placement halo on every side plus a fixed overhead for
//   its pin access and power hookup, so that a tiling of many small macros loses to a few
//   larger ones of similar area. Ties keep the earlier shape of the list.
// Footprints are the SIZE statements of the macros' LEF views, in nm. Macro depths are
//   powers of two, so a tile row is selected by the high address bits.
// The platform's macros are used only under WH_ASAP7; no logic.
package wh_ram_macro_pkg;

  // The flow's limit on inferred arrays: a larger array is always a macro tiling, and an
  // instance kept in flops may not exceed it
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // Storage kind of a RAM wrapper instance (its STORAGE parameter)
  typedef enum logic [0:0] {
    // The platform's macros where the rule above says so, else flops
    RAM_STORAGE_PLATFORM,
    // Flops whatever the platform: a structure that the architecture keeps in flops
    // (searched or read by many ports besides the wrapper's port, such as the load and
    // store queues); at most FLOP_ARRAY_MAX_BITS bits
    RAM_STORAGE_FLOPS
  } ram_storage_e;
  // Macro placement halo on each side, nm (the flow's macro placement halo)
  localparam longint unsigned MACRO_HALO_NM = 2000;
  // Fixed cost of each macro instance, nm^2 (100 um^2)
  localparam longint unsigned MACRO_OVERHEAD_NM2 = 100_000_000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } macro_shape_t;

  // One-port RAMs: clk, ce_in, we_in, addr_in, wd_in, rd_out; no write mask
  typedef enum logic [3:0] {
    FAKERAM7_256X256,
    FAKERAM7_64X256,
    FAKERAM7_2048X39,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_128X64,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_512X8,
    FAKERAM_32X46,
    FAKERAM_64X20,
    FAKERAM_64X22
  } ram_1p_macro_e;

  localparam int unsigned RAM_1P_MACROS = 15;

  // Indexed by ram_1p_macro_e: '{depth, width, size_x_nm, size_y_nm}
  localparam macro_shape_t RAM_1P_SHAPES[RAM_1P_MACROS] = '{
      '{256, 256, 33250, 84000},  // FAKERAM7_256X256
      '{64, 256, 33250, 46800},  // FAKERAM7_64X256
      '{2048, 39, 20330, 166600},  // FAKERAM7_2048X39
      '{256, 32, 8360, 42000},  // FAKERAM7_256X32
      '{256, 34, 8930, 42000},  // FAKERAM7_256X34
      '{128, 64, 16720, 21600},  // FAKERAM7_128X64
      '{64, 21, 5510, 11200},  // FAKERAM7_64X21
      '{64, 25, 13110, 6000},  // FAKERAM7_64X25
      '{64, 28, 14630, 6000},  // FAKERAM7_64X28
      '{256, 128, 16720, 84000},  // FAKERAM_256X128
      '{256, 64, 16720, 42000},  // FAKERAM_256X64
      '{512, 8, 4180, 42000},  // FAKERAM_512X8
      '{32, 46, 6080, 11200},  // FAKERAM_32X46
      '{64, 20, 5320, 11200},  // FAKERAM_64X20
      '{64, 22, 5890, 11200}  // FAKERAM_64X22
  };

  function automatic macro_shape_t ram_1p_shape(ram_1p_macro_e macro);
    return RAM_1P_SHAPES[macro];
  endfunction

  // One-read one-write register files: rclk, ren_in, raddr_in, rdata_out, wclk, wen_in,
  // waddr_in, wdata_in, wmask_in (one bit per data bit)
  typedef enum logic [1:0] {
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46
  } ram_1r1w_macro_e;

  localparam int unsigned RAM_1R1W_MACROS = 3;

  // Indexed by ram_1r1w_macro_e: '{depth, width, size_x_nm, size_y_nm}
  localparam macro_shape_t RAM_1R1W_SHAPES[RAM_1R1W_MACROS] = '{
      '{128, 64, 8360, 33600},  // FAKEREGFILE_128X64
      '{64, 64, 8360, 28000},  // FAKEREGFILE_64X64
      '{32, 46, 6080, 16800}  // FAKEREGFILE_32X46
  };

  function automatic macro_shape_t ram_1r1w_shape(ram_1r1w_macro_e macro);
    return RAM_1R1W_SHAPES[macro];
  endfunction

  // Tiles needed along one dimension
  function automatic int unsigned tiles(int unsigned size, int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  // The tiling of a macro_depth x macro_width shape holds the array at half its bits or
  // better
  function automatic bit holds_half(int unsigned macro_depth, int unsigned macro_width,
                                    int unsigned width, int unsigned depth);
    longint unsigned tiled_bits;
    tiled_bits = 64'(tiles(depth, macro_depth)) * 64'(macro_depth) *
        64'(tiles(width, macro_width)) * 64'(macro_width);
    return 2 * 64'(width) * 64'(depth) >= tiled_bits;
  endfunction

  // The array is above the flow's limit on inferred arrays
  function automatic bit above_flop_limit(int unsigned width, int unsigned depth);
    return 64'(width) * 64'(depth) > 64'(FLOP_ARRAY_MAX_BITS);
  endfunction

  // Cost of a tiling, nm^2: tiles times (footprint with halo plus overhead)
  function automatic longint unsigned tiling_cost(macro_shape_t shape, int unsigned width,
                                                  int unsigned depth);
    longint unsigned tile_cost;
    tile_cost = (64'(shape.size_x_nm) + 2 * MACRO_HALO_NM) *
        (64'(shape.size_y_nm) + 2 * MACRO_HALO_NM) + MACRO_OVERHEAD_NM2;
    return 64'(tiles(depth, shape.depth)) * 64'(tiles(width, shape.width)) * tile_cost;
  endfunction

  // Shapes of one port kind: the one-port RAMs (regfile = 0) or the register files (1)
  function automatic int unsigned macro_count(bit regfile);
    return regfile ? RAM_1R1W_MACROS : RAM_1P_MACROS;
  endfunction

  // Shape m of the kind; all zeros past the end of its list
  function automatic macro_shape_t macro_shape(bit regfile, int unsigned m);
    if (m >= macro_count(regfile)) begin
      return '0;
    end
    return regfile ? ram_1r1w_shape(ram_1r1w_macro_e'(m)) : ram_1p_shape(ram_1p_macro_e'(m));
  endfunction

  // The tiling of shape m of the kind holds the array at half its bits or better
  function automatic bit kind_holds_half(bit regfile, int unsigned m, int unsigned width,
                                         int unsigned depth);
    return holds_half(macro_shape(regfile, m).depth, macro_shape(regfile, m).width, width, depth);
  endfunction

  // Some shape of the kind holds the array at half its bits or better
  function automatic bit kind_fits(bit regfile, int unsigned width, int unsigned depth);
    bit fits = 1'b0;
    for (int unsigned m = 0; m < macro_count(regfile); m++) begin
      fits |= kind_holds_half(regfile, m, width, depth);
    end
    return fits;
  endfunction

  // Index of the chosen shape of the kind: least cost among the shapes holding the array
  // at half its bits or better, among all shapes if none does
  function automatic int unsigned kind_select(bit regfile, int unsigned width, int unsigned depth);
    bit              fits = kind_fits(regfile, width, depth);
    bit              found = 1'b0;
    int unsigned     best = 0;
    longint unsigned best_cost = 0;
    for (int unsigned m = 0; m < macro_count(regfile); m++) begin
      bit              eligible = !fits || kind_holds_half(regfile, m, width, depth);
      longint unsigned cost = tiling_cost(macro_shape(regfile, m), width, depth);
      if (eligible && (!found || cost < best_cost)) begin
        found     = 1'b1;
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // One-port arrays built from the platform's macros, and their macro
  function automatic bit ram_1p_uses_macros(int unsigned width, int unsigned depth);
    return above_flop_limit(width, depth) || kind_fits(1'b0, width, depth);
  endfunction

  function automatic ram_1p_macro_e ram_1p_select(int unsigned width, int unsigned depth);
    return ram_1p_macro_e'(kind_select(1'b0, width, depth));
  endfunction

  // One-read one-write arrays built from the platform's macros, and their macro
  function automatic bit ram_1r1w_uses_macros(int unsigned width, int unsigned depth);
    return above_flop_limit(width, depth) || kind_fits(1'b1, width, depth);
  endfunction

  function automatic ram_1r1w_macro_e ram_1r1w_select(int unsigned width, int unsigned depth);
    return ram_1r1w_macro_e'(kind_select(1'b1, width, depth));
  endfunction

endpackage

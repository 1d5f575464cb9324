// ASAP7 macro sizes and tiling choice of the RAM wrappers
package srdc_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned MaxFlopBits = 2048;

  typedef enum logic {
    MacroRam,
    MacroRegfile
  } macro_kind_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } macro_t;

  // A tile costs its outline grown by the 2 um placement halo plus a 10 um pin
  // channel on its left edge (in 0.01 um2). The channel keeps narrow macros from
  // winning with many small tiles.

  // Single-port fakeram7
  localparam int unsigned NumRamMacros = 9;
  localparam macro_t RamMacros[NumRamMacros] = '{
      '{depth: 64, width: 21, cost: 29655},
      '{depth: 64, width: 25, cost: 27110},
      '{depth: 64, width: 28, cost: 28630},
      '{depth: 64, width: 256, cost: 240030},
      '{depth: 128, width: 64, cost: 78643},
      '{depth: 256, width: 32, cost: 102856},
      '{depth: 256, width: 34, cost: 105478},
      '{depth: 256, width: 256, cost: 415800},
      '{depth: 2048, width: 39, cost: 585670}
  };

  // One-read one-write fakeregfile
  localparam int unsigned NumRegfileMacros = 3;
  localparam macro_t RegfileMacros[NumRegfileMacros] = '{
      '{depth: 32, width: 46, cost: 41766},
      '{depth: 64, width: 64, cost: 71552},
      '{depth: 128, width: 64, cost: 84074}
  };

  // Chosen macro with the cost of the whole tiling
  typedef struct packed {
    int unsigned index;
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } tiling_t;

  function automatic tiling_t cheaper(tiling_t best, int unsigned index, macro_t macro,
                                      int unsigned depth, int unsigned width);
    int unsigned rows = (depth + macro.depth - 1) / macro.depth;
    int unsigned cols = (width + macro.width - 1) / macro.width;
    int unsigned cost = rows * cols * macro.cost;
    if (cost < best.cost) begin
      return '{index: index, depth: macro.depth, width: macro.width, cost: cost};
    end
    return best;
  endfunction

  // Ties go to the lower index
  function automatic tiling_t cheapest_tiling(macro_kind_e kind, int unsigned depth,
                                              int unsigned width);
    tiling_t best = '{index: 0, depth: 0, width: 0, cost: '1};
    if (kind == MacroRegfile) begin
      for (int unsigned m = 0; m < NumRegfileMacros; m++) begin
        best = cheaper(best, m, RegfileMacros[m], depth, width);
      end
    end else begin
      for (int unsigned m = 0; m < NumRamMacros; m++) begin
        best = cheaper(best, m, RamMacros[m], depth, width);
      end
    end
    return best;
  endfunction

endpackage

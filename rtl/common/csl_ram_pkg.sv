// Macro choice shared by the RAM and register file wrappers
package csl_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned CSL_RAM_FLOP_BITS_MAX = 4096;

  // Each macro is charged its own area plus a fixed share for its halo,
  // power ring and pin access, so a few large macros win over many small
  // ones only where they waste little.
  localparam int unsigned CSL_RAM_MACRO_OVERHEAD = 600;

  // Single-port RAM macros
  localparam int unsigned CSL_MACRO_SRAM_64X256 = 0;
  localparam int unsigned CSL_MACRO_SRAM_256X256 = 1;
  localparam int unsigned CSL_MACRO_SRAM_128X64 = 2;
  localparam int unsigned CSL_MACRO_SRAM_256X32 = 3;
  localparam int unsigned CSL_MACRO_SRAM_2048X39 = 4;

  // Register file macro
  localparam int unsigned CSL_MACRO_RF_64X64 = 5;

  function automatic int unsigned csl_macro_depth(int unsigned macro);
    case (macro)
      CSL_MACRO_SRAM_64X256: return 64;
      CSL_MACRO_SRAM_256X256: return 256;
      CSL_MACRO_SRAM_128X64: return 128;
      CSL_MACRO_SRAM_256X32: return 256;
      CSL_MACRO_SRAM_2048X39: return 2048;
      CSL_MACRO_RF_64X64: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned csl_macro_width(int unsigned macro);
    case (macro)
      CSL_MACRO_SRAM_64X256: return 256;
      CSL_MACRO_SRAM_256X256: return 256;
      CSL_MACRO_SRAM_128X64: return 64;
      CSL_MACRO_SRAM_256X32: return 32;
      CSL_MACRO_SRAM_2048X39: return 39;
      CSL_MACRO_RF_64X64: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned csl_macro_area(int unsigned macro);
    case (macro)
      CSL_MACRO_SRAM_64X256: return 1517;
      CSL_MACRO_SRAM_256X256: return 2752;
      CSL_MACRO_SRAM_128X64: return 344;
      CSL_MACRO_SRAM_256X32: return 344;
      CSL_MACRO_SRAM_2048X39: return 3354;
      CSL_MACRO_RF_64X64: return 229;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned csl_macro_cost(int unsigned macro, int unsigned words,
                                                 int unsigned width);
    int unsigned rows = (words + csl_macro_depth(macro) - 1) / csl_macro_depth(macro);
    int unsigned columns = (width + csl_macro_width(macro) - 1) / csl_macro_width(macro);
    return rows * columns * (csl_macro_area(macro) + CSL_RAM_MACRO_OVERHEAD);
  endfunction

  // Cheapest macro from first to last for an array of words x width
  function automatic int unsigned csl_macro_choice(int unsigned first, int unsigned last,
                                                   int unsigned words, int unsigned width);
    int unsigned best = first;
    for (int unsigned macro = first + 1; macro <= last; macro++) begin
      if (csl_macro_cost(macro, words, width) < csl_macro_cost(best, words, width)) best = macro;
    end
    return best;
  endfunction

endpackage

// SRAM macro catalogue

package chl_sram_pkg;

  typedef enum int {
    PORTS_1P,
    PORTS_2P
  } ports_e;

  localparam int NUM_1P_MACROS = 18;
  localparam int NUM_2P_MACROS = 10;

  typedef struct packed {
    int depth;
    int width;
    int area;
  } macro_t;

  // Single-port shapes, with the footprint in square microns from the macro LEF
  function automatic macro_t macro_1p(int macro);
    case (macro)
      0: return '{64, 64, 50489};  // RM_IHPSG13_1P_64x64_c2_bm_bist
      1: return '{256, 8, 17546};  // RM_IHPSG13_1P_256x8_c3_bm_bist
      2: return '{256, 16, 28127};  // RM_IHPSG13_1P_256x16_c2_bm_bist
      3: return '{256, 32, 49488};  // RM_IHPSG13_1P_256x32_c2_bm_bist
      4: return '{256, 48, 70849};  // RM_IHPSG13_1P_256x48_c2_bm_bist
      5: return '{256, 64, 93180};  // RM_IHPSG13_1P_256x64_c2_bm_bist
      6: return '{512, 8, 26137};  // RM_IHPSG13_1P_512x8_c3_bm_bist
      7: return '{512, 16, 45309};  // RM_IHPSG13_1P_512x16_c2_bm_bist
      8: return '{512, 32, 79719};  // RM_IHPSG13_1P_512x32_c2_bm_bist
      9: return '{512, 64, 150102};  // RM_IHPSG13_1P_512x64_c2_bm_bist
      10: return '{1024, 8, 49419};  // RM_IHPSG13_1P_1024x8_c2_bm_bist
      11: return '{1024, 16, 79673};  // RM_IHPSG13_1P_1024x16_c2_bm_bist
      12: return '{1024, 32, 140182};  // RM_IHPSG13_1P_1024x32_c2_bm_bist
      13: return '{1024, 64, 263946};  // RM_IHPSG13_1P_1024x64_c2_bm_bist
      14: return '{2048, 64, 491633};  // RM_IHPSG13_1P_2048x64_c2_bm_bist
      15: return '{4096, 8, 146413};  // RM_IHPSG13_1P_4096x8_c3_bm_bist
      16: return '{4096, 16, 257608};  // RM_IHPSG13_1P_4096x16_c3_bm_bist
      17: return '{8192, 32, 939914};  // RM_IHPSG13_1P_8192x32_c4
      default: return '{0, 0, 0};
    endcase
  endfunction

  // Two-port shapes
  function automatic macro_t macro_2p(int macro);
    case (macro)
      0: return '{64, 22, 39383};  // RM_IHPSG13_2P_64x22_c2
      1: return '{64, 32, 52620};  // RM_IHPSG13_2P_64x32_c2
      2: return '{256, 8, 38147};  // RM_IHPSG13_2P_256x8_c2_bm_bist
      3: return '{256, 16, 57520};  // RM_IHPSG13_2P_256x16_c2_bm_bist
      4: return '{256, 32, 96266};  // RM_IHPSG13_2P_256x32_c2_bm_bist
      5: return '{512, 8, 57397};  // RM_IHPSG13_2P_512x8_c2_bm_bist
      6: return '{512, 16, 88481};  // RM_IHPSG13_2P_512x16_c2_bm_bist
      7: return '{512, 32, 150650};  // RM_IHPSG13_2P_512x32_c2_bm_bist
      8: return '{1024, 16, 155153};  // RM_IHPSG13_2P_1024x16_c2_bm_bist
      9: return '{1024, 32, 264167};  // RM_IHPSG13_2P_1024x32_c2_bm_bist
      default: return '{0, 0, 0};
    endcase
  endfunction

  function automatic macro_t macro_shape(ports_e ports, int macro);
    return ports == PORTS_1P ? macro_1p(macro) : macro_2p(macro);
  endfunction

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  // Pick the macro that covers the array in the least area, fewer macros on a tie
  function automatic int best_macro(ports_e ports, int depth, int width);
    int count;
    int macros;
    int best;
    int best_area;
    int best_count;
    macro_t shape;
    macros = ports == PORTS_1P ? NUM_1P_MACROS : NUM_2P_MACROS;
    best = 0;
    best_area = 0;
    best_count = 0;
    for (int macro = 0; macro < macros; macro++) begin
      shape = macro_shape(ports, macro);
      count = tiles(depth, shape.depth) * tiles(width, shape.width);
      if (macro == 0 || count * shape.area < best_area ||
          (count * shape.area == best_area && count < best_count)) begin
        best = macro;
        best_area = count * shape.area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage

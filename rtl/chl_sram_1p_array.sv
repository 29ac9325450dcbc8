// Single-port SRAM macro array

module chl_sram_1p_array #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int NUM_MACROS = 18;

  // Macro shapes, with the footprint in square microns from the macro LEF
  function automatic int macro_depth(int macro);
    case (macro)
      0: return 64;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 256;
      6: return 512;
      7: return 512;
      8: return 512;
      9: return 512;
      10: return 1024;
      11: return 1024;
      12: return 1024;
      13: return 1024;
      14: return 2048;
      15: return 4096;
      16: return 4096;
      17: return 8192;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(int macro);
    case (macro)
      0: return 64;
      1: return 8;
      2: return 16;
      3: return 32;
      4: return 48;
      5: return 64;
      6: return 8;
      7: return 16;
      8: return 32;
      9: return 64;
      10: return 8;
      11: return 16;
      12: return 32;
      13: return 64;
      14: return 64;
      15: return 8;
      16: return 16;
      17: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_area(int macro);
    case (macro)
      0: return 50489;  // RM_IHPSG13_1P_64x64_c2_bm_bist
      1: return 17546;  // RM_IHPSG13_1P_256x8_c3_bm_bist
      2: return 28127;  // RM_IHPSG13_1P_256x16_c2_bm_bist
      3: return 49488;  // RM_IHPSG13_1P_256x32_c2_bm_bist
      4: return 70849;  // RM_IHPSG13_1P_256x48_c2_bm_bist
      5: return 93180;  // RM_IHPSG13_1P_256x64_c2_bm_bist
      6: return 26137;  // RM_IHPSG13_1P_512x8_c3_bm_bist
      7: return 45309;  // RM_IHPSG13_1P_512x16_c2_bm_bist
      8: return 79719;  // RM_IHPSG13_1P_512x32_c2_bm_bist
      9: return 150102;  // RM_IHPSG13_1P_512x64_c2_bm_bist
      10: return 49419;  // RM_IHPSG13_1P_1024x8_c2_bm_bist
      11: return 79673;  // RM_IHPSG13_1P_1024x16_c2_bm_bist
      12: return 140182;  // RM_IHPSG13_1P_1024x32_c2_bm_bist
      13: return 263946;  // RM_IHPSG13_1P_1024x64_c2_bm_bist
      14: return 491633;  // RM_IHPSG13_1P_2048x64_c2_bm_bist
      15: return 146413;  // RM_IHPSG13_1P_4096x8_c3_bm_bist
      16: return 257608;  // RM_IHPSG13_1P_4096x16_c3_bm_bist
      17: return 939914;  // RM_IHPSG13_1P_8192x32_c4
      default: return 0;
    endcase
  endfunction

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  // Pick the macro that covers the array in the least area, fewer macros on a tie
  function automatic int best_macro();
    int best = 0;
    int best_area = 0;
    int best_count = 0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      int count = tiles(DEPTH, macro_depth(macro)) * tiles(WIDTH, macro_width(macro));
      int area = count * macro_area(macro);
      if (macro == 0 || area < best_area || (area == best_area && count < best_count)) begin
        best = macro;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  localparam int MACRO = best_macro();
  localparam int MACRO_DEPTH = macro_depth(MACRO);
  localparam int MACRO_WIDTH = macro_width(MACRO);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
  localparam int COLUMNS = tiles(WIDTH, MACRO_WIDTH);
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int FULL_ADDR_W = ROW_W + MACRO_ADDR_W;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_SLOTS = 2 ** ROW_W;

  logic [FULL_ADDR_W-1:0] location;
  logic [ROW_W-1:0] row_select;
  logic [ROW_W-1:0] read_row_q;
  logic [PADDED_W-1:0] padded_data;
  logic [PADDED_W-1:0] row_data[ROW_SLOTS];

  // Split the address into macro row and word
  always_comb begin
    location = '0;
    padded_data = '0;
    location[ADDR_W-1:0] = addr;
    padded_data[WIDTH-1:0] = wdata;
  end

  assign row_select = location[FULL_ADDR_W-1:MACRO_ADDR_W];

  always_ff @(posedge clk) begin
    if (en && !we) read_row_q <= row_select;
  end

  // Tile the macros
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam bit [ROW_W-1:0] ROW_INDEX = ROW_W'(row);

    logic enable;

    assign enable = en && row_select == ROW_INDEX;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      chl_sram_1p_tile #(
          .MACRO (MACRO),
          .ADDR_W(MACRO_ADDR_W),
          .DATA_W(MACRO_WIDTH)
      ) u_tile (
          .clk(clk),
          .en(enable),
          .we(we),
          .addr(location[MACRO_ADDR_W-1:0]),
          .wdata(padded_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read zero from row numbers past the last macro row
  for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_empty_row
    assign row_data[row] = '0;
  end

  // Select the read row
  assign rdata = row_data[read_row_q][WIDTH-1:0];

endmodule

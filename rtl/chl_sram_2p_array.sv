// Two-port SRAM macro array

module chl_sram_2p_array #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  localparam int NUM_MACROS = 10;

  // Macro shapes, with the footprint in square microns from the macro LEF
  function automatic int macro_depth(int macro);
    case (macro)
      0: return 64;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 512;
      6: return 512;
      7: return 512;
      8: return 1024;
      9: return 1024;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(int macro);
    case (macro)
      0: return 22;
      1: return 32;
      2: return 8;
      3: return 16;
      4: return 32;
      5: return 8;
      6: return 16;
      7: return 32;
      8: return 16;
      9: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_area(int macro);
    case (macro)
      0: return 39383;  // RM_IHPSG13_2P_64x22_c2
      1: return 52620;  // RM_IHPSG13_2P_64x32_c2
      2: return 38147;  // RM_IHPSG13_2P_256x8_c2_bm_bist
      3: return 57520;  // RM_IHPSG13_2P_256x16_c2_bm_bist
      4: return 96266;  // RM_IHPSG13_2P_256x32_c2_bm_bist
      5: return 57397;  // RM_IHPSG13_2P_512x8_c2_bm_bist
      6: return 88481;  // RM_IHPSG13_2P_512x16_c2_bm_bist
      7: return 150650;  // RM_IHPSG13_2P_512x32_c2_bm_bist
      8: return 155153;  // RM_IHPSG13_2P_1024x16_c2_bm_bist
      9: return 264167;  // RM_IHPSG13_2P_1024x32_c2_bm_bist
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

  logic [ADDR_W-1:0] pending_addr;
  logic [WIDTH-1:0] pending_data;
  logic [FULL_ADDR_W-1:0] write_location;
  logic [FULL_ADDR_W-1:0] read_location;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [PADDED_W-1:0] padded_data;
  logic pending_hit;
  logic forward;
  logic [WIDTH-1:0] forward_data;
  logic [ROW_W-1:0] read_row_q;
  logic [PADDED_W-1:0] row_data[ROW_SLOTS];

  // Hold each write in a register until the next write commits it to the macro. The macro gives
  // unknown read data when its two ports meet on one address, so a read of the held address is
  // served from the register and the macro is not read. This keeps the read-before-write order
  // of the behavioural array.
  always_ff @(posedge clk) begin
    if (wr_en) begin
      pending_addr <= wr_addr;
      pending_data <= wr_data;
    end
  end

  assign pending_hit = rd_addr == pending_addr;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      forward <= pending_hit;
      forward_data <= pending_data;
      read_row_q <= read_row;
    end
  end

  // Split addresses into macro row and word
  always_comb begin
    write_location = '0;
    read_location = '0;
    padded_data = '0;
    write_location[ADDR_W-1:0] = pending_addr;
    read_location[ADDR_W-1:0] = rd_addr;
    padded_data[WIDTH-1:0] = pending_data;
  end

  assign write_row = write_location[FULL_ADDR_W-1:MACRO_ADDR_W];
  assign read_row  = read_location[FULL_ADDR_W-1:MACRO_ADDR_W];

  // Tile the macros
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam bit [ROW_W-1:0] ROW_INDEX = ROW_W'(row);

    logic write_enable;
    logic read_enable;

    assign write_enable = wr_en && write_row == ROW_INDEX;
    assign read_enable  = rd_en && read_row == ROW_INDEX && !pending_hit;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      chl_sram_2p_tile #(
          .MACRO (MACRO),
          .ADDR_W(MACRO_ADDR_W),
          .DATA_W(MACRO_WIDTH)
      ) u_tile (
          .clk(clk),
          .wr_en(write_enable),
          .wr_addr(write_location[MACRO_ADDR_W-1:0]),
          .wr_data(padded_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_en(read_enable),
          .rd_addr(read_location[MACRO_ADDR_W-1:0]),
          .rd_data(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read zero from row numbers past the last macro row
  for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_empty_row
    assign row_data[row] = '0;
  end

  // Select the read row
  assign rd_data = forward ? forward_data : row_data[read_row_q][WIDTH-1:0];

endmodule

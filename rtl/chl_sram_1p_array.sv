// Single-port SRAM macro array

module chl_sram_1p_array
  import chl_sram_pkg::*;
#(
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

  localparam int MACRO = best_macro(PORTS_1P, DEPTH, WIDTH);
  localparam macro_t SHAPE = macro_shape(PORTS_1P, MACRO);
  localparam int MACRO_DEPTH = SHAPE.depth;
  localparam int MACRO_WIDTH = SHAPE.width;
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

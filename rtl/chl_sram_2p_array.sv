// Two-port SRAM macro array

module chl_sram_2p_array
  import chl_sram_pkg::*;
#(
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

  localparam int MACRO = best_macro(PORTS_2P, DEPTH, WIDTH);
  localparam macro_t SHAPE = macro_shape(PORTS_2P, MACRO);
  localparam int MACRO_DEPTH = SHAPE.depth;
  localparam int MACRO_WIDTH = SHAPE.width;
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

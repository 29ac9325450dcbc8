// One-write one-read RAM wrapper

module chl_ram_1w1r #(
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

  // Map to SRAM macros only where the macro models or cells are present
`ifdef CHL_SRAM_MACROS
  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > MAX_FLOP_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    chl_sram_2p_array #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk(clk),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_flops
    localparam int SLOTS = 2 ** ADDR_W;

    logic [WIDTH-1:0] mem[SLOTS];
    logic wr_in_range;
    logic rd_in_range;

    // Ignore words past the last entry, which read as zero
    assign wr_in_range = {1'b0, wr_addr} < (ADDR_W + 1)'(DEPTH);
    assign rd_in_range = {1'b0, rd_addr} < (ADDR_W + 1)'(DEPTH);

    // Read before write on the same address
    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= rd_in_range ? mem[rd_addr] : '0;
      if (wr_en && wr_in_range) mem[wr_addr] <= wr_data;
    end
  end

endmodule

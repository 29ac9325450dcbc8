// Single-port RAM wrapper

module chl_ram_1p #(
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

  // Map to SRAM macros only where the macro models or cells are present
`ifdef CHL_SRAM_MACROS
  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > MAX_FLOP_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    chl_sram_1p_array #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    localparam int SLOTS = 2 ** ADDR_W;

    logic [WIDTH-1:0] mem[SLOTS];
    logic in_range;

    // Ignore words past the last entry, which read as zero
    assign in_range = {1'b0, addr} < (ADDR_W + 1)'(DEPTH);

    // Read data holds across write cycles
    always_ff @(posedge clk) begin
      if (en && we && in_range) mem[addr] <= wdata;
      if (en && !we) rdata <= in_range ? mem[addr] : '0;
    end
  end

endmodule

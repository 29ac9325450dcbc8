// Single-port RAM wrapper

module chl_ram_1p #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data holds across write cycles
  always_ff @(posedge clk) begin
    if (en && we) mem[addr] <= wdata;
    if (en && !we) rdata <= mem[addr];
  end

endmodule

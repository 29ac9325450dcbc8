// Single-port SRAM macro model

module chl_sram_1p_model #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic men,
    input logic wen,
    input logic ren,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] din,
    input logic [WIDTH-1:0] bm,
    input logic dly,
    output logic [WIDTH-1:0] dout
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Check the delay setting
  always @(posedge clk) begin
    if (dly !== 1'b1) $error("%m: A_DLY must be tied high");
  end

  // Write, read or write-through
  always @(posedge clk) begin
    if (men && wen && !$isunknown(addr)) mem[addr] <= (mem[addr] & ~bm) | (din & bm);
    if (men && ren) begin
      if (wen) dout <= (mem[addr] & ~bm) | (din & bm);
      else dout <= mem[addr];
    end
  end

endmodule

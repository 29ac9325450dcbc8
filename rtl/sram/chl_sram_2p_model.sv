// Two-port SRAM macro model

module chl_sram_2p_model #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic a_clk,
    input logic a_men,
    input logic a_wen,
    input logic a_ren,
    input logic [ADDR_W-1:0] a_addr,
    input logic [WIDTH-1:0] a_din,
    input logic [WIDTH-1:0] a_bm,
    input logic a_dly,
    output logic [WIDTH-1:0] a_dout,
    input logic b_clk,
    input logic b_men,
    input logic b_wen,
    input logic b_ren,
    input logic [ADDR_W-1:0] b_addr,
    input logic [WIDTH-1:0] b_din,
    input logic [WIDTH-1:0] b_bm,
    input logic b_dly,
    output logic [WIDTH-1:0] b_dout
);

  // Each port writes the array on its own clock, as in the macro
  /* verilator lint_off MULTIDRIVEN */
  logic [WIDTH-1:0] mem[DEPTH];
  /* verilator lint_on MULTIDRIVEN */

  // Check the delay setting
  always @(posedge a_clk) begin
    if (a_dly !== 1'b1) $error("%m: A_DLY must be tied high");
  end

  always @(posedge b_clk) begin
    if (b_dly !== 1'b1) $error("%m: B_DLY must be tied high");
  end

  // Port A
  always @(posedge a_clk) begin
    if (a_men && a_wen && !$isunknown(a_addr)) begin
      mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
    end
    if (a_men && a_ren) begin
      if (a_wen) a_dout <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
      else if (b_men && b_wen && a_addr == b_addr) a_dout <= 'x;
      else a_dout <= mem[a_addr];
    end
  end

  // Port B. A read that meets a write of the other port at the same address returns unknown
  // data, because the macro has no conflict handling. Both ports are assumed to share a clock.
  always @(posedge b_clk) begin
    if (b_men && b_wen && !$isunknown(b_addr)) begin
      mem[b_addr] <= (mem[b_addr] & ~b_bm) | (b_din & b_bm);
    end
    if (b_men && b_ren) begin
      if (b_wen) b_dout <= (mem[b_addr] & ~b_bm) | (b_din & b_bm);
      else if (a_men && a_wen && a_addr == b_addr) b_dout <= 'x;
      else b_dout <= mem[b_addr];
    end
  end

endmodule

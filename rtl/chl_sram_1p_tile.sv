// Single-port SRAM macro tile

module chl_sram_1p_tile #(
    parameter int MACRO  = 0,
    parameter int ADDR_W = 10,
    parameter int DATA_W = 32
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [DATA_W-1:0] wdata,
    output logic [DATA_W-1:0] rdata
);

  // Bit masks open and BIST off
  case (MACRO)
    0: begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    1: begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    2: begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    3: begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    4: begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    5: begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    6: begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    7: begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    8: begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    9: begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    10: begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    11: begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    12: begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    13: begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    14: begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    15: begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    16: begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_BM('1),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
    17: begin : g_8192x32
      RM_IHPSG13_1P_8192x32_c4 u_macro (
          .A_CLK (clk),
          .A_MEN (en),
          .A_WEN (we),
          .A_REN (!we),
          .A_ADDR(addr),
          .A_DIN (wdata),
          .A_DLY (1'b1),
          .A_DOUT(rdata)
      );
    end
    default:
    begin : g_none
      $error("no SRAM macro numbered %0d", MACRO);
    end
  endcase

endmodule

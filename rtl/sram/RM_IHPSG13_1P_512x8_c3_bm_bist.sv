// RM_IHPSG13_1P_512x8_c3_bm_bist simulation model

module RM_IHPSG13_1P_512x8_c3_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [8:0] A_ADDR,
    input logic [7:0] A_DIN,
    input logic [7:0] A_BM,
    input logic A_DLY,
    output logic [7:0] A_DOUT,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [8:0] A_BIST_ADDR,
    input logic [7:0] A_BIST_DIN,
    input logic [7:0] A_BIST_BM
);

  // Take the BIST pins while BIST is enabled
  chl_sram_1p_model #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_model (
      .clk (A_BIST_EN ? A_BIST_CLK : A_CLK),
      .men (A_BIST_EN ? A_BIST_MEN : A_MEN),
      .wen (A_BIST_EN ? A_BIST_WEN : A_WEN),
      .ren (A_BIST_EN ? A_BIST_REN : A_REN),
      .addr(A_BIST_EN ? A_BIST_ADDR : A_ADDR),
      .din (A_BIST_EN ? A_BIST_DIN : A_DIN),
      .bm  (A_BIST_EN ? A_BIST_BM : A_BM),
      .dly (A_DLY),
      .dout(A_DOUT)
  );

endmodule

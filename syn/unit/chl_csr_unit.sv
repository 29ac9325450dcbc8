// Register block with the table reads of the top

module chl_csr_unit
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    parameter bit TIERS_BUILT = 1'b1,
    localparam int CHMASK_ADDR_W = GROUP_W,
    localparam int CHMASK_DATA_W = GROUP_CHANNELS,
    localparam int K1_ADDR_W = CHAN_W,
    localparam int DMC_ADDR_W = TIER_W + COARSE_W,
    localparam int K2_ADDR_W = SUBBAND_W,
    localparam int DMF_ADDR_W = TIER_W + DM_W,
    localparam int THRESH_ADDR_W = TIER_W + WIDTH_CODE_W,
    localparam int SWEEP_ADDR_W = TIER_W + COARSE_W
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    output logic irq,

    // Configuration and status
    output cfg_t cfg,
    input logic [NUM_EVENTS-1:0] events,
    input logic fill_tile,
    input logic [FAULT_W-1:0] faults,
    input logic ingest_idle,
    input logic mem_idle,
    input logic seq_idle,
    input logic [RING_POS_W-1:0] cand_write_index,
    input logic [31:0] cand_sequence,
    input logic cand_irq,
    input logic [NUM_TIERS-1:0] tier_active,

    // Table swap
    output logic swap_req,
    output logic swap_history,
    output logic swap_flush,
    output logic [NUM_TIERS-1:0] swap_tier_history,
    output logic [NUM_TIERS-1:0] swap_tier_flush,
    input logic swap_busy,

    // Channel mask read
    input logic chmask_rd_en,
    input logic chmask_rd_bank,
    input logic [CHMASK_ADDR_W-1:0] chmask_rd_addr,
    output logic [CHMASK_DATA_W-1:0] chmask_rd_data,

    // Channel factor read
    input logic k1_rd_en,
    input logic k1_rd_bank,
    input logic [K1_ADDR_W-1:0] k1_rd_addr,
    output logic [FACTOR_W-1:0] k1_rd_data,

    // Coarse DM factor read
    input logic dmc_rd_en,
    input logic dmc_rd_bank,
    input logic [DMC_ADDR_W-1:0] dmc_rd_addr,
    output logic [FACTOR_W-1:0] dmc_rd_data,

    // Subband factor read
    input logic k2_rd_en,
    input logic k2_rd_bank,
    input logic [K2_ADDR_W-1:0] k2_rd_addr,
    output logic [FACTOR_W-1:0] k2_rd_data,

    // Fine DM factor read
    input logic dmf_rd_en,
    input logic dmf_rd_bank,
    input logic [DMF_ADDR_W-1:0] dmf_rd_addr,
    output logic [FACTOR_W-1:0] dmf_rd_data,

    // Threshold read
    input logic thresh_rd_en,
    input logic thresh_rd_bank,
    input logic [THRESH_ADDR_W-1:0] thresh_rd_addr,
    output logic [THRESH_W-1:0] thresh_rd_data,

    // Sweep factor read
    input logic dmc_sweep_rd_en,
    input logic dmc_sweep_rd_bank,
    input logic [SWEEP_ADDR_W-1:0] dmc_sweep_rd_addr,
    output logic [FACTOR_W-1:0] dmc_sweep_rd_data,

    output logic [FACTOR_W-1:0] k1_top[2]
);

  // Table read interfaces
  chl_tbl_rd_if #(
      .ADDR_W(CHMASK_ADDR_W),
      .DATA_W(CHMASK_DATA_W)
  ) chmask_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(K1_ADDR_W),
      .DATA_W(FACTOR_W)
  ) k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(DMC_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmc_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(K2_ADDR_W),
      .DATA_W(FACTOR_W)
  ) k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(DMF_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(THRESH_ADDR_W),
      .DATA_W(THRESH_W)
  ) thresh_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(SWEEP_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmc_sweep_rd ();

  // Flatten the reads
  assign chmask_rd.en = chmask_rd_en;
  assign chmask_rd.bank = chmask_rd_bank;
  assign chmask_rd.addr = chmask_rd_addr;
  assign chmask_rd_data = chmask_rd.data;

  assign k1_rd.en = k1_rd_en;
  assign k1_rd.bank = k1_rd_bank;
  assign k1_rd.addr = k1_rd_addr;
  assign k1_rd_data = k1_rd.data;

  assign dmc_rd.en = dmc_rd_en;
  assign dmc_rd.bank = dmc_rd_bank;
  assign dmc_rd.addr = dmc_rd_addr;
  assign dmc_rd_data = dmc_rd.data;

  assign k2_rd.en = k2_rd_en;
  assign k2_rd.bank = k2_rd_bank;
  assign k2_rd.addr = k2_rd_addr;
  assign k2_rd_data = k2_rd.data;

  assign dmf_rd.en = dmf_rd_en;
  assign dmf_rd.bank = dmf_rd_bank;
  assign dmf_rd.addr = dmf_rd_addr;
  assign dmf_rd_data = dmf_rd.data;

  assign thresh_rd.en = thresh_rd_en;
  assign thresh_rd.bank = thresh_rd_bank;
  assign thresh_rd.addr = thresh_rd_addr;
  assign thresh_rd_data = thresh_rd.data;

  assign dmc_sweep_rd.en = dmc_sweep_rd_en;
  assign dmc_sweep_rd.bank = dmc_sweep_rd_bank;
  assign dmc_sweep_rd.addr = dmc_sweep_rd_addr;
  assign dmc_sweep_rd_data = dmc_sweep_rd.data;

  chl_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE),
      .TIERS_BUILT (TIERS_BUILT)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .events(events),
      .fill_tile(fill_tile),
      .faults(faults),
      .ingest_idle(ingest_idle),
      .mem_idle(mem_idle),
      .seq_idle(seq_idle),
      .cand_write_index(cand_write_index),
      .cand_sequence(cand_sequence),
      .cand_irq(cand_irq),
      .tier_active(tier_active),
      .swap_req(swap_req),
      .swap_history(swap_history),
      .swap_flush(swap_flush),
      .swap_tier_history(swap_tier_history),
      .swap_tier_flush(swap_tier_flush),
      .swap_busy(swap_busy),
      .chmask_rd(chmask_rd),
      .k1_rd(k1_rd),
      .dmc_rd(dmc_rd),
      .k2_rd(k2_rd),
      .dmf_rd(dmf_rd),
      .thresh_rd(thresh_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .k1_top(k1_top)
  );

endmodule

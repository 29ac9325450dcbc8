// Stage 1 with the table reads of the top

module chl_sb1_unit
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int SUBBAND_IDX_W = $clog2(NUM_CHANNELS / SUBBAND_CHANNELS),
    localparam int K1_ADDR_W = CHAN_W,
    localparam int DMC_ADDR_W = TIER_W + COARSE_W
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_stage_if.stage stage,
    chl_mem_rd_if.client tm_rd,
    chl_mem_wr_if.client s1_wr,
    output logic poison_valid,
    output logic [RECENT_W-1:0] poison_block,
    output logic [COARSE_IDX_W-1:0] poison_coarse,
    output logic [SUBBAND_IDX_W-1:0] poison_subband,
    output logic poison_failed,
    output logic [TIER_W-1:0] poison_tier,
    output logic [RING_POS_W-1:0] poison_slot,
    output logic [TIER_PART_W-1:0] poison_part,

    // Channel factor read
    output logic k1_rd_en,
    output logic k1_rd_bank,
    output logic [K1_ADDR_W-1:0] k1_rd_addr,
    input logic [FACTOR_W-1:0] k1_rd_data,

    // Coarse DM factor read
    output logic dmc_rd_en,
    output logic dmc_rd_bank,
    output logic [DMC_ADDR_W-1:0] dmc_rd_addr,
    input logic [FACTOR_W-1:0] dmc_rd_data,

    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_clamp,
    output logic [FAULT_W-1:0] faults
);

  // Table read interfaces
  chl_tbl_rd_if #(
      .ADDR_W(K1_ADDR_W),
      .DATA_W(FACTOR_W)
  ) k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(DMC_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmc_rd ();

  // Flatten the reads
  assign k1_rd_en = k1_rd.en;
  assign k1_rd_bank = k1_rd.bank;
  assign k1_rd_addr = k1_rd.addr;
  assign k1_rd.data = k1_rd_data;

  assign dmc_rd_en = dmc_rd.en;
  assign dmc_rd_bank = dmc_rd.bank;
  assign dmc_rd_addr = dmc_rd.addr;
  assign dmc_rd.data = dmc_rd_data;

  chl_sb1 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_sb1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(stage),
      .tm_rd(tm_rd),
      .s1_wr(s1_wr),
      .poison_valid(poison_valid),
      .poison_block(poison_block),
      .poison_coarse(poison_coarse),
      .poison_subband(poison_subband),
      .poison_failed(poison_failed),
      .poison_tier(poison_tier),
      .poison_slot(poison_slot),
      .poison_part(poison_part),
      .k1_rd(k1_rd),
      .dmc_rd(dmc_rd),
      .events(events),
      .tier_clamp(tier_clamp),
      .faults(faults)
  );

endmodule

// Stage 2 with the table reads of the top

module chl_sb2_unit
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int SUBBAND_IDX_W = $clog2(NUM_CHANNELS / SUBBAND_CHANNELS),
    localparam int K2_ADDR_W = SUBBAND_W,
    localparam int DMF_ADDR_W = TIER_W + DM_W,
    localparam int SWEEP_ADDR_W = TIER_W + COARSE_W
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_stage_if.stage stage,
    chl_mem_rd_if.client s1_rd,
    chl_dd_if.source dd_out,

    // Subband factor read
    output logic k2_rd_en,
    output logic k2_rd_bank,
    output logic [K2_ADDR_W-1:0] k2_rd_addr,
    input logic [FACTOR_W-1:0] k2_rd_data,

    // Fine DM factor read
    output logic dmf_rd_en,
    output logic dmf_rd_bank,
    output logic [DMF_ADDR_W-1:0] dmf_rd_addr,
    input logic [FACTOR_W-1:0] dmf_rd_data,

    // Sweep factor read
    output logic dmc_sweep_rd_en,
    output logic dmc_sweep_rd_bank,
    output logic [SWEEP_ADDR_W-1:0] dmc_sweep_rd_addr,
    input logic [FACTOR_W-1:0] dmc_sweep_rd_data,

    input logic [FACTOR_W-1:0] k1_top[2],
    input logic poison_valid,
    input logic [TIER_W-1:0] poison_tier,
    input logic [TIER_PART_W-1:0] poison_part,
    input logic [RECENT_W-1:0] poison_block,
    input logic [COARSE_IDX_W-1:0] poison_coarse,
    input logic [SUBBAND_IDX_W-1:0] poison_subband,
    input logic poison_failed,
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_clamp,
    output logic [FAULT_W-1:0] faults
);

  // Table read interfaces
  chl_tbl_rd_if #(
      .ADDR_W(K2_ADDR_W),
      .DATA_W(FACTOR_W)
  ) k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(DMF_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(SWEEP_ADDR_W),
      .DATA_W(FACTOR_W)
  ) dmc_sweep_rd ();

  // Flatten the reads
  assign k2_rd_en = k2_rd.en;
  assign k2_rd_bank = k2_rd.bank;
  assign k2_rd_addr = k2_rd.addr;
  assign k2_rd.data = k2_rd_data;

  assign dmf_rd_en = dmf_rd.en;
  assign dmf_rd_bank = dmf_rd.bank;
  assign dmf_rd_addr = dmf_rd.addr;
  assign dmf_rd.data = dmf_rd_data;

  assign dmc_sweep_rd_en = dmc_sweep_rd.en;
  assign dmc_sweep_rd_bank = dmc_sweep_rd.bank;
  assign dmc_sweep_rd_addr = dmc_sweep_rd.addr;
  assign dmc_sweep_rd.data = dmc_sweep_rd_data;

  chl_sb2 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_sb2 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(stage),
      .s1_rd(s1_rd),
      .dd_out(dd_out),
      .k2_rd(k2_rd),
      .dmf_rd(dmf_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .k1_top(k1_top),
      .poison_valid(poison_valid),
      .poison_tier(poison_tier),
      .poison_part(poison_part),
      .poison_block(poison_block),
      .poison_coarse(poison_coarse),
      .poison_subband(poison_subband),
      .poison_failed(poison_failed),
      .events(events),
      .tier_clamp(tier_clamp),
      .faults(faults)
  );

endmodule

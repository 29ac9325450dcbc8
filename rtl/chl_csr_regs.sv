// Ring and control registers

module chl_csr_regs
  import chl_pkg::*;
  import chl_csr_pkg::*;
#(
    parameter bit TIERS_BUILT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Register port
    chl_csr_reg_if.registers regs,

    // Pipeline state
    input logic pipeline_idle,
    input logic [NUM_TIERS-1:0] tier_active,

    // Register fields used by the block
    output logic ctrl_enable,
    output logic [IRQ_W-1:0] irq_enable,
    output table_e tbl_sel,
    output logic [TIER_W-1:0] tbl_tier,
    output cfg_t cfg
);

  logic [31:0] strobe_mask;

  assign strobe_mask = {
    {8{regs.wstrb[3]}}, {8{regs.wstrb[2]}}, {8{regs.wstrb[1]}}, {8{regs.wstrb[0]}}
  };

  // Write the registers
  logic [31:0] rw_q[NUM_RW];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_RW; i++) begin
      if (!rst_n) rw_q[i] <= RW_RESET[i];
      else if (regs.write[i]) begin
        rw_q[i] <= (rw_q[i] & ~(RW_MASK[i] & strobe_mask)) |
            (regs.wdata & RW_MASK[i] & strobe_mask);
      end
    end
  end

  assign ctrl_enable = rw_q[RW_CTRL][CTRL_ENABLE];
  assign irq_enable  = rw_q[RW_IRQ_ENABLE][IRQ_W-1:0];
  assign tbl_sel     = table_e'(rw_q[RW_TBL_SEL][TBL_SEL_LSB+:3]);
  assign tbl_tier    = rw_q[RW_TBL_SEL][TBL_TIER_LSB+:TIER_W];

  // Hold the enable low after a disable until the pipeline has drained, also when software sets
  // CTRL.ENABLE again in between, because ingest alone cannot tell when the last block has left.
  logic enable_clearing;
  logic restart_hold;

  assign enable_clearing = regs.ctrl_write && ctrl_enable && !regs.wdata[CTRL_ENABLE];

  always_ff @(posedge clk) begin
    if (!rst_n) restart_hold <= 1'b0;
    else if (enable_clearing) restart_hold <= 1'b1;
    else if (pipeline_idle) restart_hold <= 1'b0;
  end

  // Select read data, with the read-only ACTIVE field beside TIER_CTRL.ENABLE
  logic [31:0] tier_active_field;
  logic [31:0] rw_read;

  assign tier_active_field = (TIERS_BUILT && regs.select[RW_TIER_CTRL]) ?
      32'(tier_active) << TIER_ACTIVE_LSB : '0;

  always_comb begin
    rw_read = tier_active_field;
    for (int i = 0; i < NUM_RW; i++) if (regs.select[i]) rw_read = rw_read | rw_q[i];
  end

  assign regs.read_data = rw_read;

  // Group the ring registers by tier
  logic [31:0] tier_ring[NUM_TIERS][TIER_RING_REGS];

  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier_ring
    for (genvar index = 0; index < TIER_RING_REGS; index++) begin : g_register
      assign tier_ring[tier][index] = rw_q[RW_TIER1_TM_BASE_LO+TIER_RING_REGS*tier+index];
    end
  end

  // Drive the configuration
  always_comb begin
    cfg = '0;
    cfg.enable = ctrl_enable && !restart_hold;
    cfg.beam_id = rw_q[RW_BEAM_ID][15:0];
    cfg.resync_limit = rw_q[RW_RESYNC_LIMIT][15:0];
    cfg.stale_limit = rw_q[RW_STALE_LIMIT][15:0];
    cfg.spectrum_period = rw_q[RW_SPECTRUM_PERIOD][23:0];
    cfg.norm_alpha_shift = rw_q[RW_NORM_CTRL][3:0];
    cfg.norm_clip_sq = rw_q[RW_NORM_CTRL][15:8];
    cfg.sat_level = rw_q[RW_NORM_CTRL][23:16];
    cfg.norm_seed_var = rw_q[RW_SEED_VAR][VAR_W-1:0];
    cfg.kurt_low = rw_q[RW_RFI_CTRL][7:0];
    cfg.kurt_high = rw_q[RW_RFI_CTRL][15:8];
    cfg.zero_dm_sq = rw_q[RW_RFI_CTRL][23:16];
    cfg.tm_base = ring_base(rw_q[RW_TM_BASE_HI], rw_q[RW_TM_BASE_LO]);
    cfg.tm_tiles = rw_q[RW_TM_TILES][RING_POS_W-1:0];
    cfg.s1_base = ring_base(rw_q[RW_S1_BASE_HI], rw_q[RW_S1_BASE_LO]);
    cfg.s1_blocks = rw_q[RW_S1_BLOCKS][RING_POS_W-1:0];
    cfg.cand_base = ring_base(rw_q[RW_CAND_BASE_HI], rw_q[RW_CAND_BASE_LO]);
    cfg.cand_records = rw_q[RW_CAND_RECORDS][RING_POS_W-1:0];
    cfg.cand_read_index = rw_q[RW_CAND_READ_INDEX][RING_POS_W-1:0];
    cfg.starve_limit = rw_q[RW_STARVE_LIMIT][15:0];
    cfg.mem_timeout = rw_q[RW_MEM_TIMEOUT][23:0];
    cfg.bxs_min_count = rw_q[RW_BXS_CTRL][8:0];
    cfg.bxs_clip = rw_q[RW_BXS_CTRL][23:16];
    cfg.bxs_out_frac = rw_q[RW_BXS_CTRL2][7:0];
    cfg.mask_frac = rw_q[RW_BXS_CTRL2][15:8];
    cfg.clu_delta_dm = rw_q[RW_CLU_CTRL][7:0];
    cfg.clu_delta_t = rw_q[RW_CLU_CTRL][15:8];
    cfg.storm_limit = rw_q[RW_CLU_CTRL][31:16];
    cfg.irq_count = rw_q[RW_IRQ_COAL][7:0];
    cfg.irq_time = rw_q[RW_IRQ_COAL][31:8];

    // Tier enables reach the pipeline only where the tiers are built in
    cfg.tier_enable = TIERS_BUILT ? rw_q[RW_TIER_CTRL][NUM_TIERS-1:0] : '0;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      cfg.tier_tm_base[tier] =
          ring_base(tier_ring[tier][TIER_TM_BASE_HI], tier_ring[tier][TIER_TM_BASE_LO]);
      cfg.tier_tm_tiles[tier] = tier_ring[tier][TIER_TM_TILES][RING_POS_W-1:0];
      cfg.tier_s1_base[tier] =
          ring_base(tier_ring[tier][TIER_S1_BASE_HI], tier_ring[tier][TIER_S1_BASE_LO]);
      cfg.tier_s1_blocks[tier] = tier_ring[tier][TIER_S1_BLOCKS][RING_POS_W-1:0];
    end
  end

endmodule

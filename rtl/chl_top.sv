// Chilwa-SPS top level

module chl_top
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE   = 64
) (
    input logic clk,
    input logic rst_n,

    // Spectrum packets
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic s_axis_tlast,

    // Memory write address
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,

    // Memory write data
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,

    // Memory write response
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,

    // Memory read address
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,

    // Memory read data
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,

    // Control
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

    // Trigger records
    output logic m_axis_trig_tvalid,
    input logic m_axis_trig_tready,
    output logic [AXIS_W-1:0] m_axis_trig_tdata,
    output logic m_axis_trig_tlast
);

  cfg_t cfg;

  // Unit streams
  chl_spec_if spec ();
  chl_norm_if norm ();
  chl_dd_if dd ();
  chl_hit_if hit ();
  chl_cand_if cand ();

  // Memory clients
  chl_mem_wr_if ctt_wr ();
  chl_mem_rd_if sb1_rd ();
  chl_mem_wr_if sb1_wr ();
  chl_mem_rd_if sb2_rd ();
  chl_mem_wr_if out_wr ();
  chl_tier_wr_if tier1_wr ();
  chl_tier_wr_if tier2_wr ();
  chl_tier_wr_if tier3_wr ();

  // Sequencing
  chl_tile_if tile ();
  chl_stage_if sb1_stage ();
  chl_stage_if sb2_stage ();
  chl_tier_done_if seq_tier_done ();
  chl_tier_beat_if ctt_tier_beat ();

  // Table reads
  chl_tbl_rd_if #(
      .ADDR_W(GROUP_W),
      .DATA_W(GROUP_CHANNELS)
  ) chmask_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(CHAN_W),
      .DATA_W(FACTOR_W)
  ) k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(SUBBAND_W),
      .DATA_W(FACTOR_W)
  ) k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + DM_W),
      .DATA_W(FACTOR_W)
  ) dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + WIDTH_CODE_W),
      .DATA_W(THRESH_W)
  ) thresh_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_sweep_rd ();

  // Sweep of each DM trial
  logic [FACTOR_W-1:0] k1_top[2];

  // Events and faults
  logic [NUM_EVENTS-1:0] ingest_events;
  logic [NUM_EVENTS-1:0] norm_events;
  logic norm_fill_tile;
  logic [NUM_EVENTS-1:0] ctt_events;
  logic [NUM_EVENTS-1:0] mem_events;
  logic [NUM_EVENTS-1:0] sb1_events;
  logic [NUM_EVENTS-1:0] sb2_events;
  logic [NUM_EVENTS-1:0] bxs_events;
  logic [NUM_TIERS-1:0] bxs_tier_hits;
  logic [NUM_TIERS-1:0] bxs_tier_passes;
  logic [NUM_EVENTS-1:0] tier_events;
  logic [NUM_EVENTS-1:0] clu_events;
  logic [NUM_EVENTS-1:0] out_events;
  logic [NUM_EVENTS-1:0] events;
  logic [FAULT_W-1:0] mem_faults;
  logic [FAULT_W-1:0] sb1_faults;
  logic [FAULT_W-1:0] sb2_faults;
  logic [FAULT_W-1:0] faults;

  // Stage-1 run results
  logic poison_valid;
  logic [RECENT_W-1:0] poison_block;
  logic [$clog2(NUM_COARSE)-1:0] poison_coarse;
  logic [$clog2(NUM_CHANNELS / SUBBAND_CHANNELS)-1:0] poison_subband;
  logic poison_failed;
  logic [TIER_W-1:0] poison_tier;
  logic [TIER_PART_W-1:0] poison_part;
  logic [NUM_TIERS-1:0] sb1_tier_clamp;
  logic [NUM_TIERS-1:0] sb2_tier_clamp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Stage 2 keys its tier poison by slot use, not by slot
  logic [RING_POS_W-1:0] poison_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Status and hand-offs
  logic ingest_idle;
  logic ingest_block_start;
  logic [INDEX_W-1:0] ingest_block_index;
  logic next_bank;
  logic swap_req;
  logic swap_history;
  logic swap_flush;
  logic swap_busy;
  logic [NUM_TIERS-1:0] tier_active;
  logic [NUM_TIERS-1:0] swap_tier_history;
  logic [NUM_TIERS-1:0] swap_tier_flush;
  logic bxs_block_start;
  logic bxs_bank;
  logic clu_release;
  logic clu_release_storm;
  logic [INDEX_W-1:0] clu_release_index;
  logic [TIER_W-1:0] clu_release_tier;
  logic bxs_span_set;
  logic [INDEX_W-1:0] bxs_span_index;
  logic [TIER_W-1:0] bxs_span_tier;
  logic mem_idle;
  logic seq_idle;

  logic [NUM_TIERS-1:0] seq_claim_tier_enable;
  logic [RING_POS_W-1:0] seq_claim_tier_pos[NUM_TIERS];
  logic [RING_POS_W-1:0] cand_write_index;
  logic [31:0] cand_sequence;
  logic cand_irq;

  assign events = ingest_events | norm_events | ctt_events | mem_events | sb1_events |
      sb2_events | bxs_events | clu_events | out_events | tier_events;
  assign faults = mem_faults | sb1_faults | sb2_faults;

  // Place the tier counters of stage 1, stage 2 and the boxcar search
  always_comb begin
    tier_events = '0;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      tier_events[int'(EV_TIER1_HITS)+TIER_EVENTS*tier] = bxs_tier_hits[tier];
      tier_events[int'(EV_TIER1_BLOCKS)+TIER_EVENTS*tier] = bxs_tier_passes[tier];
      tier_events[int'(EV_TIER1_TABLE_CLAMP)+TIER_EVENTS*tier] =
          sb1_tier_clamp[tier] | sb2_tier_clamp[tier];
    end
  end

  chl_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .spec_out(spec),
      .next_bank(next_bank),
      .block_start(ingest_block_start),
      .block_index(ingest_block_index),
      .idle(ingest_idle),
      .events(ingest_events)
  );

  chl_norm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .spec_in(spec),
      .norm_out(norm),
      .chmask_rd(chmask_rd),
      .events(norm_events),
      .fill_tile(norm_fill_tile)
  );

  chl_ctt #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ctt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .norm_in(norm),
      .tm_wr(ctt_wr),
      .tile(tile),
      .claim_tier_enable(seq_claim_tier_enable),
      .claim_tier_pos(seq_claim_tier_pos),
      .tier_beat(ctt_tier_beat),
      .events(ctt_events)
  );

  chl_tier #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tier (
      .clk(clk),
      .rst_n(rst_n),
      .beat_in(ctt_tier_beat),
      .tier1_wr(tier1_wr),
      .tier2_wr(tier2_wr),
      .tier3_wr(tier3_wr),
      .done_out(seq_tier_done)
  );

  chl_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ctt_wr(ctt_wr),
      .sb1_rd(sb1_rd),
      .sb1_wr(sb1_wr),
      .sb2_rd(sb2_rd),
      .out_wr(out_wr),
      .tier1_wr(tier1_wr),
      .tier2_wr(tier2_wr),
      .tier3_wr(tier3_wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .idle(mem_idle),
      .events(mem_events),
      .faults(mem_faults)
  );

  chl_sb1 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_sb1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(sb1_stage),
      .tm_rd(sb1_rd),
      .s1_wr(sb1_wr),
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
      .events(sb1_events),
      .tier_clamp(sb1_tier_clamp),
      .faults(sb1_faults)
  );

  chl_sb2 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_sb2 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(sb2_stage),
      .s1_rd(sb2_rd),
      .dd_out(dd),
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
      .events(sb2_events),
      .tier_clamp(sb2_tier_clamp),
      .faults(sb2_faults)
  );

  chl_bxs #(
      .NUM_COARSE(NUM_COARSE)
  ) u_bxs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .dd_in(dd),
      .hit_out(hit),
      .thresh_rd(thresh_rd),
      .block_start(bxs_block_start),
      .block_bank(bxs_bank),
      .span_set(bxs_span_set),
      .span_tier(bxs_span_tier),
      .span_index(bxs_span_index),
      .events(bxs_events),
      .tier_hits(bxs_tier_hits),
      .tier_passes(bxs_tier_passes)
  );

  chl_clu u_clu (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .hit_in(hit),
      .cand_out(cand),
      .release_block(clu_release),
      .release_storm(clu_release_storm),
      .release_index(clu_release_index),
      .release_tier(clu_release_tier),
      .events(clu_events)
  );

  // Clustering does not yet report the storm veto of a released block

  chl_out #(
      .NUM_COARSE(NUM_COARSE)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .cand_in(cand),
      .cand_wr(out_wr),
      .m_axis_trig_tvalid(m_axis_trig_tvalid),
      .m_axis_trig_tready(m_axis_trig_tready),
      .m_axis_trig_tdata(m_axis_trig_tdata),
      .m_axis_trig_tlast(m_axis_trig_tlast),
      .write_index(cand_write_index),
      .sequence_number(cand_sequence),
      .cand_irq(cand_irq),
      .events(out_events)
  );

  chl_seq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tile(tile),
      .tier_done(seq_tier_done),
      .sb1_stage(sb1_stage),
      .sb2_stage(sb2_stage),
      .tier_enable(cfg.tier_enable),
      .tier_active(tier_active),
      .claim_tier_enable(seq_claim_tier_enable),
      .claim_tier_pos(seq_claim_tier_pos),
      .ingest_block_start(ingest_block_start),
      .ingest_block_index(ingest_block_index),
      .next_bank(next_bank),
      .swap_req(swap_req),
      .swap_history(swap_history),
      .swap_flush(swap_flush),
      .swap_tier_history(swap_tier_history),
      .swap_tier_flush(swap_tier_flush),
      .swap_busy(swap_busy),
      .bxs_block_start(bxs_block_start),
      .bxs_bank(bxs_bank),
      .clu_release(clu_release),
      .clu_release_storm(clu_release_storm),
      .clu_release_index(clu_release_index),
      .clu_release_tier(clu_release_tier),
      .bxs_span_set(bxs_span_set),
      .bxs_span_index(bxs_span_index),
      .bxs_span_tier(bxs_span_tier),
      .idle(seq_idle)
  );

  chl_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE),
      .TIERS_BUILT (1'b1)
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
      .fill_tile(norm_fill_tile),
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

// Banked delay, mask and threshold tables

module chl_csr_tables
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE   = 64
) (
    input logic clk,
    input logic rst_n,

    // Register side writes, always on the inactive bank
    input logic host_wr_en,
    input table_e host_wr_table,
    input logic [TIER_W-1:0] host_wr_tier,
    input logic host_wr_bank,
    input logic [CHAN_W-1:0] host_wr_addr,
    input logic [FACTOR_W-1:0] host_wr_data,

    // Register side reads, requested from flops
    input logic host_rd_en,
    input table_e host_rd_table,
    input logic [TIER_W-1:0] host_rd_tier,
    input logic host_rd_bank,
    input logic [CHAN_W-1:0] host_rd_addr,
    output logic host_rd_valid,
    output logic [FACTOR_W-1:0] host_rd_data,

    // Stage read ports
    chl_tbl_rd_if.table_side chmask_rd,
    chl_tbl_rd_if.table_side k1_rd,
    chl_tbl_rd_if.table_side dmc_rd,
    chl_tbl_rd_if.table_side k2_rd,
    chl_tbl_rd_if.table_side dmf_rd,
    chl_tbl_rd_if.table_side thresh_rd,

    // Sweep of each DM trial
    chl_tbl_rd_if.table_side dmc_sweep_rd,
    output logic [FACTOR_W-1:0] k1_top[2]
);

  localparam int NUM_BANKS = 2;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_DMS = NUM_COARSE * FINE_PER_COARSE;
  localparam int NUM_TIER_COARSE = NUM_COARSE / 2;
  localparam int NUM_TIER_DMS = NUM_TIER_COARSE * FINE_PER_COARSE;
  localparam int K1_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int TIER_DM_W = $clog2(NUM_TIER_DMS);
  localparam int TIER_COARSE_W = $clog2(NUM_TIER_COARSE);

  // One DMF RAM per bank holds the base table and then the three tier tables
  localparam int DMF_DEPTH = NUM_DMS + NUM_TIERS * NUM_TIER_DMS;
  localparam int DMF_ADDR_W = $clog2(DMF_DEPTH);
  localparam int DMF_TABLE_W = DMF_ADDR_W - TIER_DM_W;
  localparam int GROUP_SEL_W = $clog2(GROUP_CHANNELS);
  localparam int GROUP_ADDR_W = $clog2(NUM_GROUPS);
  localparam int K2_ADDR_W = $clog2(NUM_SUBBANDS);
  localparam int DMC_ADDR_W = $clog2(NUM_COARSE);
  localparam logic [GROUP_W:0] GROUP_LIMIT = (GROUP_W + 1)'(NUM_GROUPS);
  localparam logic [SUBBAND_W:0] K2_LIMIT = (SUBBAND_W + 1)'(NUM_SUBBANDS);
  localparam logic [COARSE_W:0] DMC_LIMIT = (COARSE_W + 1)'(NUM_COARSE);
  localparam logic [COARSE_W:0] TIER_DMC_LIMIT = (COARSE_W + 1)'(NUM_TIER_COARSE);
  localparam logic [K1_ADDR_W-1:0] K1_TOP_ADDR = K1_ADDR_W'(NUM_CHANNELS - 1);

  // Place a DMF entry of a pass tier in the shared RAM. The base table takes the first two
  // tier-sized parts and tier k the part k + 1, because the base has twice the tier's trials.
  function automatic logic [DMF_ADDR_W-1:0] dmf_location(input logic [TIER_W-1:0] tier,
                                                         input logic [DM_W-1:0] entry);
    logic [DMF_TABLE_W-1:0] part;
    part = (tier == '0) ? DMF_TABLE_W'(entry[TIER_DM_W]) : DMF_TABLE_W'(tier) + 1'b1;
    return {part, entry[TIER_DM_W-1:0]};
  endfunction

  // Flop tables, the tier thresholds beside the base ones
  logic [GROUP_CHANNELS-1:0] chmask[NUM_BANKS][NUM_GROUPS];
  logic [FACTOR_W-1:0] k2[NUM_BANKS][NUM_SUBBANDS];
  logic [FACTOR_W-1:0] dmc[NUM_BANKS][NUM_COARSE];
  logic [FACTOR_W-1:0] tier_dmc[NUM_BANKS][NUM_TIERS][NUM_TIER_COARSE];
  logic [THRESH_W-1:0] thresh[NUM_BANKS][NUM_PASSES][NUM_WIDTHS];

  // Write from the host
  logic [GROUP_ADDR_W-1:0] wr_group;
  logic [GROUP_SEL_W-1:0] wr_lane;
  logic [K2_ADDR_W-1:0] wr_k2_addr;
  logic [DMC_ADDR_W-1:0] wr_dmc_addr;
  logic [TIER_COARSE_W-1:0] wr_tier_dmc_addr;
  logic [WIDTH_CODE_W-1:0] wr_thresh_addr;
  logic wr_base;

  assign wr_group = host_wr_addr[GROUP_SEL_W+:GROUP_ADDR_W];
  assign wr_lane = host_wr_addr[GROUP_SEL_W-1:0];
  assign wr_k2_addr = host_wr_addr[K2_ADDR_W-1:0];
  assign wr_dmc_addr = host_wr_addr[DMC_ADDR_W-1:0];
  assign wr_tier_dmc_addr = host_wr_addr[TIER_COARSE_W-1:0];
  assign wr_thresh_addr = host_wr_addr[WIDTH_CODE_W-1:0];
  assign wr_base = host_wr_tier == '0;

  // The register block refuses tier entries of the shared tables and past a tier's last entry
  always_ff @(posedge clk) begin
    if (host_wr_en) begin
      case (host_wr_table)
        TBL_CHMASK: chmask[host_wr_bank][wr_group][wr_lane] <= host_wr_data[0];
        TBL_K2: k2[host_wr_bank][wr_k2_addr] <= host_wr_data;
        TBL_DMC: begin
          if (wr_base) dmc[host_wr_bank][wr_dmc_addr] <= host_wr_data;
          for (int tier = 0; tier < NUM_TIERS; tier++) begin
            if (host_wr_tier == TIER_W'(tier + 1)) begin
              tier_dmc[host_wr_bank][tier][wr_tier_dmc_addr] <= host_wr_data;
            end
          end
        end
        TBL_THRESH: thresh[host_wr_bank][host_wr_tier][wr_thresh_addr] <= host_wr_data;
        TBL_K1, TBL_DMF: ;
        default: ;
      endcase
    end
  end

  // Split the read address
  logic [GROUP_ADDR_W-1:0] rd_group;
  logic [GROUP_SEL_W-1:0] rd_lane;
  logic [K2_ADDR_W-1:0] rd_k2_addr;
  logic [DMC_ADDR_W-1:0] rd_dmc_addr;
  logic [TIER_COARSE_W-1:0] rd_tier_dmc_addr;
  logic [WIDTH_CODE_W-1:0] rd_thresh_addr;

  assign rd_group = host_rd_addr[GROUP_SEL_W+:GROUP_ADDR_W];
  assign rd_lane = host_rd_addr[GROUP_SEL_W-1:0];
  assign rd_k2_addr = host_rd_addr[K2_ADDR_W-1:0];
  assign rd_dmc_addr = host_rd_addr[DMC_ADDR_W-1:0];
  assign rd_tier_dmc_addr = host_rd_addr[TIER_COARSE_W-1:0];
  assign rd_thresh_addr = host_rd_addr[WIDTH_CODE_W-1:0];

  // RAM tables, one single-port RAM per table and bank
  logic host_k1_free;
  logic host_dmf_free;
  logic host_k1_issue;
  logic host_dmf_issue;
  logic host_pending;
  logic host_want;
  logic [K1_ADDR_W-1:0] host_k1_addr;
  logic [DMF_ADDR_W-1:0] host_dmf_addr;
  logic [DMF_ADDR_W-1:0] stage_dmf_addr;
  logic [FACTOR_W-1:0] k1_rd_data[NUM_BANKS];
  logic [FACTOR_W-1:0] dmf_rd_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] k1_stage;
  logic [NUM_BANKS-1:0] dmf_stage;
  logic [NUM_BANKS-1:0] k1_host_read;
  logic [NUM_BANKS-1:0] dmf_host_read;
  logic [NUM_BANKS-1:0] k1_host_write;
  logic [NUM_BANKS-1:0] dmf_host_write;

  // A stage read of the host bank wins the RAM port, and the host read retries next cycle.
  // Stages read the host bank only while a swap is pending, when table accesses are refused.
  assign host_k1_free = !(k1_rd.en && k1_rd.bank == host_rd_bank);
  assign host_dmf_free = !(dmf_rd.en && dmf_rd.bank == host_rd_bank);
  assign host_want = host_rd_en || host_pending;
  assign host_k1_issue = host_want && host_rd_table == TBL_K1 && host_k1_free;
  assign host_dmf_issue = host_want && host_rd_table == TBL_DMF && host_dmf_free;

  // Select the host address by the request flops alone, since a read and a write never overlap
  assign host_k1_addr = host_want ? host_rd_addr[K1_ADDR_W-1:0] : host_wr_addr[K1_ADDR_W-1:0];
  assign host_dmf_addr = host_want ? dmf_location(
      host_rd_tier, host_rd_addr
  ) : dmf_location(
      host_wr_tier, host_wr_addr
  );
  assign stage_dmf_addr = dmf_location(dmf_rd.addr[DM_W+:TIER_W], dmf_rd.addr[DM_W-1:0]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam logic THIS_BANK = bank == 1;

    assign k1_stage[bank] = k1_rd.en && k1_rd.bank == THIS_BANK;
    assign dmf_stage[bank] = dmf_rd.en && dmf_rd.bank == THIS_BANK;
    assign k1_host_read[bank] = host_k1_issue && host_rd_bank == THIS_BANK;
    assign dmf_host_read[bank] = host_dmf_issue && host_rd_bank == THIS_BANK;
    assign k1_host_write[bank] = host_wr_en && host_wr_table == TBL_K1 && host_wr_bank == THIS_BANK;
    assign dmf_host_write[bank] = host_wr_en && host_wr_table == TBL_DMF && host_wr_bank == THIS_BANK;

    // A host write gives way to a stage read too, which the checker rules out
    chl_ram_1p #(
        .DEPTH(NUM_CHANNELS),
        .WIDTH(FACTOR_W)
    ) u_k1 (
        .clk(clk),
        .en(k1_stage[bank] || k1_host_read[bank] || k1_host_write[bank]),
        .we(k1_host_write[bank] && !k1_stage[bank]),
        .addr(k1_stage[bank] ? k1_rd.addr[K1_ADDR_W-1:0] : host_k1_addr),
        .wdata(host_wr_data),
        .rdata(k1_rd_data[bank])
    );

    chl_ram_1p #(
        .DEPTH(DMF_DEPTH),
        .WIDTH(FACTOR_W)
    ) u_dmf (
        .clk(clk),
        .en(dmf_stage[bank] || dmf_host_read[bank] || dmf_host_write[bank]),
        .we(dmf_host_write[bank] && !dmf_stage[bank]),
        .addr(dmf_stage[bank] ? stage_dmf_addr : host_dmf_addr),
        .wdata(host_wr_data),
        .rdata(dmf_rd_data[bank])
    );
  end

  // Keep the top channel's K1 entry in flops
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_k1_top
    always_ff @(posedge clk) begin
      if (k1_host_write[bank] && host_wr_addr[K1_ADDR_W-1:0] == K1_TOP_ADDR) begin
        k1_top[bank] <= host_wr_data;
      end
    end
  end

  // Register stage requests
  logic chmask_en_q;
  logic k1_en_q;
  logic dmc_en_q;
  logic dmc_sweep_en_q;
  logic k2_en_q;
  logic dmf_en_q;
  logic thresh_en_q;
  logic chmask_bank_q;
  logic k1_bank_q;
  logic dmc_bank_q;
  logic dmc_sweep_bank_q;
  logic k2_bank_q;
  logic dmf_bank_q;
  logic thresh_bank_q;
  logic [GROUP_W-1:0] chmask_addr_q;
  logic [TIER_W-1:0] dmc_tier_q;
  logic [COARSE_W-1:0] dmc_addr_q;
  logic [TIER_W-1:0] dmc_sweep_tier_q;
  logic [COARSE_W-1:0] dmc_sweep_addr_q;
  logic [SUBBAND_W-1:0] k2_addr_q;
  logic [TIER_W-1:0] thresh_tier_q;
  logic [WIDTH_CODE_W-1:0] thresh_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chmask_en_q <= 1'b0;
      k1_en_q <= 1'b0;
      dmc_en_q <= 1'b0;
      dmc_sweep_en_q <= 1'b0;
      k2_en_q <= 1'b0;
      dmf_en_q <= 1'b0;
      thresh_en_q <= 1'b0;
    end else begin
      chmask_en_q <= chmask_rd.en;
      k1_en_q <= k1_rd.en;
      dmc_en_q <= dmc_rd.en;
      dmc_sweep_en_q <= dmc_sweep_rd.en;
      k2_en_q <= k2_rd.en;
      dmf_en_q <= dmf_rd.en;
      thresh_en_q <= thresh_rd.en;
    end
  end

  always_ff @(posedge clk) begin
    if (chmask_rd.en) begin
      chmask_bank_q <= chmask_rd.bank;
      chmask_addr_q <= chmask_rd.addr;
    end
    if (k1_rd.en) k1_bank_q <= k1_rd.bank;
    if (dmc_rd.en) begin
      dmc_bank_q <= dmc_rd.bank;
      dmc_tier_q <= dmc_rd.addr[COARSE_W+:TIER_W];
      dmc_addr_q <= dmc_rd.addr[COARSE_W-1:0];
    end
    if (dmc_sweep_rd.en) begin
      dmc_sweep_bank_q <= dmc_sweep_rd.bank;
      dmc_sweep_tier_q <= dmc_sweep_rd.addr[COARSE_W+:TIER_W];
      dmc_sweep_addr_q <= dmc_sweep_rd.addr[COARSE_W-1:0];
    end
    if (k2_rd.en) begin
      k2_bank_q <= k2_rd.bank;
      k2_addr_q <= k2_rd.addr;
    end
    if (dmf_rd.en) dmf_bank_q <= dmf_rd.bank;
    if (thresh_rd.en) begin
      thresh_bank_q <= thresh_rd.bank;
      thresh_tier_q <= thresh_rd.addr[WIDTH_CODE_W+:TIER_W];
      thresh_addr_q <= thresh_rd.addr[WIDTH_CODE_W-1:0];
    end
  end

  // Select coarse DMs by tier, zero past the table's last entry
  logic [FACTOR_W-1:0] dmc_stage_entry;
  logic [FACTOR_W-1:0] dmc_sweep_entry;

  always_comb begin
    dmc_stage_entry = '0;
    dmc_sweep_entry = '0;
    if (dmc_tier_q == '0 && {1'b0, dmc_addr_q} < DMC_LIMIT) begin
      dmc_stage_entry = dmc[dmc_bank_q][dmc_addr_q[DMC_ADDR_W-1:0]];
    end
    if (dmc_sweep_tier_q == '0 && {1'b0, dmc_sweep_addr_q} < DMC_LIMIT) begin
      dmc_sweep_entry = dmc[dmc_sweep_bank_q][dmc_sweep_addr_q[DMC_ADDR_W-1:0]];
    end
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      if (dmc_tier_q == TIER_W'(tier + 1) && {1'b0, dmc_addr_q} < TIER_DMC_LIMIT) begin
        dmc_stage_entry = tier_dmc[dmc_bank_q][tier][dmc_addr_q[TIER_COARSE_W-1:0]];
      end
      if (dmc_sweep_tier_q == TIER_W'(tier + 1) && {1'b0, dmc_sweep_addr_q} < TIER_DMC_LIMIT) begin
        dmc_sweep_entry = tier_dmc[dmc_sweep_bank_q][tier][dmc_sweep_addr_q[TIER_COARSE_W-1:0]];
      end
    end
  end

  // Select thresholds by width code, zero past the last width
  logic [THRESH_W-1:0] thresh_stage_entry;
  logic [THRESH_W-1:0] thresh_host_entry;

  always_comb begin
    thresh_stage_entry = '0;
    thresh_host_entry  = '0;
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      if (thresh_addr_q == WIDTH_CODE_W'(width)) begin
        thresh_stage_entry = thresh[thresh_bank_q][thresh_tier_q][width];
      end
      if (rd_thresh_addr == WIDTH_CODE_W'(width)) begin
        thresh_host_entry = thresh[host_rd_bank][host_rd_tier][width];
      end
    end
  end

  // Return stage data
  always_ff @(posedge clk) begin
    if (chmask_en_q) begin
      chmask_rd.data <= ({1'b0, chmask_addr_q} < GROUP_LIMIT) ?
          chmask[chmask_bank_q][chmask_addr_q[GROUP_ADDR_W-1:0]] : '0;
    end
    if (k1_en_q) k1_rd.data <= k1_rd_data[k1_bank_q];
    if (dmc_en_q) dmc_rd.data <= dmc_stage_entry;
    if (dmc_sweep_en_q) dmc_sweep_rd.data <= dmc_sweep_entry;
    if (k2_en_q)
      k2_rd.data <= ({1'b0, k2_addr_q} < K2_LIMIT) ? k2[k2_bank_q][k2_addr_q[K2_ADDR_W-1:0]] : '0;
    if (dmf_en_q) dmf_rd.data <= dmf_rd_data[dmf_bank_q];
    if (thresh_en_q) thresh_rd.data <= thresh_stage_entry;
  end

  // Read for the host
  logic host_issued;
  logic host_free;
  logic [FACTOR_W-1:0] host_flop_data;

  always_comb begin
    host_flop_data = '0;
    case (host_rd_table)
      TBL_CHMASK: host_flop_data = FACTOR_W'(chmask[host_rd_bank][rd_group][rd_lane]);
      TBL_K2: host_flop_data = k2[host_rd_bank][rd_k2_addr];
      TBL_DMC: begin
        if (host_rd_tier == '0) host_flop_data = dmc[host_rd_bank][rd_dmc_addr];
        for (int tier = 0; tier < NUM_TIERS; tier++) begin
          if (host_rd_tier == TIER_W'(tier + 1)) begin
            host_flop_data = tier_dmc[host_rd_bank][tier][rd_tier_dmc_addr];
          end
        end
      end
      TBL_THRESH: host_flop_data = thresh_host_entry;
      TBL_K1, TBL_DMF: ;
      default: ;
    endcase
  end

  always_comb begin
    case (host_rd_table)
      TBL_K1: host_free = host_k1_free;
      TBL_DMF: host_free = host_dmf_free;
      TBL_CHMASK, TBL_K2, TBL_DMC, TBL_THRESH: host_free = 1'b1;
      default: host_free = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending <= 1'b0;
      host_issued  <= 1'b0;
    end else begin
      host_pending <= host_want && !host_free;
      host_issued  <= host_want && host_free;
    end
  end

  // Return host data in the cycle after the issue, straight from the RAM or the flops
  assign host_rd_valid = host_issued;

  always_comb begin
    case (host_rd_table)
      TBL_K1: host_rd_data = k1_rd_data[host_rd_bank];
      TBL_DMF: host_rd_data = dmf_rd_data[host_rd_bank];
      TBL_CHMASK, TBL_K2, TBL_DMC, TBL_THRESH: host_rd_data = host_flop_data;
      default: host_rd_data = host_flop_data;
    endcase
  end

  // Upper address bits are unused at the reduced size
  (* maybe_unused *)
  wire unused_addr = ^{host_wr_addr, host_rd_addr, k1_rd.addr, dmf_rd.addr};

endmodule

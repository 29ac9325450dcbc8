// Boxcar search with the threshold read of the top

module chl_bxs_unit
  import chl_pkg::*;
#(
    parameter int NUM_COARSE = 64,
    localparam int THRESH_ADDR_W = TIER_W + WIDTH_CODE_W
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_dd_if.sink dd_in,
    chl_hit_if.source hit_out,

    // Threshold read
    output logic thresh_rd_en,
    output logic thresh_rd_bank,
    output logic [THRESH_ADDR_W-1:0] thresh_rd_addr,
    input logic [THRESH_W-1:0] thresh_rd_data,

    output logic block_start,
    output logic block_bank,
    input logic span_set,
    input logic [TIER_W-1:0] span_tier,
    input logic [INDEX_W-1:0] span_index,
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_hits,
    output logic [NUM_TIERS-1:0] tier_passes
);

  // Table read interface
  chl_tbl_rd_if #(
      .ADDR_W(THRESH_ADDR_W),
      .DATA_W(THRESH_W)
  ) thresh_rd ();

  // Flatten the read
  assign thresh_rd_en   = thresh_rd.en;
  assign thresh_rd_bank = thresh_rd.bank;
  assign thresh_rd_addr = thresh_rd.addr;
  assign thresh_rd.data = thresh_rd_data;

  chl_bxs #(
      .NUM_COARSE(NUM_COARSE)
  ) u_bxs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .dd_in(dd_in),
      .hit_out(hit_out),
      .thresh_rd(thresh_rd),
      .block_start(block_start),
      .block_bank(block_bank),
      .span_set(span_set),
      .span_tier(span_tier),
      .span_index(span_index),
      .events(events),
      .tier_hits(tier_hits),
      .tier_passes(tier_passes)
  );

endmodule

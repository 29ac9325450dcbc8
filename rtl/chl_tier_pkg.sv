// Downsampling tier definitions

package chl_tier_pkg;
  import chl_pkg::*;

  // Tier index t stands for tier t + 1, with factor 2^(t + 1)
  localparam int PLACE_W = $clog2(TILES_PER_BLOCK);
  localparam int TIER_BURST = GROUP_CHANNELS;
  localparam int ACK_BEATS_W = 4;
  localparam int SAMPLE_LIMIT = 127;

  function automatic int tier_factor(input int tier);
    return 2 << tier;
  endfunction

  function automatic int tier_samples(input int tier);
    return TILE_SPECTRA >> (tier + 1);
  endfunction

  // Tiers 1 and 2 keep one bit of the sum's growth and tier 3 two bits
  function automatic int tier_shift(input int tier);
    return (tier == NUM_TIERS - 1) ? 2 : 1;
  endfunction

  // Byte lanes of the parts first to part of a tier line, part numbers taken modulo the factor
  function automatic logic [AXI_STRB_W-1:0] part_strobe(
      input int tier, input logic [PLACE_W-1:0] first, input logic [PLACE_W-1:0] part);
    logic [PLACE_W-1:0] mask;
    logic [PLACE_W-1:0] lane_part;

    mask = PLACE_W'(tier_factor(tier) - 1);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      lane_part = PLACE_W'(lane / tier_samples(tier));
      part_strobe[lane] = lane_part >= (first & mask) && lane_part <= (part & mask);
    end
  endfunction

endpackage

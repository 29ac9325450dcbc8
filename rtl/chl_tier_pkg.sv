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

endpackage

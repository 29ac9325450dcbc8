// Written tier tiles, from the tier unit to the sequencer

interface chl_tier_done_if;
  import chl_pkg::*;
  import chl_tier_pkg::*;

  logic [ NUM_TIERS-1:0] done;
  logic [RING_POS_W-1:0] tile_pos[NUM_TIERS];
  logic [ NUM_TIERS-1:0] fault;
  // No part of the tier tile held data, so nothing of it was written
  logic [ NUM_TIERS-1:0] empty;

  modport tier(output done, output tile_pos, output fault, output empty);
  modport seq(input done, input tile_pos, input fault, input empty);
  modport monitor(input done, input tile_pos, input fault, input empty);
endinterface

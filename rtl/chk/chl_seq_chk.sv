// Block sequencer checker

module chl_seq_chk
  import chl_pkg::*;
#(
    localparam int COUNT_W = RING_POS_W
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Tile slots
    input logic space,
    input logic claim,
    input logic tile_done,
    input logic [INDEX_W-1:0] tile_index,
    input logic tile_fault,
    input logic tile_empty,
    input logic [TILE_W:0] tile_masked,

    // Written tier tiles
    input logic [NUM_TIERS-1:0] tier_done,
    input logic [NUM_TIERS-1:0] tier_fault,
    input logic [NUM_TIERS-1:0] tier_empty,

    // Stages
    input logic s1_avail,
    input blk_desc_t s1_desc,
    input logic s1_start,
    input logic s1_done,
    input logic [FAULT_W-1:0] s1_fault,
    input logic s2_avail,
    input blk_desc_t s2_desc,
    input logic s2_start,
    input logic s2_done,

    // Swap and release
    input logic swap_req,
    input logic swap_busy,
    input logic next_bank,
    input logic clu_release,
    input logic clu_release_storm,
    input logic [INDEX_W-1:0] clu_release_index,
    input logic [TIER_W-1:0] clu_release_tier,
    input logic bxs_span_set,
    input logic [INDEX_W-1:0] bxs_span_index,
    input logic [TIER_W-1:0] bxs_span_tier,

    // Internal state
    input logic [2:0] tile_in_block,
    input logic form_block,
    input blk_desc_t new_desc,
    input logic [COUNT_W-1:0] blocks_formed,
    input logic [COUNT_W-1:0] s1_started,
    input logic [COUNT_W-1:0] s1_finished,
    input logic [COUNT_W-1:0] s2_started,
    input logic [COUNT_W-1:0] s2_finished,
    input logic [COUNT_W-1:0] slots_in_use,
    input logic [COUNT_W-1:0] tiles_in_flight,
    input logic [COUNT_W-1:0] blocks_in_pipeline,
    input logic ingest_block_start,
    input logic block_started,
    input logic pass_released,
    input logic block_released,
    input logic s2_released_last,
    input logic [2:0] enable_count,
    input logic blocks_empty,
    input logic switch_take,
    input logic [1:0] switch_valid
);

  localparam logic [COUNT_W-1:0] DESC_DEPTH = COUNT_W'(8);
  localparam logic [COUNT_W-1:0] REACH = COUNT_W'(S2_REACH_BLOCKS);

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Stage hand-off
  s1_start_when_avail :
  assert property (s1_start |-> s1_avail);
  s2_start_when_avail :
  assert property (s2_start |-> s2_avail);
  s1_avail_held :
  assert property (s1_avail && !s1_start |=> s1_avail && $stable(s1_desc));
  s2_avail_held :
  assert property (s2_avail && !s2_start |=> s2_avail && $stable(s2_desc));
  // An empty tier tile is read as zeros but is never failed, so its pass takes no fault from it
  tier_empty_report_no_fault :
  assert property ((tier_done & tier_empty & tier_fault) == '0);

  // Failed and empty tiles of the block being formed, taken here from the done pulses
  logic [TILES_PER_BLOCK-1:0] failed_tiles;
  logic [TILES_PER_BLOCK-1:0] empty_tiles;
  logic [TILES_PER_BLOCK-1:0] failed_now;
  logic [TILES_PER_BLOCK-1:0] empty_now;

  assign failed_now = failed_tiles | (TILES_PER_BLOCK'(tile_fault) << tile_in_block);
  assign empty_now  = empty_tiles | (TILES_PER_BLOCK'(tile_empty) << tile_in_block);

  always_ff @(posedge clk) begin
    if (!rst_n || (tile_done && form_block)) begin
      failed_tiles <= '0;
      empty_tiles  <= '0;
    end else if (tile_done) begin
      failed_tiles <= failed_now;
      empty_tiles  <= empty_now;
    end
  end

  // Stage 1 reads failed and empty tiles as zeros, and only a failed tile faults the block
  empty_tile_full :
  assert property (tile_done && tile_empty |->
      !tile_fault && tile_masked == (TILE_W + 1)'(TILE_SPECTRA));
  block_zero_tiles :
  assert property (form_block |-> new_desc.tile_fault == (failed_now | empty_now));
  block_fault_from_failed_tiles :
  assert property (form_block |-> new_desc.fault == (failed_now != '0));

  // Passes, counted here from the pulses themselves
  logic [COUNT_W-1:0] s1_pass_starts;
  logic [COUNT_W-1:0] s1_pass_dones;
  logic [COUNT_W-1:0] s2_pass_starts;
  logic [COUNT_W-1:0] s2_pass_dones;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_pass_starts <= '0;
      s1_pass_dones  <= '0;
      s2_pass_starts <= '0;
      s2_pass_dones  <= '0;
    end else begin
      s1_pass_starts <= s1_pass_starts + COUNT_W'(s1_start);
      s1_pass_dones  <= s1_pass_dones + COUNT_W'(s1_done);
      s2_pass_starts <= s2_pass_starts + COUNT_W'(s2_start);
      s2_pass_dones  <= s2_pass_dones + COUNT_W'(s2_done);
    end
  end

  s1_done_after_start :
  assert property (s1_done |-> s1_pass_dones != s1_pass_starts);
  s2_done_after_start :
  assert property (s2_done |-> s2_pass_dones != s2_pass_starts);

  // Stage-1 faults are taken with done only
  s1_fault_with_done :
  assert property (s1_fault != '0 |-> s1_done);

  // Ring ownership
  s1_input_complete :
  assert property (s1_start |-> s1_started != blocks_formed);
  s1_slot_free :
  assert property (s1_start && cfg.s1_blocks >= COUNT_W'(S1_MIN_RING_BLOCKS) |->
      COUNT_W'(s1_started - s2_finished) <= COUNT_W'(cfg.s1_blocks - REACH));
  s2_input_complete :
  assert property (s2_start |-> s2_pass_starts != s1_pass_dones);
  s1_slot_in_ring :
  assert property (s1_avail && s1_desc.tier == '0 && cfg.s1_blocks != '0 |->
      s1_desc.s1_block < cfg.s1_blocks);
  tier_slot_in_ring :
  assert property (s1_avail && s1_desc.tier != '0 &&
      cfg.tier_s1_blocks[s1_desc.tier-1] != '0 |->
      s1_desc.s1_block < cfg.tier_s1_blocks[s1_desc.tier-1] &&
      32'(s1_desc.s1_part) < (32'd2 << (s1_desc.tier - 1)));
  tier_tiles_in_tier_fault :
  assert property (s1_avail && s1_desc.tier != '0 |->
      (s1_desc.tile_fault >> (TILES_PER_BLOCK >> s1_desc.tier)) == '0);

  // Tier enables from block start to tile claim
  enable_queue_no_overflow :
  assert property (ingest_block_start |-> enable_count < 3'd4);
  claim_after_block_start :
  assert property (claim |-> enable_count != '0);
  claim_needs_space :
  assert property (claim |-> space);
  tm_slots_bounded :
  assert property ($past(rst_n) && $stable(cfg.tm_tiles) |-> slots_in_use <= cfg.tm_tiles);

  // Descriptor queue
  desc_no_overflow :
  assert property (COUNT_W'(blocks_formed - s2_finished) <= DESC_DEPTH);
  stages_in_order :
  assert property (COUNT_W'(s2_started - s2_finished) <= COUNT_W'(s1_finished - s2_finished) &&
      COUNT_W'(s1_finished - s2_finished) <= COUNT_W'(s1_started - s2_finished) &&
      COUNT_W'(s1_started - s2_finished) <= COUNT_W'(blocks_formed - s2_finished));

  // Tiles of a block arrive in order
  tile_in_order :
  assert property (tile_done |-> tile_index[BLOCK_W-1:TILE_W] == tile_in_block);
  tiles_no_underflow :
  assert property (tile_done |-> tiles_in_flight != '0);
  // Blocks in the pipeline, counted here from the pulses themselves
  logic [COUNT_W-1:0] blocks_model;

  always_ff @(posedge clk) begin
    if (!rst_n) blocks_model <= '0;
    else
      blocks_model <= blocks_model + COUNT_W'(ingest_block_start) -
          COUNT_W'(clu_release && s2_released_last);
  end

  release_no_underflow :
  assert property (clu_release |-> blocks_model != '0);
  blocks_lagging_count :
  assert property (blocks_in_pipeline + COUNT_W'(block_started) - COUNT_W'(block_released) ==
                   blocks_model);
  blocks_empty_exact :
  assert property (blocks_empty == (blocks_model == '0));

  // Stage-2 blocks not yet released by clustering, counted here from the pulses themselves
  logic [COUNT_W-1:0] s2_starts_model;
  logic [COUNT_W-1:0] releases_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_starts_model <= '0;
      releases_model  <= '0;
    end else begin
      s2_starts_model <= s2_starts_model + COUNT_W'(s2_start);
      releases_model  <= releases_model + COUNT_W'(clu_release);
    end
  end

  // Stage 2 starts a block only once clustering has released every block it started before
  s2_start_after_release :
  assert property (s2_start |-> releases_model == s2_starts_model);
  s2_avail_after_release :
  assert property (s2_avail |-> releases_model == s2_starts_model);

  // Nothing else holds stage 2 back
  s2_offered_once_released :
  assert property (s2_pass_starts != s1_pass_dones && releases_model == s2_starts_model &&
                   !pass_released |-> s2_avail);

  release_after_s2_start :
  assert property (clu_release |-> releases_model != s2_starts_model);

  // Storm releases reach the boxcar search one cycle later, with the pass's first index and tier
  span_set_follows_release :
  assert property ($past(rst_n) |-> bxs_span_set == $past(clu_release && clu_release_storm));
  span_index_follows_release :
  assert property (bxs_span_set |-> bxs_span_index == $past(clu_release_index));
  span_tier_follows_release :
  assert property (bxs_span_set |-> bxs_span_tier == $past(clu_release_tier));

  // Table swap
  swap_ignored_while_busy :
  assert property (swap_req && swap_busy |=> $stable(next_bank));
  swap_sets_busy :
  assert property (swap_req && !swap_busy |=> swap_busy && next_bank != $past(next_bank));
  switch_no_overflow :
  assert property (switch_take |-> !switch_valid[1]);

endmodule

bind chl_seq chl_seq_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .space(tile.space),
    .claim(tile.claim),
    .tile_done(tile.done),
    .tile_index(tile.index),
    .tile_fault(tile.fault),
    .tile_empty(tile.empty),
    .tile_masked(tile.masked),
    .tier_done(tier_done.done),
    .tier_fault(tier_done.fault),
    .tier_empty(tier_done.empty),
    .s1_avail(sb1_stage.avail),
    .s1_desc(sb1_stage.desc),
    .s1_start(sb1_stage.start),
    .s1_done(sb1_stage.done),
    .s1_fault(sb1_stage.fault),
    .s2_avail(sb2_stage.avail),
    .s2_desc(sb2_stage.desc),
    .s2_start(sb2_stage.start),
    .s2_done(sb2_stage.done),
    .swap_req(swap_req),
    .swap_busy(swap_busy),
    .next_bank(next_bank),
    .clu_release(clu_release),
    .clu_release_storm(clu_release_storm),
    .clu_release_index(clu_release_index),
    .clu_release_tier(clu_release_tier),
    .bxs_span_set(bxs_span_set),
    .bxs_span_index(bxs_span_index),
    .bxs_span_tier(bxs_span_tier),
    .tile_in_block(tile_in_block),
    .form_block(form_block),
    .new_desc(new_desc),
    .blocks_formed(blocks_formed),
    .s1_started(s1_started),
    .s1_finished(s1_finished),
    .s2_started(s2_started),
    .s2_finished(s2_finished),
    .slots_in_use(slots_in_use),
    .tiles_in_flight(tiles_in_flight),
    .blocks_in_pipeline(blocks_in_pipeline),
    .ingest_block_start(ingest_block_start),
    .block_started(block_started),
    .pass_released(pass_released),
    .block_released(block_released),
    .s2_released_last(s2_released_last),
    .enable_count(enable_count),
    .blocks_empty(blocks_empty),
    .switch_take(switch_take),
    .switch_valid(switch_valid)
);

// Sequencer tier checker

module chl_seq_tier_chk
  import chl_pkg::*;
#(
    parameter int TIER = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [RING_POS_W-1:0] tm_tiles,
    input logic claim,
    input logic claim_enable,
    input logic take_slot,
    input logic release_slots,
    input logic [RING_POS_W-1:0] slots_in_use,
    input logic [RING_POS_W-1:0] tile_pos,
    input logic report_done,
    input logic space
);

  localparam logic [RING_POS_W-1:0] TIER_TILES = RING_POS_W'(TILES_PER_BLOCK >> (TIER + 1));

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it; properties that look back skip the edge after
  // reset too, because $past there still holds the state from before the reset
  default disable iff (!$sampled(
      rst_n
  ));

  // Tier tiles claimed and reported, counted here from the pulses themselves
  logic [RING_POS_W-1:0] tiles_claimed;
  logic [RING_POS_W-1:0] tiles_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_claimed  <= '0;
      tiles_reported <= '0;
    end else begin
      tiles_claimed  <= tiles_claimed + RING_POS_W'(take_slot);
      tiles_reported <= tiles_reported + RING_POS_W'(report_done);
    end
  end

  // A claim needs a free tier slot
  claim_needs_tier_slot :
  assert property (take_slot |-> space && slots_in_use < tm_tiles);
  tier_slots_bounded :
  assert property ($past(rst_n) && $stable(tm_tiles) |-> slots_in_use <= tm_tiles);
  release_no_underflow :
  assert property (release_slots |-> slots_in_use >= TIER_TILES);
  tier_slot_in_ring :
  assert property ($stable(tm_tiles) && tm_tiles != '0 |-> tile_pos < tm_tiles);
  claim_for_enabled_tier :
  assert property (take_slot |-> claim && claim_enable);

  // Reports come only for claimed tier tiles
  report_for_claimed_block :
  assert property (report_done |-> tiles_reported != tiles_claimed);

endmodule

bind chl_seq_tier chl_seq_tier_chk #(
    .TIER(TIER)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tm_tiles(tm_tiles),
    .claim(claim),
    .claim_enable(claim_enable),
    .take_slot(take_slot),
    .release_slots(release_slots),
    .slots_in_use(slots_in_use),
    .tile_pos(tile_pos),
    .report_done(report_done),
    .space(space)
);

// Corner turn cover points

module chl_ctt_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic claim,
    input logic claim_empty,
    input logic claim_skip,
    input logic tier_valid,
    input logic tier_ready,
    input logic tier_empty,
    input logic [NUM_TIERS-1:0] tier_enable
);

  logic claim_empty_beat;
  logic empty_fire;

  assign claim_empty_beat = claim && claim_empty && !claim_skip;
  assign empty_fire = tier_valid && tier_ready && tier_empty;

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it
  default disable iff (!$sampled(
      rst_n
  ));

  // Empty beats taken at once, held by the tier unit, for tiers held from the block's first tile,
  // and back to back
  empty_beat_at_once :
  cover property (claim_empty_beat ##1 empty_fire);
  empty_beat_waits :
  cover property (tier_valid && tier_empty && !tier_ready);
  empty_beat_held_tiers :
  cover property (empty_fire && tier_enable == '0);
  empty_beats_back_to_back :
  cover property (empty_fire ##1 claim_empty_beat);

endmodule

bind chl_ctt chl_ctt_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .claim(claim),
    .claim_empty(claim_empty),
    .claim_skip(claim_skip),
    .tier_valid(tier_beat.valid),
    .tier_ready(tier_beat.ready),
    .tier_empty(tier_beat.empty),
    .tier_enable(tier_beat.enable)
);

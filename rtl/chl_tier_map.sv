// Tier tile write map

module chl_tier_map
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int TIER = 0
) (
    input logic [PLACE_W-1:0] place,
    input logic [CHAN_W-1:0] channel,
    input logic [RING_POS_W-1:0] tile_pos,
    output logic [PLACE_W-1:0] part,
    output logic [OFFSET_W-1:0] offset,
    output logic [AXI_STRB_W-1:0] strobe
);

  localparam int SAMPLES = tier_samples(TIER);
  localparam logic [PLACE_W-1:0] PART_MASK = PLACE_W'(tier_factor(TIER) - 1);
  localparam logic [AXI_STRB_W-1:0] PART_BYTES = AXI_STRB_W'((1 << SAMPLES) - 1);
  localparam int STROBE_SHIFT_W = $clog2(AXI_STRB_W);

  // Base tile t writes part t mod D of tier tile t / D
  assign part   = place & PART_MASK;
  assign offset = OFFSET_W'(tile_pos) * OFFSET_W'(NUM_CHANNELS) + OFFSET_W'(channel);
  assign strobe = PART_BYTES << (STROBE_SHIFT_W'(part) * STROBE_SHIFT_W'(SAMPLES));

endmodule

// Tier tile write map properties

module tier_map_props
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int TIER = 0,
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int LANE_W = $clog2(BEAT_BYTES),
    localparam int FACTOR_W = TIER + 1
) (
    input logic clk,
    input logic [RING_POS_W-1:0] tile_pos,
    input logic [PLACE_W-1:0] place_a,
    input logic [PLACE_W-1:0] place_b,
    input logic [CHAN_W-1:0] channel_a,
    input logic [CHAN_W-1:0] channel_b,
    input logic [LANE_W-1:0] lane_a,
    input logic [LANE_W-1:0] lane_b,
    input logic [CHAN_W-1:0] line,
    input logic [LANE_W-1:0] lane,
    input logic [PLACE_W-1:0] tier_tile_place
);

  localparam int SAMPLES = tier_samples(TIER);
  localparam int TILE_W = RING_POS_W + CHAN_W + LANE_W + 2;

  logic [PLACE_W-1:0] part_a;
  logic [PLACE_W-1:0] part_b;
  logic [PLACE_W-1:0] part_found;
  logic [OFFSET_W-1:0] offset_a;
  logic [OFFSET_W-1:0] offset_b;
  logic [OFFSET_W-1:0] offset_found;
  logic [AXI_STRB_W-1:0] strobe_a;
  logic [AXI_STRB_W-1:0] strobe_b;
  logic [AXI_STRB_W-1:0] strobe_found;
  logic [PLACE_W-1:0] place_found;
  logic [TILE_W-1:0] tile_start;
  logic [TILE_W-1:0] byte_a;
  logic [TILE_W-1:0] byte_b;

  // Two bytes written by base tiles of one tier tile
  chl_tier_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TIER(TIER)
  ) u_map_a (
      .place(place_a),
      .channel(channel_a),
      .tile_pos(tile_pos),
      .part(part_a),
      .offset(offset_a),
      .strobe(strobe_a)
  );

  chl_tier_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TIER(TIER)
  ) u_map_b (
      .place(place_b),
      .channel(channel_b),
      .tile_pos(tile_pos),
      .part(part_b),
      .offset(offset_b),
      .strobe(strobe_b)
  );

  // The base tile and channel that should write a given byte of the tier tile
  assign place_found = ((tier_tile_place >> FACTOR_W) << FACTOR_W) |
      PLACE_W'(lane >> (LANE_W - FACTOR_W));

  chl_tier_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TIER(TIER)
  ) u_map_found (
      .place(place_found),
      .channel(line),
      .tile_pos(tile_pos),
      .part(part_found),
      .offset(offset_found),
      .strobe(strobe_found)
  );

  assign tile_start = TILE_W'(tile_pos) * TILE_W'(NUM_CHANNELS) * TILE_W'(BEAT_BYTES);
  assign byte_a = TILE_W'(offset_a) * TILE_W'(BEAT_BYTES) + TILE_W'(lane_a);
  assign byte_b = TILE_W'(offset_b) * TILE_W'(BEAT_BYTES) + TILE_W'(lane_b);

  always_comb begin
    channels_in_range :
    assume ((CHAN_W + 1)'(channel_a) < (CHAN_W + 1)'(NUM_CHANNELS) &&
            (CHAN_W + 1)'(channel_b) < (CHAN_W + 1)'(NUM_CHANNELS) &&
            (CHAN_W + 1)'(line) < (CHAN_W + 1)'(NUM_CHANNELS));
    same_tier_tile : assume ((place_a >> FACTOR_W) == (place_b >> FACTOR_W));
    offsets_fit : assume (32'(tile_pos) * NUM_CHANNELS + NUM_CHANNELS <= 32'(1) << OFFSET_W);

    // Each partial beat writes its own 32 / D bytes
    part_of_place : assert (part_a == (place_a & PLACE_W'(tier_factor(TIER) - 1)));
    strobe_width : assert ($countones(strobe_a) == SAMPLES);

    // No byte outside the tier tile
    if (strobe_a[lane_a]) begin
      inside_tile :
      assert (byte_a >= tile_start && byte_a - tile_start < TILE_W'(NUM_CHANNELS * BEAT_BYTES));
    end

    // No byte of the tier tile twice
    if (strobe_a[lane_a] && strobe_b[lane_b] &&
        (place_a != place_b || channel_a != channel_b || lane_a != lane_b)) begin
      written_once : assert (byte_a != byte_b);
    end

    // Every byte of the tier tile by one of its base tiles
    every_byte_written :
    assert (offset_found == OFFSET_W'(tile_pos) * OFFSET_W'(NUM_CHANNELS) + OFFSET_W'(line) &&
            strobe_found[lane]);
  end

endmodule

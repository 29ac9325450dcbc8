// Tier write byte map proof harness

module chl_mem_tier_map_formal
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int TIER = 0,
    localparam int LANE_W = $clog2(BEAT_BYTES),
    localparam int LINE_W = $clog2(TIER_BURST)
) (
    input logic clk,
    input logic [AXI_ADDR_W-1:0] ring_base,
    input logic [RING_POS_W-1:0] ring_tiles,
    input logic [RING_POS_W-1:0] slot,
    input logic [TILES_PER_BLOCK-1:0] run_ends,
    input logic [PLACE_W-1:0] part_a,
    input logic [PLACE_W-1:0] part_b,
    input logic [CHAN_W-1:0] group_a,
    input logic [CHAN_W-1:0] group_b,
    input logic [LINE_W-1:0] line_a,
    input logic [LINE_W-1:0] line_b,
    input logic [LANE_W-1:0] lane_a,
    input logic [LANE_W-1:0] lane_b,
    input logic [AXI_ADDR_W-1:0] watched
);

  localparam int PARTS = tier_factor(TIER);
  localparam int GROUPS = NUM_CHANNELS / TIER_BURST;
  localparam int PART_BYTES = BEAT_BYTES / PARTS;
  localparam int TILE_BYTES = NUM_CHANNELS * BEAT_BYTES;

  mem_req_t req_a;
  mem_req_t req_b;
  mem_req_t req_found;
  logic [AXI_STRB_W-1:0] strobe_a;
  logic [AXI_STRB_W-1:0] strobe_b;
  logic [AXI_STRB_W-1:0] strobe_found;
  logic [OFFSET_W-1:0] offset_a;
  logic [OFFSET_W-1:0] offset_b;
  logic [OFFSET_W-1:0] offset_found;
  logic [AXI_ADDR_W-1:0] tile_start;
  logic [AXI_ADDR_W-1:0] byte_a;
  logic [AXI_ADDR_W-1:0] byte_b;
  logic [AXI_ADDR_W-1:0] byte_found;
  logic [AXI_ADDR_W-1:0] watched_pos;
  logic [PLACE_W-1:0] first_a;
  logic [PLACE_W-1:0] first_b;
  logic [PLACE_W-1:0] first_found;
  logic [PLACE_W-1:0] part_found;
  logic [PLACE_W-1:0] lane_part;
  logic [CHAN_W-1:0] group_found;
  logic [LINE_W-1:0] line_found;
  logic [LANE_W-1:0] lane_found;
  logic valid_a;
  logic valid_b;
  logic written_a;
  logic written_b;
  logic in_tile;

  // The writes of a tier tile are runs of parts that end at the parts set in run_ends, the
  // last part among them, and each run starts after the one before
  function automatic logic [PLACE_W-1:0] run_first(input logic [TILES_PER_BLOCK-1:0] ends,
                                                   input logic [PLACE_W-1:0] part);
    run_first = '0;
    for (int below = 0; below < PARTS; below++) begin
      if (below < int'(part) && ends[below]) run_first = PLACE_W'(below + 1);
    end
  endfunction

  function automatic logic [PLACE_W-1:0] run_end(input logic [TILES_PER_BLOCK-1:0] ends,
                                                 input logic [PLACE_W-1:0] part);
    run_end = PLACE_W'(PARTS - 1);
    for (int above = PARTS - 1; above >= 0; above--) begin
      if (above >= int'(part) && ends[above]) run_end = PLACE_W'(above);
    end
  endfunction

  assign first_a = run_first(run_ends, part_a);
  assign first_b = run_first(run_ends, part_b);
  assign first_found = run_first(run_ends, part_found);

  // Requests of two runs and groups of the tile in slot p, and the request that should
  // write the watched byte
  assign offset_a = OFFSET_W'(slot) * OFFSET_W'(NUM_CHANNELS) + OFFSET_W'(group_a) * OFFSET_W'(TIER_BURST);
  assign offset_b = OFFSET_W'(slot) * OFFSET_W'(NUM_CHANNELS) + OFFSET_W'(group_b) * OFFSET_W'(TIER_BURST);
  assign offset_found = OFFSET_W'(slot) * OFFSET_W'(NUM_CHANNELS) +
      OFFSET_W'(group_found) * OFFSET_W'(TIER_BURST);

  chl_mem_tier #(
      .TIER(TIER)
  ) u_a (
      .offset(offset_a),
      .first(first_a),
      .part(part_a),
      .tag('0),
      .req(req_a),
      .strobe(strobe_a)
  );

  chl_mem_tier #(
      .TIER(TIER)
  ) u_b (
      .offset(offset_b),
      .first(first_b),
      .part(part_b),
      .tag('0),
      .req(req_b),
      .strobe(strobe_b)
  );

  chl_mem_tier #(
      .TIER(TIER)
  ) u_found (
      .offset(offset_found),
      .first(first_found),
      .part(part_found),
      .tag('0),
      .req(req_found),
      .strobe(strobe_found)
  );

  // A run's beat k lies at the ring base plus 32 (offset + k), which the run splitter proof
  // shows for the tier rings
  assign tile_start = ring_base + AXI_ADDR_W'(slot) * AXI_ADDR_W'(TILE_BYTES);
  assign byte_a = ring_base + ((AXI_ADDR_W'(req_a.offset) + AXI_ADDR_W'(line_a)) << LANE_W) +
      AXI_ADDR_W'(lane_a);
  assign byte_b = ring_base + ((AXI_ADDR_W'(req_b.offset) + AXI_ADDR_W'(line_b)) << LANE_W) +
      AXI_ADDR_W'(lane_b);
  assign byte_found = ring_base +
      ((AXI_ADDR_W'(req_found.offset) + AXI_ADDR_W'(line_found)) << LANE_W) +
      AXI_ADDR_W'(lane_found);

  assign valid_a = int'(part_a) < PARTS && run_ends[part_a] && int'(group_a) < GROUPS;
  assign valid_b = int'(part_b) < PARTS && run_ends[part_b] && int'(group_b) < GROUPS;
  assign written_a = valid_a && strobe_a[lane_a];
  assign written_b = valid_b && strobe_b[lane_b];

  // Decompose the watched byte by the specification: channel c, byte s of part s / (32 / D),
  // written by the run that holds that part
  assign in_tile = watched >= tile_start && watched - tile_start < AXI_ADDR_W'(TILE_BYTES);
  assign watched_pos = watched - tile_start;
  assign lane_found = watched_pos[LANE_W-1:0];
  assign line_found = watched_pos[LANE_W+:LINE_W];
  assign group_found = CHAN_W'(watched_pos >> (LANE_W + LINE_W));
  assign lane_part = PLACE_W'(int'(lane_found) / PART_BYTES);
  assign part_found = run_end(run_ends, lane_part);

  // Aligned rings of legal size inside the address space, a slot inside the ring, and the last
  // part of the tile ending a run
  always_comb begin
    assume (run_ends[PARTS-1]);
    assume (ring_base[11:0] == '0);
    assume (ring_tiles != '0 && longint'(ring_tiles) * NUM_CHANNELS < (longint'(1) << 24));
    assume (slot < ring_tiles);
    assume ((AXI_ADDR_W + 1)'(ring_base) + (AXI_ADDR_W + 1)'(ring_tiles) * (AXI_ADDR_W + 1)'(TILE_BYTES)
            <= (AXI_ADDR_W + 1)'(1) << AXI_ADDR_W);
  end

  always_comb begin
    // Each request is one 8-line burst at an aligned offset of the tier's ring
    if (valid_a) begin
      assert (req_a.ring == RING_TM && req_a.tier == TIER_W'(TIER + 1));
      assert (req_a.beats == RUN_W'(TIER_BURST) && req_a.offset[LINE_W-1:0] == '0);
      assert (req_a.offset == offset_a);
      assert (first_a <= part_a);
      assert ($countones(strobe_a) == (int'(part_a) - int'(first_a) + 1) * PART_BYTES);
    end

    // No byte outside the tile, and no byte written by two requests or lines
    if (written_a) assert (byte_a >= tile_start && byte_a - tile_start < AXI_ADDR_W'(TILE_BYTES));
    if (written_a && written_b && byte_a == byte_b) begin
      assert (part_a == part_b && group_a == group_b && line_a == line_b && lane_a == lane_b);
    end

    // Every byte of the tile written by the request of its run and group
    if (in_tile) assert (strobe_found[lane_found] && byte_found == watched);
  end

endmodule

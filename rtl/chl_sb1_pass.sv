// Stage-1 pass setup

module chl_sb1_pass
  import chl_pkg::*;
#(
    parameter int NUM_COARSE = 64,
    localparam int TILES = S1_TILE_SAMPLES / TILE_SPECTRA,
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int CHUNK_W = $clog2(BLOCK_SPECTRA / S1_LANES),
    localparam int BEAT_IDX_W = $clog2(S1_LANES * S1_SUM_W / AXI_DATA_W),
    localparam int SERIES_W = $clog2(BLOCK_SPECTRA * S1_SUM_W / AXI_DATA_W) + 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the time-major ring sizes are used here.
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pass steps of the stage
    input logic capture,
    input blk_desc_t next_desc,
    input logic gap_step,
    input logic mask_step,

    // Descriptor and geometry of the pass
    output blk_desc_t desc,
    output logic [RING_POS_W-1:0] ring_tiles,
    output logic [COARSE_IDX_W-1:0] last_coarse,
    output logic [CHUNK_W-1:0] last_chunk,
    output logic [BEAT_IDX_W-1:0] last_push_beat,
    output logic [SERIES_W-1:0] series_beats,
    output logic [OFFSET_W-1:0] series_offset,

    // Tiles of the window
    output logic [RING_POS_W-1:0] first_pos,
    output logic [TILES-1:0] zero_tiles,
    output logic [RECENT_W-1:0] pass_number
);

  localparam int HISTORY_TILES = S1_HISTORY_BLOCKS * TILES_PER_BLOCK;
  localparam int HISTORY_SPAN = S1_HISTORY_BLOCKS * BLOCK_SPECTRA;
  localparam int POS_W = $clog2(S1_TILE_SAMPLES);
  localparam int GAP_W = POS_W + 2;
  localparam int SERIES_BEATS = BLOCK_SPECTRA * S1_SUM_W / AXI_DATA_W;
  localparam int SUMS_PER_BEAT = AXI_DATA_W / S1_SUM_W;

  logic [INDEX_W-1:0] pass_index;
  logic signed [INDEX_W:0] history_distance_q;
  logic signed [GAP_W-1:0] history_gap;
  logic [NUM_PASSES-1:0][RING_POS_W-1:0] pass_ring_tiles;
  logic [HISTORY_TILES-1:0] past_fault[NUM_PASSES];
  logic [TILES-1:0] window_tiles;
  logic [TILES_PER_BLOCK-1:0] block_failed;
  logic [TILES-1:0] pass_failed;
  logic [RECENT_W-1:0] block_number;
  logic [RECENT_W-1:0] pass_count[NUM_PASSES];

  // Take the descriptor
  always_ff @(posedge clk) begin
    if (capture) begin
      desc <= next_desc;
      pass_index <= next_desc.index >> next_desc.tier;
    end
  end

  // Take the pass shape
  always_ff @(posedge clk) begin
    int tier;
    int outputs;
    if (!rst_n) begin
      last_coarse <= '0;
      last_chunk <= '0;
      last_push_beat <= '0;
      series_beats <= '0;
      window_tiles <= '0;
    end else if (capture) begin
      tier = int'(next_desc.tier);
      outputs = BLOCK_SPECTRA >> tier;
      last_coarse <= COARSE_IDX_W'((tier == 0 ? NUM_COARSE : NUM_COARSE / 2) - 1);
      last_chunk <= CHUNK_W'((outputs + S1_LANES - 1) / S1_LANES - 1);
      last_push_beat <= BEAT_IDX_W'((outputs < S1_LANES ? outputs : S1_LANES) / SUMS_PER_BEAT - 1);
      series_beats <= SERIES_W'(SERIES_BEATS >> tier);
      window_tiles <= TILES'((1 << (HISTORY_TILES + (TILES_PER_BLOCK >> tier))) - 1);
    end
  end

  assign pass_ring_tiles = {cfg.tier_tm_tiles, cfg.tm_tiles};
  assign ring_tiles = pass_ring_tiles[desc.tier];

  // Measure the history gap and place the first tile
  always_ff @(posedge clk) begin
    logic signed [RING_POS_W+1:0] pos;
    if (gap_step) begin
      history_distance_q <= history_distance(pass_index, desc.history_start);
      pos = $signed({2'b0, desc.tm_tile}) - (RING_POS_W + 2)'(HISTORY_TILES);
      if (pos < 0) pos = pos + $signed({2'b0, ring_tiles});
      first_pos <= RING_POS_W'(pos);
    end
  end

  // Clamp the gap to the reach of the tile buffer. The clamp is left to the mask step, because
  // the 64-bit distance and the clamp together do not fit in one cycle.
  always_comb begin
    if (history_distance_q > (INDEX_W + 1)'(HISTORY_SPAN)) history_gap = GAP_W'(HISTORY_SPAN);
    else if (history_distance_q < -(INDEX_W + 1)'(BLOCK_SPECTRA))
      history_gap = -GAP_W'(BLOCK_SPECTRA);
    else history_gap = GAP_W'(history_distance_q);
  end

  // Place the pass in its stream slot. A tier pass fills part s1_part of the slot.
  always_ff @(posedge clk) begin
    if (gap_step) begin
      series_offset <= OFFSET_W'(desc.s1_block * SERIES_BEATS) +
          (desc.tier == '0 ? '0 : OFFSET_W'(desc.s1_part * series_beats));
    end
  end

  // Select the tile faults of the pass
  assign block_failed = desc.tile_fault & window_tiles[TILES-1:HISTORY_TILES];
  assign pass_failed  = {block_failed, past_fault[desc.tier]};

  // Mark the tiles before the history start, past the window and whose write failed
  always_ff @(posedge clk) begin
    if (mask_step) begin
      for (int t = 0; t < TILES; t++) begin
        zero_tiles[t] <= pass_failed[t] || !window_tiles[t] ||
            history_gap < $signed(GAP_W'(HISTORY_SPAN - t * TILE_SPECTRA));
      end
    end
  end

  // Number the blocks by their base passes
  always_ff @(posedge clk) begin
    if (!rst_n) block_number <= '0;
    else if (mask_step && desc.tier == '0) block_number <= block_number + 1'b1;
  end

  // Number each tier's slot uses by the passes that start a slot
  assign pass_count[0] = block_number;

  for (genvar tier = 1; tier < NUM_PASSES; tier++) begin : g_slot_use
    logic slot_start;

    assign slot_start = mask_step && desc.tier == TIER_W'(tier) && desc.s1_part == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) pass_count[tier] <= '0;
      else if (slot_start) pass_count[tier] <= pass_count[tier] + 1'b1;
    end
  end

  // Stage 2 files a base run under its block and a tier run under its slot use
  assign pass_number = pass_count[desc.tier];

  // Keep the faults of the 16 tiles before the block in each tier's ring
  for (genvar tier = 0; tier < NUM_PASSES; tier++) begin : g_past_fault
    localparam int PASS_TILES = TILES_PER_BLOCK >> tier;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        past_fault[tier] <= '0;
      end else if (mask_step && desc.tier == TIER_W'(tier)) begin
        past_fault[tier] <= {
          desc.tile_fault[PASS_TILES-1:0], past_fault[tier][HISTORY_TILES-1:PASS_TILES]
        };
      end
    end
  end

endmodule

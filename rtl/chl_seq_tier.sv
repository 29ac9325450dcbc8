// Sequencer state of one tier

module chl_seq_tier
  import chl_pkg::*;
#(
    // Tier index, 0 for tier 1
    parameter int TIER = 0,
    parameter int DESC_DEPTH = 8,
    localparam int DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int TILE_IN_BLOCK_W = $clog2(TILES_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,
    input logic [RING_POS_W-1:0] tm_tiles,
    input logic [RING_POS_W-1:0] s1_blocks,

    // Tile claims by the corner turn
    input logic claim,
    input logic [TILE_IN_BLOCK_W-1:0] claim_tile,
    input logic [DESC_PTR_W-1:0] claim_slot,
    input logic claim_enable,
    output logic space,
    output logic [RING_POS_W-1:0] tile_pos,

    // Written tier tiles
    input logic report_done,
    input logic report_fault,
    input logic report_empty,

    // Block forming
    input logic form,
    input logic [DESC_PTR_W-1:0] form_slot,
    input logic form_enable,
    input logic form_restart,
    input logic form_switch_history,
    input logic form_switch_flush,

    // Stage-1 results of the tier's passes
    input logic read_fault_set,
    input logic [DESC_PTR_W-1:0] read_fault_slot,

    // Stage 1 finished every pass of a block
    input logic block_finish,
    input logic block_finish_enable,

    // Pass fields for the stage-1 and stage-2 slots, and the starts of the tier's passes
    input logic [DESC_PTR_W-1:0] s1_slot,
    input logic [DESC_PTR_W-1:0] s2_slot,
    input logic [INDEX_W-1:0] s1_index,
    input logic [INDEX_W-1:0] s2_index,
    input logic s1_pass_start,
    input logic s2_pass_start,
    output logic s1_complete,
    output blk_desc_t s1_fields,
    output blk_desc_t s2_fields
);

  localparam int FACTOR = 2 << TIER;
  localparam int TIER_TILES = TILES_PER_BLOCK / FACTOR;
  localparam int HOLD_BLOCKS = 2 * FACTOR;
  localparam int SHIFT = TIER + 1;
  localparam logic [TIER_W-1:0] TIER_NUMBER = TIER_W'(TIER + 1);
  localparam logic [TIER_PART_W-1:0] LAST_PART = TIER_PART_W'(FACTOR - 1);
  localparam logic [TILE_IN_BLOCK_W-1:0] LAST_TILE = TILE_IN_BLOCK_W'(TIER_TILES - 1);
  localparam logic [TIER:0] PART_LAST_TILE = '1;
  localparam logic [RING_POS_W-1:0] RELEASE_TILES = RING_POS_W'(TIER_TILES);

  // Tier tile slots
  logic first_part;
  logic last_part;
  logic take_slot;
  logic release_slots;
  logic [RING_POS_W-1:0] slots_in_use;
  logic [HOLD_BLOCKS-1:0] finished_enable;
  logic tile_pos_wrap;

  // Reports of written tier tiles, in the order of the blocks that enable the tier
  logic [DESC_PTR_W-1:0] report_queue[DESC_DEPTH];
  logic [DESC_PTR_W-1:0] report_head;
  logic [DESC_PTR_W-1:0] report_tail;
  logic [TILE_IN_BLOCK_W-1:0] report_tile;
  logic [DESC_PTR_W-1:0] report_slot;

  // Stage-1 write position and stream starts
  logic [RING_POS_W-1:0] s1_block;
  logic [TIER_PART_W-1:0] s1_part;
  logic s1_block_wrap;
  logic previous_enable;
  logic stream_start;

  // History start of the tier's last pass at each stage
  logic [INDEX_W-1:0] s1_history;
  logic [INDEX_W-1:0] s2_history;
  logic [INDEX_W-1:0] s1_pass_history;
  logic [INDEX_W-1:0] s2_pass_history;

  // Per-block fields
  logic [DESC_DEPTH-1:0] complete;
  logic [DESC_DEPTH-1:0] read_fault;
  logic [TILES_PER_BLOCK-1:0] tile_fault[DESC_DEPTH];
  logic [TILES_PER_BLOCK-1:0] tile_zero[DESC_DEPTH];
  logic [RING_POS_W-1:0] block_tm_tile[DESC_DEPTH];
  logic [RING_POS_W-1:0] block_s1_block[DESC_DEPTH];
  logic [TIER_PART_W-1:0] block_s1_part[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] block_stream_start;
  logic [DESC_DEPTH-1:0] block_flush;

  // Take a slot at the first part of a tier tile and move on after its last part
  assign first_part = claim_tile[TIER:0] == '0;
  assign last_part = claim_tile[TIER:0] == PART_LAST_TILE;
  assign take_slot = claim && claim_enable && first_part;
  assign space = !(claim_enable && first_part) || (slots_in_use < tm_tiles);
  assign tile_pos_wrap = (RING_POS_W + 1)'(tile_pos) + 1'b1 >= (RING_POS_W + 1)'(tm_tiles);

  always_ff @(posedge clk) begin
    if (!rst_n) tile_pos <= '0;
    else if (claim && claim_enable && last_part) tile_pos <= tile_pos_wrap ? '0 : tile_pos + 1'b1;
  end

  // Release the tier tiles of block N - 2D when stage 1 finishes block N
  assign release_slots = block_finish && finished_enable[HOLD_BLOCKS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_enable <= '0;
      slots_in_use <= '0;
    end else begin
      if (block_finish) finished_enable <= {finished_enable[HOLD_BLOCKS-2:0], block_finish_enable};
      slots_in_use <= slots_in_use + RING_POS_W'(take_slot) - (release_slots ? RELEASE_TILES : '0);
    end
  end

  // Queue the blocks whose tier tiles the tier unit will report
  assign report_slot = report_queue[report_head];

  always_ff @(posedge clk) begin
    if (claim && claim_enable && claim_tile == '0) report_queue[report_tail] <= claim_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_head <= '0;
      report_tail <= '0;
      report_tile <= '0;
    end else begin
      if (claim && claim_enable && claim_tile == '0) report_tail <= report_tail + 1'b1;
      if (report_done) begin
        if (report_tile == LAST_TILE) begin
          report_tile <= '0;
          report_head <= report_head + 1'b1;
        end else begin
          report_tile <= report_tile + 1'b1;
        end
      end
    end
  end

  // Note each report in its block, and clear the block's fields at its first claim
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete   <= '0;
      read_fault <= '0;
    end else begin
      if (claim && claim_tile == '0) begin
        complete[claim_slot]   <= 1'b0;
        read_fault[claim_slot] <= 1'b0;
      end
      if (report_done && report_tile == LAST_TILE) complete[report_slot] <= 1'b1;
      if (read_fault_set) read_fault[read_fault_slot] <= 1'b1;
    end
  end

  // Zero failed and empty tier tiles at stage 1, and fault the pass for failed ones only
  always_ff @(posedge clk) begin
    if (claim && claim_tile == '0) begin
      tile_fault[claim_slot] <= '0;
      tile_zero[claim_slot] <= '0;
      block_tm_tile[claim_slot] <= tile_pos;
    end
    if (report_done) begin
      tile_fault[report_slot][report_tile] <= report_fault;
      tile_zero[report_slot][report_tile]  <= report_fault || report_empty;
    end
  end

  // Start the tier's stream at a restart, after a block without the tier, or at a switch block
  // after K1 or the tier's DMC entries were written
  assign stream_start  = form_restart || !previous_enable || form_switch_history;
  assign s1_block_wrap = (RING_POS_W + 1)'(s1_block) + 1'b1 >= (RING_POS_W + 1)'(s1_blocks);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_enable <= 1'b0;
      s1_block <= '0;
      s1_part <= '0;
    end else if (form) begin
      previous_enable <= form_enable;
      if (form_enable) begin
        if (s1_part == LAST_PART) begin
          s1_part  <= '0;
          s1_block <= s1_block_wrap ? '0 : s1_block + 1'b1;
        end else begin
          s1_part <= s1_part + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (form) begin
      block_s1_block[form_slot] <= s1_block;
      block_s1_part[form_slot] <= s1_part;
      block_stream_start[form_slot] <= stream_start;
      block_flush[form_slot] <= form_switch_flush;
    end
  end

  // A pass that starts the tier's stream has the history start I / D, and every later pass
  // keeps that of the pass before it. Each stage follows the passes in order, so it keeps the
  // history start of its last pass of the tier rather than one per block.
  assign s1_pass_history = block_stream_start[s1_slot] ? s1_index >> SHIFT : s1_history;
  assign s2_pass_history = block_stream_start[s2_slot] ? s2_index >> SHIFT : s2_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_history <= '0;
      s2_history <= '0;
    end else begin
      if (s1_pass_start) s1_history <= s1_pass_history;
      if (s2_pass_start) s2_history <= s2_pass_history;
    end
  end

  // Tier fields of the passes offered to the stages
  assign s1_complete = complete[s1_slot];

  always_comb begin
    s1_fields = '0;
    s1_fields.tier = TIER_NUMBER;
    s1_fields.s1_part = block_s1_part[s1_slot];
    s1_fields.history_start = s1_pass_history;
    s1_fields.fault = tile_fault[s1_slot] != '0 || read_fault[s1_slot];
    s1_fields.tile_fault = tile_zero[s1_slot];
    s1_fields.flush = block_flush[s1_slot];
    s1_fields.tm_tile = block_tm_tile[s1_slot];
    s1_fields.s1_block = block_s1_block[s1_slot];
  end

  always_comb begin
    s2_fields = '0;
    s2_fields.tier = TIER_NUMBER;
    s2_fields.s1_part = block_s1_part[s2_slot];
    s2_fields.history_start = s2_pass_history;
    s2_fields.fault = tile_fault[s2_slot] != '0 || read_fault[s2_slot];
    s2_fields.tile_fault = tile_zero[s2_slot];
    s2_fields.flush = block_flush[s2_slot];
    s2_fields.tm_tile = block_tm_tile[s2_slot];
    s2_fields.s1_block = block_s1_block[s2_slot];
  end

endmodule

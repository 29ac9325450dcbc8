// Block sequencer

// The size parameters are kept for a uniform instance in the top level
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
// verilog_format: on

module chl_seq
  import chl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Sizes do not change the sequencing
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE   = 64
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring sizes are used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_tile_if.seq tile,
    chl_tier_done_if.seq tier_done,
    chl_stage_if.seq sb1_stage,
    chl_stage_if.seq sb2_stage,
    input logic [NUM_TIERS-1:0] tier_enable,
    output logic [NUM_TIERS-1:0] tier_active,
    output logic [NUM_TIERS-1:0] claim_tier_enable,
    output logic [RING_POS_W-1:0] claim_tier_pos[NUM_TIERS],
    input logic ingest_block_start,
    input logic [INDEX_W-1:0] ingest_block_index,
    output logic next_bank,
    input logic swap_req,
    input logic swap_history,
    input logic swap_flush,
    input logic [NUM_TIERS-1:0] swap_tier_history,
    input logic [NUM_TIERS-1:0] swap_tier_flush,
    output logic swap_busy,
    input logic bxs_block_start,
    input logic bxs_bank,
    input logic clu_release,
    input logic clu_release_storm,
    input logic [INDEX_W-1:0] clu_release_index,
    input logic [TIER_W-1:0] clu_release_tier,
    output logic bxs_span_set,
    output logic [INDEX_W-1:0] bxs_span_index,
    output logic [TIER_W-1:0] bxs_span_tier,
    output logic idle
);


  // Tile claims stop once eight blocks hold descriptors, so the queue never wraps onto a live entry
  localparam int DESC_DEPTH = 8;
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam int COUNT_W = RING_POS_W;
  localparam int TILE_IN_BLOCK_W = $clog2(TILES_PER_BLOCK);
  // Blocks that ingest has started and the corner turn has not claimed in full
  localparam int ENABLE_DEPTH = 4;
  localparam int ENABLE_PTR_W = $clog2(ENABLE_DEPTH);
  // A second swap can be taken before the first switch block has formed
  localparam int SWITCH_DEPTH = 2;
  localparam logic [TILE_IN_BLOCK_W-1:0] LAST_TILE = TILE_IN_BLOCK_W'(TILES_PER_BLOCK - 1);
  localparam logic [COUNT_W-1:0] BLOCK_TILES = COUNT_W'(TILES_PER_BLOCK);
  localparam logic [COUNT_W-1:0] OWNED_TILES_MAX = COUNT_W'(DESC_DEPTH * TILES_PER_BLOCK);
  localparam logic [COUNT_W-1:0] REACH = COUNT_W'(S2_REACH_BLOCKS);
  localparam logic [FAULT_W-1:0] MEMORY_FAULTS = ~(FAULT_W'(1) << FAULT_TABLE);
  localparam logic [TIER_W-1:0] BASE_PASS = '0;

  // Pass that follows the given one in a block with these tiers, the base pass of the next block
  // when it was the last
  function automatic logic [TIER_W-1:0] next_pass(input logic [NUM_TIERS-1:0] enable,
                                                  input logic [TIER_W-1:0] tier);
    logic [TIER_W-1:0] next;
    next = BASE_PASS;
    for (int candidate = NUM_TIERS; candidate >= 1; candidate--) begin
      if (enable[candidate-1] && TIER_W'(candidate) > tier) next = TIER_W'(candidate);
    end
    return next;
  endfunction

  // Descriptor of the pass at a stage pointer. A tier pass takes its own fields with the stream
  // fields of its block, and keeps the tile faults of the block but not the read faults of the
  // base pass.
  function automatic blk_desc_t pass_desc(input blk_desc_t entry, input logic read_fault,
                                          input blk_desc_t [NUM_TIERS-1:0] fields,
                                          input logic [TIER_W-1:0] pass);
    blk_desc_t desc;
    desc = entry;
    desc.fault = entry.fault || read_fault;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      if (pass == TIER_W'(tier + 1)) begin
        desc = fields[tier];
        desc.index = entry.index;
        desc.bank = entry.bank;
        desc.restart = entry.restart;
        desc.gap = entry.gap;
        desc.fault = fields[tier].fault || entry.fault;
        desc.spectrum_mask = entry.spectrum_mask;
      end
    end
    return desc;
  endfunction

  // Block ordinals since reset
  logic [COUNT_W-1:0] blocks_formed;
  logic [COUNT_W-1:0] s1_started;
  logic [COUNT_W-1:0] s1_finished;
  logic [COUNT_W-1:0] s2_started;
  logic [COUNT_W-1:0] s2_finished;
  logic [1:0] s1_finished_early;

  // Pass within the block at each stage pointer
  logic [TIER_W-1:0] s1_start_tier;
  logic [TIER_W-1:0] s1_done_tier;
  logic [TIER_W-1:0] s2_start_tier;
  logic [TIER_W-1:0] s2_done_tier;
  logic s1_start_last;
  logic s1_done_last;
  logic s2_start_last;
  logic s2_done_last;
  logic s1_block_start;
  logic s1_block_done;
  logic s2_block_start;
  logic s2_block_done;

  // Descriptors in flight
  blk_desc_t desc_queue[DESC_DEPTH];
  blk_desc_t new_desc;
  logic [NUM_TIERS-1:0] block_enable[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] base_read_fault;
  logic [DESC_PTR_W-1:0] s1_slot;
  logic [DESC_PTR_W-1:0] s1_done_slot;
  logic [DESC_PTR_W-1:0] s2_slot;
  logic [DESC_PTR_W-1:0] s2_done_slot;
  logic [DESC_PTR_W-1:0] form_slot;

  // Block being formed
  logic [TILE_IN_BLOCK_W-1:0] tile_in_block;
  logic [INDEX_W-1:0] form_index;
  logic [RING_POS_W-1:0] form_tm_tile;
  logic form_restart;
  logic form_bank;
  logic form_gap;
  logic form_fault;
  logic [TILES_PER_BLOCK-1:0] form_tile_fault;
  logic [TILES_PER_BLOCK-1:0] next_tile_fault;
  logic [BLOCK_SPECTRA-1:0] form_mask;
  logic [BLOCK_SPECTRA-1:0] next_mask;
  logic form_block;
  logic [INDEX_W-1:0] history_start;
  logic [INDEX_W-1:0] next_history_start;
  logic [RING_POS_W-1:0] s1_block;
  logic s1_block_wrap;

  // Tier enables from block start to tile claim
  logic [NUM_TIERS-1:0] enable_queue[ENABLE_DEPTH];
  logic [ENABLE_PTR_W-1:0] enable_head;
  logic [ENABLE_PTR_W-1:0] enable_tail;
  logic [ENABLE_PTR_W:0] enable_count;
  logic enable_pop;
  logic [TILE_IN_BLOCK_W-1:0] claim_tile;
  logic [COUNT_W-1:0] blocks_claimed;
  logic [DESC_PTR_W-1:0] claim_slot;

  // Tile slots
  logic [COUNT_W-1:0] slots_in_use;
  logic [COUNT_W-1:0] tiles_owned;
  logic [COUNT_W-1:0] tiles_in_flight;
  logic [COUNT_W-1:0] blocks_in_pipeline;
  logic [COUNT_W-1:0] blocks_up;
  logic [COUNT_W-1:0] blocks_down;
  logic block_started;
  logic pass_released;
  logic block_released;
  logic blocks_empty;
  logic release_slots;
  logic base_space;
  logic [NUM_TIERS-1:0] tier_space;

  // Stage hand-off
  logic [COUNT_W-1:0] s1_lead;
  logic [COUNT_W-1:0] s1_lead_max;
  logic s1_start;
  logic s1_done;
  logic s2_start;
  logic s2_done;
  logic s2_unreleased;
  logic s2_released_last;
  logic s1_memory_fault;
  logic s1_tiers_complete;
  logic s2_input_done;
  logic [NUM_TIERS-1:0] s1_complete;
  blk_desc_t [NUM_TIERS-1:0] s1_fields;
  blk_desc_t [NUM_TIERS-1:0] s2_fields;

  // Table swap
  logic swap_accept;
  logic swap_target;
  logic swap_armed;
  logic swap_armed_history;
  logic swap_armed_flush;
  logic [NUM_TIERS-1:0] swap_armed_tier_history;
  logic [NUM_TIERS-1:0] swap_armed_tier_flush;
  logic switch_take;
  logic [SWITCH_DEPTH-1:0] switch_valid;
  logic [INDEX_W-1:0] switch_index[SWITCH_DEPTH];
  logic [SWITCH_DEPTH-1:0] switch_history;
  logic [SWITCH_DEPTH-1:0] switch_flush;
  logic [NUM_TIERS-1:0] switch_tier_history[SWITCH_DEPTH];
  logic [NUM_TIERS-1:0] switch_tier_flush[SWITCH_DEPTH];
  logic switch_hit;
  logic idle_now;

  assign s1_start = sb1_stage.start;
  assign s1_done = sb1_stage.done;
  assign s2_start = sb2_stage.start;
  assign s2_done = sb2_stage.done;

  assign s1_slot = s1_started[DESC_PTR_W-1:0];
  assign s1_done_slot = s1_finished[DESC_PTR_W-1:0];
  assign s2_slot = s2_started[DESC_PTR_W-1:0];
  assign s2_done_slot = s2_finished[DESC_PTR_W-1:0];
  assign form_slot = blocks_formed[DESC_PTR_W-1:0];
  assign claim_slot = blocks_claimed[DESC_PTR_W-1:0];

  // Sample the tier enables as ingest starts each block
  assign enable_pop = tile.claim && (claim_tile == LAST_TILE);
  assign claim_tier_enable = (enable_count != '0) ? enable_queue[enable_head] : '0;

  always_ff @(posedge clk) begin
    if (ingest_block_start) enable_queue[enable_tail] <= tier_enable;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_head <= '0;
      enable_tail <= '0;
      enable_count <= '0;
      tier_active <= '0;
      claim_tile <= '0;
      blocks_claimed <= '0;
    end else begin
      if (ingest_block_start) begin
        enable_tail <= enable_tail + 1'b1;
        tier_active <= tier_enable;
      end
      if (enable_pop) enable_head <= enable_head + 1'b1;
      enable_count <= enable_count + (ENABLE_PTR_W + 1)'(ingest_block_start) -
          (ENABLE_PTR_W + 1)'(enable_pop);
      if (tile.claim) begin
        claim_tile <= claim_tile + 1'b1;
        if (claim_tile == LAST_TILE) blocks_claimed <= blocks_claimed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile.claim && claim_tile == '0) block_enable[claim_slot] <= claim_tier_enable;
  end

  // Form blocks from finished tiles
  assign form_block = tile.done && (tile_in_block == LAST_TILE);
  assign switch_hit = switch_valid[0] && (switch_index[0] == form_index);
  assign s1_block_wrap = (RING_POS_W + 1)'(s1_block) + 1'b1 >= (RING_POS_W + 1)'(cfg.s1_blocks);

  always_comb begin
    next_history_start = history_start;
    if (form_restart || (switch_hit && switch_history[0])) next_history_start = form_index;
  end

  always_comb begin
    next_mask = form_mask;
    next_mask[tile_in_block*TILE_SPECTRA+:TILE_SPECTRA] = tile.spectrum_mask;
  end

  // Mark the tiles that stage 1 reads as zeros. An empty tile is marked but is no fault.
  always_comb begin
    next_tile_fault = form_tile_fault;
    next_tile_fault[tile_in_block] = tile.fault || tile.empty;
  end

  always_comb begin
    new_desc = '0;
    new_desc.index = form_index;
    new_desc.history_start = next_history_start;
    new_desc.bank = form_bank;
    new_desc.restart = form_restart;
    new_desc.gap = form_gap || (tile.masked != '0);
    new_desc.fault = form_fault || tile.fault;
    new_desc.tile_fault = next_tile_fault;
    new_desc.flush = switch_hit && switch_flush[0];
    new_desc.tm_tile = form_tm_tile;
    new_desc.s1_block = s1_block;
    new_desc.spectrum_mask = next_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_in_block <= '0;
      form_index <= '0;
      form_tm_tile <= '0;
      form_restart <= 1'b0;
      form_bank <= 1'b0;
      form_gap <= 1'b0;
      form_fault <= 1'b0;
      form_tile_fault <= '0;
      form_mask <= '0;
      history_start <= '0;
      s1_block <= '0;
      blocks_formed <= '0;
    end else if (tile.done) begin
      tile_in_block <= tile_in_block + 1'b1;
      form_mask <= next_mask;
      form_tile_fault <= next_tile_fault;
      if (tile_in_block == '0) begin
        form_index <= tile.index;
        form_tm_tile <= tile.tile_pos;
        form_restart <= tile.restart;
        form_bank <= tile.bank;
        form_gap <= tile.masked != '0;
        form_fault <= tile.fault;
      end else begin
        form_gap   <= form_gap || (tile.masked != '0);
        form_fault <= form_fault || tile.fault;
      end
      if (form_block) begin
        history_start <= next_history_start;
        s1_block <= s1_block_wrap ? '0 : s1_block + 1'b1;
        blocks_formed <= blocks_formed + 1'b1;
      end
    end
  end

  // Mark the pass for stage 2 when stage 1 saw a memory error in it
  assign s1_memory_fault = s1_done && (sb1_stage.fault & MEMORY_FAULTS) != '0;

  always_ff @(posedge clk) begin
    if (form_block) desc_queue[form_slot] <= new_desc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_read_fault <= '0;
    end else begin
      if (form_block) base_read_fault[form_slot] <= 1'b0;
      if (s1_memory_fault && s1_done_tier == BASE_PASS) base_read_fault[s1_done_slot] <= 1'b1;
    end
  end

  // Tier state
  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier
    chl_seq_tier #(
        .TIER(tier),
        .DESC_DEPTH(DESC_DEPTH)
    ) u_tier (
        .clk(clk),
        .rst_n(rst_n),
        .tm_tiles(cfg.tier_tm_tiles[tier]),
        .s1_blocks(cfg.tier_s1_blocks[tier]),
        .claim(tile.claim),
        .claim_tile(claim_tile),
        .claim_slot(claim_slot),
        .claim_enable(claim_tier_enable[tier]),
        .space(tier_space[tier]),
        .tile_pos(claim_tier_pos[tier]),
        .report_done(tier_done.done[tier]),
        .report_fault(tier_done.fault[tier]),
        .report_empty(tier_done.empty[tier]),
        .form(form_block),
        .form_slot(form_slot),
        .form_enable(block_enable[form_slot][tier]),
        .form_restart(form_restart),
        .form_switch_history(switch_hit && switch_tier_history[0][tier]),
        .form_switch_flush(switch_hit && switch_tier_flush[0][tier]),
        .read_fault_set(s1_memory_fault && s1_done_tier == TIER_W'(tier + 1)),
        .read_fault_slot(s1_done_slot),
        .block_finish(s1_block_done),
        .block_finish_enable(block_enable[s1_done_slot][tier]),
        .s1_slot(s1_slot),
        .s2_slot(s2_slot),
        .s1_index(desc_queue[s1_slot].index),
        .s2_index(desc_queue[s2_slot].index),
        .s1_pass_start(s1_start && s1_start_tier == TIER_W'(tier + 1)),
        .s2_pass_start(s2_start && s2_start_tier == TIER_W'(tier + 1)),
        .s1_complete(s1_complete[tier]),
        .s1_fields(s1_fields[tier]),
        .s2_fields(s2_fields[tier])
    );
  end

  // Walk the passes of each block at every stage pointer
  assign s1_start_last  = next_pass(block_enable[s1_slot], s1_start_tier) == BASE_PASS;
  assign s1_done_last   = next_pass(block_enable[s1_done_slot], s1_done_tier) == BASE_PASS;
  assign s2_start_last  = next_pass(block_enable[s2_slot], s2_start_tier) == BASE_PASS;
  assign s2_done_last   = next_pass(block_enable[s2_done_slot], s2_done_tier) == BASE_PASS;
  assign s1_block_start = s1_start && s1_start_last;
  assign s1_block_done  = s1_done && s1_done_last;
  assign s2_block_start = s2_start && s2_start_last;
  assign s2_block_done  = s2_done && s2_done_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_start_tier <= BASE_PASS;
      s1_done_tier  <= BASE_PASS;
      s2_start_tier <= BASE_PASS;
      s2_done_tier  <= BASE_PASS;
    end else begin
      if (s1_start) s1_start_tier <= next_pass(block_enable[s1_slot], s1_start_tier);
      if (s1_done) s1_done_tier <= next_pass(block_enable[s1_done_slot], s1_done_tier);
      if (s2_start) s2_start_tier <= next_pass(block_enable[s2_slot], s2_start_tier);
      if (s2_done) s2_done_tier <= next_pass(block_enable[s2_done_slot], s2_done_tier);
    end
  end

  // Every tier tile of the block must be written before stage 1 takes its passes
  always_comb begin
    s1_tiers_complete = 1'b1;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      if (block_enable[s1_slot][tier] && !s1_complete[tier]) s1_tiers_complete = 1'b0;
    end
  end

  // Stage 1 stays within the stage-1 ring that stage 2 still reads
  assign s1_lead = s1_started - s2_finished;
  assign s1_lead_max = cfg.s1_blocks > REACH ? cfg.s1_blocks - REACH : '0;

  // Pass descriptors
  assign sb1_stage.desc = pass_desc(
      desc_queue[s1_slot], base_read_fault[s1_slot], s1_fields, s1_start_tier
  );
  assign sb2_stage.desc = pass_desc(
      desc_queue[s2_slot], base_read_fault[s2_slot], s2_fields, s2_start_tier
  );

  // Stage 2 takes a pass once stage 1 has finished it
  assign s2_input_done = (s2_started != s1_finished) || (s2_start_tier < s1_done_tier);

  assign sb1_stage.avail = (s1_started != blocks_formed) && (s1_lead <= s1_lead_max) &&
      s1_tiers_complete;
  assign sb2_stage.avail = s2_input_done && !s2_unreleased;

  // Hold stage 2 until clustering has released its last pass, so that the boxcar search knows
  // the storm veto of pass N before it forms any statistics of pass N + 1
  always_ff @(posedge clk) begin
    if (!rst_n) s2_unreleased <= 1'b0;
    else if (s2_start) s2_unreleased <= 1'b1;
    else if (pass_released) s2_unreleased <= 1'b0;
  end

  // Clustering releases the pass that stage 2 started last
  always_ff @(posedge clk) begin
    if (!rst_n) s2_released_last <= 1'b0;
    else if (s2_start) s2_released_last <= s2_start_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_started <= '0;
      s1_finished <= '0;
      s2_started <= '0;
      s2_finished <= '0;
      s1_finished_early <= '0;
    end else begin
      if (s1_block_start) s1_started <= s1_started + 1'b1;
      if (s1_block_done) s1_finished <= s1_finished + 1'b1;
      if (s2_block_start) s2_started <= s2_started + 1'b1;
      if (s2_block_done) s2_finished <= s2_finished + 1'b1;
      if (s1_block_done && s1_finished_early != 2'd2) s1_finished_early <= s1_finished_early + 1'b1;
    end
  end

  // Release the tiles of block N - 2 when stage 1 finishes block N
  assign release_slots = s1_block_done && (s1_finished_early == 2'd2);
  assign base_space = (slots_in_use < cfg.tm_tiles) && (tiles_owned < OWNED_TILES_MAX);
  assign tile.space = base_space && (&tier_space);

  // Count the block start and release pulses a cycle after they arrive, because both come late
  // in the cycle. The registered count lags the pulses, so the idle test adds them back.
  assign blocks_up = blocks_in_pipeline + 1'b1;
  assign blocks_down = blocks_in_pipeline - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_started  <= 1'b0;
      pass_released  <= 1'b0;
      block_released <= 1'b0;
      bxs_span_set   <= 1'b0;
    end else begin
      block_started  <= ingest_block_start;
      pass_released  <= clu_release;
      block_released <= clu_release && s2_released_last;
      bxs_span_set   <= clu_release && clu_release_storm;
    end
  end

  // Pass the first index and the tier of a storm-vetoed pass to the boxcar search with the release
  always_ff @(posedge clk) begin
    if (clu_release && clu_release_storm) begin
      bxs_span_index <= clu_release_index;
      bxs_span_tier  <= clu_release_tier;
    end
  end

  always_comb begin
    if (block_started == block_released) blocks_empty = blocks_in_pipeline == '0;
    else if (block_released) blocks_empty = blocks_in_pipeline == COUNT_W'(1);
    else blocks_empty = blocks_in_pipeline == '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_in_use <= '0;
      tiles_owned <= '0;
      tiles_in_flight <= '0;
      blocks_in_pipeline <= '0;
    end else begin
      slots_in_use <= slots_in_use + COUNT_W'(tile.claim) - (release_slots ? BLOCK_TILES : '0);
      tiles_owned <= tiles_owned + COUNT_W'(tile.claim) - (s2_block_done ? BLOCK_TILES : '0);
      tiles_in_flight <= tiles_in_flight + COUNT_W'(tile.claim) - COUNT_W'(tile.done);
      if (block_started && !block_released) blocks_in_pipeline <= blocks_up;
      else if (!block_started && block_released) blocks_in_pipeline <= blocks_down;
    end
  end

  assign idle = blocks_empty && (tiles_in_flight == '0);
  assign idle_now = idle && !ingest_block_start;

  // Switch to the new bank at the next block that ingest starts
  assign swap_accept = swap_req && !swap_busy;
  assign switch_take = ingest_block_start && swap_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_bank <= 1'b0;
      swap_busy <= 1'b0;
      swap_target <= 1'b0;
      swap_armed <= 1'b0;
      swap_armed_history <= 1'b0;
      swap_armed_flush <= 1'b0;
      swap_armed_tier_history <= '0;
      swap_armed_tier_flush <= '0;
    end else begin
      // Busy stays high for at least one cycle, also with an empty pipeline, so that the
      // register file always sees it fall
      if (swap_busy && ((bxs_block_start && bxs_bank == swap_target) || idle_now)) begin
        swap_busy <= 1'b0;
      end

      if (switch_take) begin
        swap_armed <= 1'b0;
        swap_armed_history <= 1'b0;
        swap_armed_flush <= 1'b0;
        swap_armed_tier_history <= '0;
        swap_armed_tier_flush <= '0;
      end

      // Merge with a swap that no block has taken yet
      if (swap_accept) begin
        next_bank <= !next_bank;
        swap_target <= !next_bank;
        swap_busy <= 1'b1;
        swap_armed <= 1'b1;
        swap_armed_history <= swap_history || (swap_armed_history && !switch_take);
        swap_armed_flush <= swap_flush || (swap_armed_flush && !switch_take);
        swap_armed_tier_history <= swap_tier_history | (switch_take ? '0 : swap_armed_tier_history);
        swap_armed_tier_flush <= swap_tier_flush | (switch_take ? '0 : swap_armed_tier_flush);
      end
    end
  end

  // Switch blocks between ingest and block forming
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_valid   <= '0;
      switch_history <= '0;
      switch_flush   <= '0;
      for (int entry = 0; entry < SWITCH_DEPTH; entry++) begin
        switch_index[entry] <= '0;
        switch_tier_history[entry] <= '0;
        switch_tier_flush[entry] <= '0;
      end
    end else begin
      logic [SWITCH_DEPTH-1:0] valid_next;
      logic [INDEX_W-1:0] index_next[SWITCH_DEPTH];
      logic [SWITCH_DEPTH-1:0] history_next;
      logic [SWITCH_DEPTH-1:0] flush_next;
      logic [NUM_TIERS-1:0] tier_history_next[SWITCH_DEPTH];
      logic [NUM_TIERS-1:0] tier_flush_next[SWITCH_DEPTH];
      valid_next = switch_valid;
      index_next = switch_index;
      history_next = switch_history;
      flush_next = switch_flush;
      tier_history_next = switch_tier_history;
      tier_flush_next = switch_tier_flush;

      if (form_block && switch_hit) begin
        valid_next = valid_next >> 1;
        history_next = history_next >> 1;
        flush_next = flush_next >> 1;
        index_next[0] = index_next[1];
        tier_history_next[0] = tier_history_next[1];
        tier_flush_next[0] = tier_flush_next[1];
      end

      if (switch_take) begin
        if (!valid_next[0]) begin
          valid_next[0] = 1'b1;
          index_next[0] = ingest_block_index;
          history_next[0] = swap_armed_history;
          flush_next[0] = swap_armed_flush;
          tier_history_next[0] = swap_armed_tier_history;
          tier_flush_next[0] = swap_armed_tier_flush;
        end else begin
          valid_next[1] = 1'b1;
          index_next[1] = ingest_block_index;
          history_next[1] = swap_armed_history;
          flush_next[1] = swap_armed_flush;
          tier_history_next[1] = swap_armed_tier_history;
          tier_flush_next[1] = swap_armed_tier_flush;
        end
      end

      switch_valid <= valid_next;
      switch_index <= index_next;
      switch_history <= history_next;
      switch_flush <= flush_next;
      switch_tier_history <= tier_history_next;
      switch_tier_flush <= tier_flush_next;
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on

// Block sequencer testbench

module tb_chl_seq;
  import chl_pkg::*;

  localparam int NUM_BLOCKS = 120;
  localparam int RESET_BLOCKS = 30;
  localparam int MAX_BLOCKS = 160;
  localparam int MAX_PASSES = MAX_BLOCKS * NUM_PASSES;
  localparam int S1_BLOCKS = 36;
  localparam int WATCHDOG_CYCLES = 900_000;
  // A failed tier-3 tile in a block with every tier, then a block with no fault of its own
  localparam int TIER_FAULT_BLOCK = 14;
  localparam int CLEAN_AFTER_BLOCK = TIER_FAULT_BLOCK + 1;
  // A block of fill tiles only, as a restart or an outage leaves it
  localparam int EMPTY_BLOCK = 9;
  // Blocks with every tier: every tier tile empty, then empty, failed and written tier tiles mixed
  localparam int EMPTY_TIER_BLOCK = 16;
  localparam int MIXED_TIER_BLOCK = EMPTY_TIER_BLOCK + 1;

  // One block as the pipeline models see it
  typedef struct {
    logic [INDEX_W-1:0] index;
    logic bank;
    logic restart;
    logic gap;
    logic [BLOCK_SPECTRA-1:0] spectrum_mask;
    logic fault;
    logic [TILES_PER_BLOCK-1:0] tile_fault;
    logic [TILES_PER_BLOCK-1:0] tile_empty;
    int tm_tile;
    int tiles_done;
    logic [INDEX_W-1:0] history_start;
    logic swap_switch;
    logic swap_history;
    logic swap_flush;
    logic [NUM_PASSES-1:0] memory_fault;
    logic [NUM_TIERS-1:0] enable;
    logic [NUM_TIERS-1:0] tier_flush;
    int tier_tm_tile[NUM_TIERS];
    int tier_position[NUM_TIERS];
    logic [INDEX_W-1:0] tier_history[NUM_TIERS];
    logic [TILES_PER_BLOCK-1:0] tier_tile_fault[NUM_TIERS];
    logic [TILES_PER_BLOCK-1:0] tier_tile_empty[NUM_TIERS];
    int tier_reports[NUM_TIERS];
  } block_t;

  typedef struct {
    int due;
    int block;
    int tile;
    int tile_pos;
    logic fault;
    logic empty;
    int masked;
    logic [TILE_SPECTRA-1:0] spectrum_mask;
  } tile_t;

  // One tier tile as the tier unit reports it
  typedef struct {
    int   due;
    int   block;
    int   tile_pos;
    logic fault;
    logic empty;
  } tier_tile_t;

  // One pass, in the order the stages take them
  typedef struct {
    int block;
    int tier;
    bit last;
  } pass_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  chl_tile_if tile ();
  chl_tier_done_if tier_done ();
  chl_stage_if sb1 ();
  chl_stage_if sb2 ();

  logic [NUM_TIERS-1:0] tier_enable;
  logic [NUM_TIERS-1:0] tier_active;
  logic [NUM_TIERS-1:0] claim_tier_enable;
  logic [RING_POS_W-1:0] claim_tier_pos[NUM_TIERS];
  logic ingest_block_start;
  logic [INDEX_W-1:0] ingest_block_index;
  logic next_bank;
  logic swap_req;
  logic swap_history;
  logic swap_flush;
  logic [NUM_TIERS-1:0] swap_tier_history;
  logic [NUM_TIERS-1:0] swap_tier_flush;
  logic swap_busy;
  logic bxs_block_start;
  logic bxs_bank;
  logic clu_release;
  logic clu_release_storm;
  logic [INDEX_W-1:0] clu_release_index;
  logic [TIER_W-1:0] clu_release_tier;
  logic bxs_span_set;
  logic [INDEX_W-1:0] bxs_span_index;
  logic [TIER_W-1:0] bxs_span_tier;
  logic idle;

  chl_seq #(
      .NUM_CHANNELS(256),
      .NUM_COARSE  (8)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tile(tile),
      .tier_done(tier_done),
      .sb1_stage(sb1),
      .sb2_stage(sb2),
      .tier_enable(tier_enable),
      .tier_active(tier_active),
      .claim_tier_enable(claim_tier_enable),
      .claim_tier_pos(claim_tier_pos),
      .ingest_block_start(ingest_block_start),
      .ingest_block_index(ingest_block_index),
      .next_bank(next_bank),
      .swap_req(swap_req),
      .swap_history(swap_history),
      .swap_flush(swap_flush),
      .swap_tier_history(swap_tier_history),
      .swap_tier_flush(swap_tier_flush),
      .swap_busy(swap_busy),
      .bxs_block_start(bxs_block_start),
      .bxs_bank(bxs_bank),
      .clu_release(clu_release),
      .clu_release_storm(clu_release_storm),
      .clu_release_index(clu_release_index),
      .clu_release_tier(clu_release_tier),
      .bxs_span_set(bxs_span_set),
      .bxs_span_index(bxs_span_index),
      .bxs_span_tier(bxs_span_tier),
      .idle(idle)
  );

  int seed;
  int cycle;
  `include "chl_tb_results.svh"
  int tm_tiles;
  int tier_tm_tiles[NUM_TIERS];
  int tier_s1_blocks[NUM_TIERS];

  block_t blocks[MAX_BLOCKS];
  pass_t passes[MAX_PASSES];
  int passes_listed;
  int blocks_started;
  int claims;
  int tiles_done;
  int s1_passes_started;
  int s1_passes_finished;
  int s1_finished;
  int s2_passes_started;
  int s2_passes_finished;
  int s2_finished;
  int bxs_started;
  int released;
  int slot_owner[];
  int s1_slot_owner[S1_BLOCKS];
  tile_t tiles_in_flight[$];
  tier_tile_t tier_tiles_in_flight[NUM_TIERS][$];
  int release_due[$];
  int bxs_due[$];

  // Swap model
  logic model_armed;
  logic model_armed_history;
  logic model_armed_flush;
  logic [NUM_TIERS-1:0] model_armed_tier_history;
  logic [NUM_TIERS-1:0] model_armed_tier_flush;
  logic model_busy_target;
  int switch_blocks;
  int idle_swaps;
  int ignored_swaps;
  int busy_clears;
  int slow_stage2;
  int s1_waits;
  int pause_percent;
  int flush_blocks_seen;
  int fault_blocks_seen;
  int tile_fault_blocks_seen;
  int empty_blocks_seen[2];
  int table_only_blocks_seen;
  logic [INDEX_W-1:0] model_history_start;

  // Tier model
  int tier_claims[NUM_TIERS];
  int tier_passes[NUM_TIERS];
  int tier_tiles_reported[NUM_TIERS];
  logic [INDEX_W-1:0] model_tier_history[NUM_TIERS];
  int tier_passes_seen[NUM_PASSES];
  int enable_sets_seen[8];
  int tier_stream_starts[NUM_TIERS];
  int tier_switch_starts[NUM_TIERS];
  int tier_flush_passes[NUM_TIERS];
  int tier_fault_passes[NUM_TIERS];
  int tier_empty_passes[NUM_TIERS];
  int empty_tier_block_passes[2];
  int mixed_tier_block_passes[2];
  int tier_slot_wraps[NUM_TIERS];
  int tier_position_wraps[NUM_TIERS];
  int tier_holds;
  int queue_holds;
  int base_holds;
  int kept_enables;
  int glitches;
  int reports_before_tiles;
  int tier_fault_block_passes[2];
  int clean_after_block_passes[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display(
          "FAIL: watchdog after %0d cycles: %0d blocks started, %0d through stage 1, %0d through stage 2, %0d passes released",
          cycle, blocks_started, s1_finished, s2_finished, released);
      stop_at_watchdog();
    end
  end

  function automatic int tier_factor(int tier);
    return 1 << tier;
  endfunction

  // Tier tiles per block and tier samples per block
  function automatic int tier_tiles(int tier);
    return TILES_PER_BLOCK / tier_factor(tier);
  endfunction

  function automatic int tier_length(int tier);
    return BLOCK_SPECTRA / tier_factor(tier);
  endfunction

  // Tier tiles of the mixed block: tier 1 empty, failed, empty and written, tier 2 empty and
  // written, tier 3 failed
  function automatic bit mixed_failed(int tier, int tier_tile);
    return (tier == 1 && tier_tile == 1) || tier == 3;
  endfunction

  function automatic bit mixed_empty(int tier, int tier_tile);
    return (tier == 1 && (tier_tile == 0 || tier_tile == 2)) || (tier == 2 && tier_tile == 0);
  endfunction

  // Choose the tiers of the next block: long runs of every tier, of none, and mixes
  function automatic logic [NUM_TIERS-1:0] choose_enable(int block, logic [NUM_TIERS-1:0] now);
    if (block < 12) return '0;
    if (block < 20) return '1;
    if (block < 36) return NUM_TIERS'((block - 20) / 2);
    if ($urandom_range(3) != 0) return now;
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      default: return NUM_TIERS'($urandom);
    endcase
  endfunction

  // Ingest and corner turn: start blocks, set the tiers, claim slots, fill tiles
  task automatic ingest_model(int count);
    logic [INDEX_W-1:0] index;
    repeat (3) @(posedge clk);
    index = INDEX_W'($urandom_range(5000)) * BLOCK_SPECTRA;
    for (int block = 0; block < count; block++) begin
      logic restart;
      int   glitch_tier;

      // Pause now and then so that the pipeline drains
      if ($urandom_range(99) < pause_percent) begin
        int pause;
        pause = $urandom_range(6000, 500);
        repeat (pause) @(posedge clk);
      end

      restart = block == 0 || $urandom_range(11) == 0;
      if (restart && block != 0) index = INDEX_W'($urandom) * BLOCK_SPECTRA;
      blocks[block].index = index;
      blocks[block].restart = restart;
      blocks[block].gap = 1'b0;
      blocks[block].fault = 1'b0;
      blocks[block].tile_fault = '0;
      blocks[block].tile_empty = '0;
      blocks[block].memory_fault = '0;
      blocks[block].tiles_done = 0;
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        blocks[block].tier_tile_fault[tier] = '0;
        blocks[block].tier_tile_empty[tier] = '0;
        blocks[block].tier_reports[tier] = 0;
      end

      // Change the tiers a cycle before the start
      tier_enable <= choose_enable(block, tier_enable);
      @(posedge clk);
      ingest_block_start <= 1'b1;
      ingest_block_index <= index;
      blocks_started++;
      @(posedge clk);
      ingest_block_start <= 1'b0;

      // Change the tiers as the start is taken, which the block must not see, or clear an
      // enabled tier and set it again before the next start
      glitch_tier = $urandom_range(NUM_TIERS - 1);
      if (block >= 20 && $urandom_range(3) == 0 && tier_enable[glitch_tier]) begin
        tier_enable[glitch_tier] <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        tier_enable[glitch_tier] <= 1'b1;
        glitches++;
      end else if (block >= 20 && $urandom_range(5) == 0) begin
        tier_enable <= NUM_TIERS'($urandom);
      end

      for (int tile_number = 0; tile_number < TILES_PER_BLOCK; tile_number++) begin
        tile_t entry;
        repeat ($urandom_range(60, 4)) @(posedge clk);
        while (!tile.space) @(posedge clk);
        tile.claim <= 1'b1;
        entry.block = block;
        entry.tile = tile_number;
        entry.tile_pos = claims % tm_tiles;
        entry.fault = !(block inside {[5 : 7]}) && $urandom_range(29) == 0;
        if (block inside {CLEAN_AFTER_BLOCK, EMPTY_TIER_BLOCK, MIXED_TIER_BLOCK})
          entry.fault = 1'b0;
        case ($urandom_range(
            19
        ))
          0: entry.spectrum_mask = '1;
          1, 2: entry.spectrum_mask = TILE_SPECTRA'($urandom);
          default: entry.spectrum_mask = '0;
        endcase
        if (block == EMPTY_BLOCK) entry.spectrum_mask = '1;
        entry.masked = $countones(entry.spectrum_mask);

        // A tile of masked spectra only is empty, never failed, and read by stage 1 as zeros
        // without faulting its block
        entry.empty  = entry.masked == TILE_SPECTRA;
        if (entry.empty) entry.fault = 1'b0;
        blocks[block].spectrum_mask[tile_number*TILE_SPECTRA+:TILE_SPECTRA] = entry.spectrum_mask;
        if (tile_number == 0) blocks[block].tm_tile = entry.tile_pos;
        if (entry.fault) blocks[block].fault = 1'b1;
        blocks[block].tile_fault[tile_number] = entry.fault || entry.empty;
        blocks[block].tile_empty[tile_number] = entry.empty;
        if (entry.masked != 0) blocks[block].gap = 1'b1;
        entry.due = cycle + $urandom_range(200, 10);
        if (tiles_in_flight.size() != 0 && entry.due < tiles_in_flight[$].due) begin
          entry.due = tiles_in_flight[$].due + 1;
        end
        tiles_in_flight.push_back(entry);

        // The tier unit writes its part of each enabled tier tile
        for (int tier = 1; tier <= NUM_TIERS; tier++) begin
          int part;
          part = tile_number % tier_factor(tier);
          if (blocks[block].enable[tier-1]) begin
            if (part == 0) begin
              if (tile_number == 0)
                blocks[block].tier_tm_tile[tier-1] = tier_claims[tier-1] % tier_tm_tiles[tier-1];
              if (tier_claims[tier-1] % tier_tm_tiles[tier-1] == 0 && tier_claims[tier-1] != 0) begin
                tier_slot_wraps[tier-1]++;
              end
              tier_claims[tier-1]++;
            end
            if (part == tier_factor(tier) - 1) begin
              tier_tile_t report;
              report.block = block;
              report.tile_pos = (tier_claims[tier-1] - 1) % tier_tm_tiles[tier-1];
              report.fault = $urandom_range(15) == 0;
              // Scatter empty tier tiles without a draw from the random stream, so that the
              // pacing of the other models stays as it was
              report.empty = !report.fault && (block * 13 + tile_number * 5 + tier * 3) % 6 == 0;
              if (tier == NUM_TIERS && block == TIER_FAULT_BLOCK) report.fault = 1'b1;
              if (tier == NUM_TIERS && block == CLEAN_AFTER_BLOCK) report.fault = 1'b0;
              if (block inside {TIER_FAULT_BLOCK, CLEAN_AFTER_BLOCK}) report.empty = 1'b0;
              if (block == EMPTY_TIER_BLOCK) begin
                report.fault = 1'b0;
                report.empty = 1'b1;
              end
              if (block == MIXED_TIER_BLOCK) begin
                report.fault = mixed_failed(tier, tile_number / tier_factor(tier));
                report.empty = mixed_empty(tier, tile_number / tier_factor(tier));
              end
              report.due = cycle + $urandom_range(300, 3);
              if (tier_tiles_in_flight[tier-1].size() != 0 &&
                  report.due <= tier_tiles_in_flight[tier-1][$].due) begin
                report.due = tier_tiles_in_flight[tier-1][$].due + 1;
              end
              tier_tiles_in_flight[tier-1].push_back(report);
            end
          end
        end

        claims++;
        @(posedge clk);
        tile.claim <= 1'b0;
      end
      index = index + INDEX_W'(BLOCK_SPECTRA);
    end
  endtask

  // Acknowledge tiles in order
  always @(posedge clk) begin
    if (!rst_n) begin
      tile.done <= 1'b0;
    end else begin
      tile.done <= 1'b0;
      if (tiles_in_flight.size() != 0 && tiles_in_flight[0].due <= cycle) begin
        tile_t entry;
        entry = tiles_in_flight.pop_front();
        tile.done <= 1'b1;
        tile.index <= blocks[entry.block].index + INDEX_W'(entry.tile * TILE_SPECTRA);
        tile.tile_pos <= RING_POS_W'(entry.tile_pos);
        tile.restart <= blocks[entry.block].restart && entry.tile == 0;
        tile.bank <= blocks[entry.block].bank;
        tile.fault <= entry.fault;
        tile.empty <= entry.empty;
        tile.masked <= (TILE_W + 1)'(entry.masked);
        tile.spectrum_mask <= entry.spectrum_mask;
        blocks[entry.block].tiles_done++;
        tiles_done++;
        if (entry.tile == TILES_PER_BLOCK - 1) begin
          if (blocks[entry.block].restart ||
              blocks[entry.block].swap_switch && blocks[entry.block].swap_history) begin
            model_history_start = blocks[entry.block].index;
          end
          blocks[entry.block].history_start = model_history_start;
        end
      end
    end
  end

  // Report written tier tiles in order within each tier
  always @(posedge clk) begin
    if (!rst_n) begin
      tier_done.done  <= '0;
      tier_done.fault <= '0;
      tier_done.empty <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) tier_done.tile_pos[tier] <= '0;
    end else begin
      tier_done.done <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        if (tier_tiles_in_flight[tier].size() != 0 && tier_tiles_in_flight[tier][0].due <= cycle) begin
          tier_tile_t report;
          int part;
          report = tier_tiles_in_flight[tier].pop_front();
          part   = blocks[report.block].tier_reports[tier];
          tier_done.done[tier] <= 1'b1;
          tier_done.fault[tier] <= report.fault;
          tier_done.empty[tier] <= report.empty;
          tier_done.tile_pos[tier] <= RING_POS_W'(report.tile_pos);
          blocks[report.block].tier_tile_fault[tier][part] = report.fault;
          blocks[report.block].tier_tile_empty[tier][part] = report.empty;
          blocks[report.block].tier_reports[tier]++;
          if (blocks[report.block].tiles_done < TILES_PER_BLOCK) reports_before_tiles++;
        end
      end
    end
  end

  function automatic string desc_text(blk_desc_t desc);
    return $sformatf(
        "tier %0d index %0d H %0d bank %0b restart %0b gap %0b fault %0b tiles %b flush %0b tm_tile %0d s1_block %0d s1_part %0d mask %h",
        desc.tier,
        desc.index,
        desc.history_start,
        desc.bank,
        desc.restart,
        desc.gap,
        desc.fault,
        desc.tile_fault,
        desc.flush,
        desc.tm_tile,
        desc.s1_block,
        desc.s1_part,
        desc.spectrum_mask
    );
  endfunction

  // Expected descriptor of a pass. Stage 2 also sees the memory errors that stage 1 reported for
  // the pass, and a tier pass carries the faults of its own tier tiles besides the block's.
  function automatic blk_desc_t expected_desc(int block, int tier, bit stage2);
    blk_desc_t desc;
    desc = '0;
    desc.tier = TIER_W'(tier);
    desc.index = blocks[block].index;
    desc.bank = blocks[block].bank;
    desc.restart = blocks[block].restart;
    desc.gap = blocks[block].gap;
    desc.fault = blocks[block].fault || (stage2 && blocks[block].memory_fault[tier]);
    desc.spectrum_mask = blocks[block].spectrum_mask;
    if (tier == 0) begin
      desc.history_start = blocks[block].history_start;
      desc.tile_fault = blocks[block].tile_fault;
      desc.flush = blocks[block].swap_flush;
      desc.tm_tile = RING_POS_W'(blocks[block].tm_tile);
      desc.s1_block = RING_POS_W'(block % S1_BLOCKS);
    end else begin
      int position;
      position = blocks[block].tier_position[tier-1];
      desc.history_start = blocks[block].tier_history[tier-1];
      // Stage 1 reads failed and empty tier tiles as zeros, and only a failed one faults the pass
      desc.tile_fault = blocks[block].tier_tile_fault[tier-1] | blocks[block].tier_tile_empty[tier-1];
      if (blocks[block].tier_tile_fault[tier-1] != '0) desc.fault = 1'b1;
      desc.flush = blocks[block].tier_flush[tier-1];
      desc.tm_tile = RING_POS_W'(blocks[block].tier_tm_tile[tier-1]);
      desc.s1_block = RING_POS_W'((position / BLOCK_SPECTRA) % tier_s1_blocks[tier-1]);
      desc.s1_part = TIER_PART_W'((position % BLOCK_SPECTRA) / tier_length(tier));
    end
    return desc;
  endfunction

  // A block is ready for stage 1 when its tiles and tier tiles are written and stage 2 is done
  // with the stage-1 slot it overwrites
  function automatic bit tiles_written(int block);
    if (block >= blocks_started || blocks[block].tiles_done != TILES_PER_BLOCK) return 1'b0;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      if (blocks[block].enable[tier-1] && blocks[block].tier_reports[tier-1] != tier_tiles(
              tier
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Check the tier-3 pass of the block whose tier tile failed and of the block after it, which
  // reads that tile in its window but must not carry its fault
  function automatic void check_tier_fault_attribution(int block, blk_desc_t desc, int stage);
    if (block == TIER_FAULT_BLOCK) begin
      check(desc.fault && desc.tile_fault[0], $sformatf(
            "stage %0d tier-3 pass of block %0d: fault %0b tiles %b, expected its failed tier tile",
            stage + 1,
            block,
            desc.fault,
            desc.tile_fault
            ));
      tier_fault_block_passes[stage]++;
    end
    if (block == CLEAN_AFTER_BLOCK) begin
      check(!desc.fault && desc.tile_fault == '0, $sformatf(
            "stage %0d tier-3 pass of block %0d: fault %0b tiles %b, expected no fault",
            stage + 1,
            block,
            desc.fault,
            desc.tile_fault
            ));
      clean_after_block_passes[stage]++;
    end
  endfunction

  // Check the tier passes of the blocks with empty tier tiles: every empty or failed tier tile is
  // read as zeros, and only a failed one faults the pass
  function automatic void check_empty_tier_tiles(int block, int tier, blk_desc_t desc, int stage);
    logic [TILES_PER_BLOCK-1:0] zeros;
    bit fault;
    if (block != EMPTY_TIER_BLOCK && block != MIXED_TIER_BLOCK) return;
    zeros = '0;
    fault = 1'b0;
    for (int tier_tile = 0; tier_tile < tier_tiles(tier); tier_tile++) begin
      bit failed;
      bit empty;
      failed = block == MIXED_TIER_BLOCK && mixed_failed(tier, tier_tile);
      empty = block == EMPTY_TIER_BLOCK ||
          (block == MIXED_TIER_BLOCK && mixed_empty(tier, tier_tile));
      zeros[tier_tile] = failed || empty;
      if (failed) fault = 1'b1;
    end
    check(desc.tile_fault == zeros && desc.fault == fault, $sformatf(
          "stage %0d tier-%0d pass of block %0d: fault %0b tiles %b, expected fault %0b tiles %b",
          stage + 1,
          tier,
          block,
          desc.fault,
          desc.tile_fault,
          fault,
          zeros
          ));
    if (block == EMPTY_TIER_BLOCK) empty_tier_block_passes[stage]++;
    else mixed_tier_block_passes[stage]++;
  endfunction

  // Stage 1 model
  task automatic stage1_model();
    forever begin
      pass_t pass;
      int block;
      int previous;
      int waited;
      bit ready;
      repeat ($urandom_range(20)) @(posedge clk);
      waited = 0;
      do begin
        @(posedge clk);
        pass = passes[s1_passes_started];
        block = pass.block;
        previous = block - S1_BLOCKS;
        ready = s1_passes_started < passes_listed && tiles_written(block);
        if (ready && s2_finished > previous + S2_REACH_BLOCKS - 1 && !sb1.avail) waited++;
        if (ready && s2_finished <= previous + S2_REACH_BLOCKS - 1) s1_waits++;
        if (waited == 3) begin
          check(1'b0, $sformatf("stage 1 not offered block %0d tier %0d", block, pass.tier));
        end
      end while (!sb1.avail);
      check(s1_passes_started < passes_listed && tiles_written(block), $sformatf(
            "stage 1 offered block %0d tier %0d before its tiles", block, pass.tier));
      check(s2_finished > previous + S2_REACH_BLOCKS - 1, $sformatf(
            "stage 1 offered block %0d over slot of block %0d, stage 2 finished %0d",
            block,
            previous,
            s2_finished
            ));
      if (pass.tier == 0 && blocks[block].fault) tile_fault_blocks_seen++;
      if (pass.tier == 0 && blocks[block].tile_empty != '0 && !blocks[block].fault) begin
        empty_blocks_seen[0]++;
      end
      if (pass.tier != 0 && blocks[block].tier_tile_fault[pass.tier-1] != '0) begin
        tier_fault_passes[pass.tier-1]++;
      end
      if (pass.tier != 0 && blocks[block].tier_tile_empty[pass.tier-1] != '0) begin
        tier_empty_passes[pass.tier-1]++;
      end
      check(sb1.desc == expected_desc(block, pass.tier, 1'b0), $sformatf(
            "stage 1 block %0d tier %0d descriptor: %s, expected %s",
            block,
            pass.tier,
            desc_text(
                sb1.desc
            ),
            desc_text(
                expected_desc(block, pass.tier, 1'b0)
            )
            ));
      if (pass.tier == NUM_TIERS) check_tier_fault_attribution(block, sb1.desc, 0);
      if (pass.tier != 0) check_empty_tier_tiles(block, pass.tier, sb1.desc, 0);
      sb1.start <= 1'b1;
      s1_passes_started++;
      if (pass.tier == 0) s1_slot_owner[block%S1_BLOCKS] = block;
      @(posedge clk);
      sb1.start <= 1'b0;
      repeat ($urandom_range(300, 5)) @(posedge clk);

      // Report faults with done: fixed ones on blocks without tile faults, then random ones
      begin
        logic [FAULT_W-1:0] fault;
        fault = '0;
        case (block)
          5: if (pass.tier == 0) fault[FAULT_RRESP] = 1'b1;
          6: if (pass.tier == 0) fault[FAULT_TABLE] = 1'b1;
          7: if (pass.tier == 0) fault[FAULT_BRESP] = 1'b1;
          default: begin
            if ($urandom_range(7) == 0) fault[FAULT_RRESP] = 1'b1;
            if ($urandom_range(7) == 0) fault[FAULT_BRESP] = 1'b1;
            if ($urandom_range(5) == 0) fault[FAULT_TABLE] = 1'b1;
          end
        endcase
        // Keep the tier-3 pass after the failed tier tile free of its own memory errors
        if ((block == CLEAN_AFTER_BLOCK && pass.tier == NUM_TIERS) ||
            (block inside {EMPTY_TIER_BLOCK, MIXED_TIER_BLOCK} && pass.tier != 0)) begin
          fault[FAULT_RRESP] = 1'b0;
          fault[FAULT_BRESP] = 1'b0;
        end
        blocks[block].memory_fault[pass.tier] = fault[FAULT_RRESP] || fault[FAULT_BRESP];
        sb1.fault <= fault;
      end
      sb1.done <= 1'b1;
      s1_passes_finished++;
      if (pass.last) s1_finished++;
      @(posedge clk);
      sb1.done  <= 1'b0;
      sb1.fault <= '0;
    end
  endtask

  // Stage 2 model
  task automatic stage2_model();
    forever begin
      pass_t pass;
      int block;
      int duration;
      int waited;
      bit window_ok;
      repeat ($urandom_range(20)) @(posedge clk);
      waited = 0;
      do begin
        @(posedge clk);
        pass  = passes[s2_passes_started];
        block = pass.block;
        if (s2_passes_started < s1_passes_finished && released == s2_passes_started && !sb2.avail) begin
          waited++;
        end
        if (waited == 3)
          check(1'b0, $sformatf("stage 2 not offered block %0d tier %0d", block, pass.tier));
      end while (!sb2.avail);
      check(s2_passes_started < s1_passes_finished, $sformatf(
            "stage 2 offered block %0d tier %0d before stage 1 finished it", block, pass.tier));
      check(released == s2_passes_started, $sformatf(
            "stage 2 offered block %0d tier %0d before clustering released the pass before",
            block,
            pass.tier
            ));
      check(sb2.desc == expected_desc(block, pass.tier, 1'b1), $sformatf(
            "stage 2 block %0d tier %0d descriptor: %s, expected %s",
            block,
            pass.tier,
            desc_text(
                sb2.desc
            ),
            desc_text(
                expected_desc(block, pass.tier, 1'b1)
            )
            ));
      tier_passes_seen[pass.tier]++;
      if (pass.tier == NUM_TIERS) check_tier_fault_attribution(block, sb2.desc, 1);
      if (pass.tier != 0) check_empty_tier_tiles(block, pass.tier, sb2.desc, 1);
      if (pass.tier == 0) begin
        if (sb2.desc.flush) flush_blocks_seen++;
        if (blocks[block].memory_fault[0] && !blocks[block].fault) fault_blocks_seen++;
        if (block == 6 && !blocks[block].fault) table_only_blocks_seen++;
        if (blocks[block].tile_empty != '0 && !blocks[block].fault) empty_blocks_seen[1]++;
      end else if (sb2.desc.flush) begin
        tier_flush_passes[pass.tier-1]++;
      end

      // Every stage-1 slot in the window of a base pass must still hold its block
      window_ok = 1'b1;
      for (int back = 0; back < S2_REACH_BLOCKS; back++) begin
        if (block - back >= 0 && s1_slot_owner[(block-back)%S1_BLOCKS] != block - back) begin
          window_ok = 1'b0;
          $display("  slot of block %0d holds block %0d", block - back,
                   s1_slot_owner[(block-back)%S1_BLOCKS]);
        end
      end
      check(window_ok, $sformatf("stage 2 block %0d window at start", block));

      sb2.start <= 1'b1;
      s2_passes_started++;
      bxs_due.push_back(cycle + $urandom_range(10, 2));
      @(posedge clk);
      sb2.start <= 1'b0;
      duration = $urandom_range(9) == 0 ? $urandom_range(4000, 1500) : $urandom_range(150, 5);
      if (duration >= 1500) slow_stage2++;
      repeat (duration) @(posedge clk);

      // Keep the window slots owned until the pass is done
      window_ok = 1'b1;
      for (int back = 0; back < S2_REACH_BLOCKS; back++) begin
        if (block - back >= 0 && s1_slot_owner[(block-back)%S1_BLOCKS] != block - back) begin
          window_ok = 1'b0;
        end
      end
      check(window_ok, $sformatf("stage 2 block %0d window overwritten while read", block));
      sb2.done <= 1'b1;
      s2_passes_finished++;
      if (pass.last) s2_finished++;
      release_due.push_back(cycle + $urandom_range(300, 20));
      @(posedge clk);
      sb2.done <= 1'b0;
    end
  endtask

  // Boxcar search start and clustering release, one of each per pass
  always @(posedge clk) begin
    if (!rst_n) begin
      bxs_block_start <= 1'b0;
      bxs_bank <= 1'b0;
      clu_release <= 1'b0;
      clu_release_storm <= 1'b0;
      clu_release_index <= '0;
      clu_release_tier <= '0;
    end else begin
      bxs_block_start <= 1'b0;
      clu_release <= 1'b0;
      clu_release_storm <= 1'b0;
      if (bxs_due.size() != 0 && bxs_due[0] <= cycle) begin
        void'(bxs_due.pop_front());
        bxs_block_start <= 1'b1;
        bxs_bank <= blocks[passes[bxs_started].block].bank;
        bxs_started++;
      end
      if (release_due.size() != 0 && release_due[0] <= cycle && released < bxs_started) begin
        void'(release_due.pop_front());
        clu_release <= 1'b1;
        clu_release_storm <= $urandom_range(7) == 0;
        clu_release_index <= blocks[passes[released].block].index;
        clu_release_tier <= TIER_W'(passes[released].tier);
        released++;
      end
    end
  end

  // Register file: swap requests, some of them while busy. The first one flushes without a new
  // history start.
  task automatic swap_model();
    int request;
    request = 0;
    forever begin
      repeat ($urandom_range(2500, 200)) @(posedge clk);
      swap_req <= 1'b1;
      swap_history <= request != 0 && $urandom_range(1) == 0;
      swap_flush <= request == 0 || $urandom_range(2) == 0;
      swap_tier_history <= request != 0 ? NUM_TIERS'($urandom) : '0;
      swap_tier_flush <= NUM_TIERS'($urandom);
      request++;
      @(posedge clk);
      swap_req <= 1'b0;
      swap_history <= 1'b0;
      swap_flush <= 1'b0;
      swap_tier_history <= '0;
      swap_tier_flush <= '0;
    end
  endtask

  // Monitor the sequencer ports in one place, checking before counting
  int seen_blocks;
  int seen_released;
  int seen_blocks_released;
  int seen_claims;
  int seen_tiles_done;
  int seen_s1_finished;
  int seen_s2_finished;
  int seen_s1_passes_finished;
  int seen_s2_passes_finished;
  int seen_tier_claims[NUM_TIERS];
  int seen_tier_released[NUM_TIERS];
  int tier_slot_owner[NUM_TIERS][];
  int cycle_errors;
  logic busy_before;
  logic clear_expected;
  logic span_expected;
  logic [INDEX_W-1:0] span_index;
  logic [TIER_W-1:0] span_tier;
  int spans_seen;
  logic [NUM_TIERS-1:0] previous_enable;

  // Expected tile claim space: the base slot, the descriptor queue and the tier slots of the tile
  function automatic bit expected_space(output bit base_free, output bit queue_full);
    int block;
    int tile_number;
    int base_released;
    bit space;
    base_released = seen_s1_finished > 2 ? TILES_PER_BLOCK * (seen_s1_finished - 2) : 0;
    queue_full = seen_claims - TILES_PER_BLOCK * seen_s2_finished >= TILES_PER_BLOCK * 8;
    base_free = seen_claims - base_released < tm_tiles && !queue_full;
    space = base_free;
    block = seen_claims / TILES_PER_BLOCK;
    tile_number = seen_claims % TILES_PER_BLOCK;
    if (block < seen_blocks) begin
      for (int tier = 1; tier <= NUM_TIERS; tier++) begin
        if (blocks[block].enable[tier-1] && tile_number % tier_factor(
                tier
            ) == 0 && seen_tier_claims[tier-1] - seen_tier_released[tier-1] >=
                tier_tm_tiles[tier-1]) begin
          space = 1'b0;
        end
      end
    end
    return space;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_before <= 1'b0;
      clear_expected <= 1'b0;
      span_expected <= 1'b0;
    end else begin
      bit pipeline_empty;
      bit space;
      bit base_free;
      bit queue_full;
      pipeline_empty = seen_blocks == seen_blocks_released && seen_claims == seen_tiles_done;
      if (idle != pipeline_empty) begin
        cycle_errors++;
        check(1'b0, $sformatf(
              "idle %0b with %0d blocks started, %0d released, %0d claims, %0d tiles done",
              idle,
              seen_blocks,
              seen_blocks_released,
              seen_claims,
              seen_tiles_done
              ));
      end

      // Claims wait for exactly the slots that the next tile writes
      space = expected_space(base_free, queue_full);
      if (tile.space != space) begin
        cycle_errors++;
        check(1'b0, $sformatf(
              "tile space %0b, expected %0b, claim %0d", tile.space, space, seen_claims));
      end
      if (seen_claims / TILES_PER_BLOCK < seen_blocks) begin
        if (base_free && !space) tier_holds++;
        if (!base_free) base_holds++;
        if (queue_full) queue_holds++;
      end

      // The corner turn's tiers and tier slots for the next claim
      if (seen_claims / TILES_PER_BLOCK < seen_blocks) begin
        int block;
        block = seen_claims / TILES_PER_BLOCK;
        if (claim_tier_enable != blocks[block].enable) begin
          cycle_errors++;
          check(1'b0, $sformatf(
                "claim tiers %b, expected %b for block %0d",
                claim_tier_enable,
                blocks[block].enable,
                block
                ));
        end
        for (int tier = 1; tier <= NUM_TIERS; tier++) begin
          int expected_pos;
          expected_pos = seen_tier_claims[tier-1];
          if (seen_claims % tier_factor(tier) != 0) expected_pos--;
          expected_pos = expected_pos % tier_tm_tiles[tier-1];
          if (blocks[block].enable[tier-1] && claim_tier_pos[tier-1] != RING_POS_W'(expected_pos)) begin
            cycle_errors++;
            check(
                1'b0, $sformatf(
                "tier %0d claim slot %0d, expected %0d", tier, claim_tier_pos[tier-1], expected_pos
                ));
          end
        end
      end

      // Busy falls exactly when the switch block reaches the search or nothing is in flight
      if (busy_before) begin
        if (swap_busy == clear_expected) begin
          cycle_errors++;
          check(1'b0, $sformatf("swap busy %0b, expected %0b", swap_busy, !clear_expected));
        end
        if (!swap_busy) busy_clears++;
      end
      busy_before <= swap_busy;
      clear_expected <= swap_busy &&
          ((bxs_block_start && bxs_bank == model_busy_target) ||
           (pipeline_empty && !ingest_block_start));

      // Record each block start with the bank and tiers that ingest samples, and list its passes
      if (ingest_block_start) begin
        int block;
        block = seen_blocks;
        blocks[block].bank = next_bank;
        blocks[block].swap_switch = model_armed;
        blocks[block].swap_history = model_armed && model_armed_history;
        blocks[block].swap_flush = model_armed && model_armed_flush;
        blocks[block].enable = tier_enable;
        blocks[block].tier_flush = model_armed ? model_armed_tier_flush : '0;
        enable_sets_seen[tier_enable]++;
        passes[passes_listed].block = block;
        passes[passes_listed].tier  = 0;
        passes[passes_listed].last  = tier_enable == '0;
        passes_listed++;
        for (int tier = 1; tier <= NUM_TIERS; tier++) begin
          if (tier_enable[tier-1]) begin
            bit stream_start;
            bit switch_start;
            switch_start = model_armed && model_armed_tier_history[tier-1];
            stream_start = blocks[block].restart || !previous_enable[tier-1] || switch_start;
            if (stream_start) begin
              model_tier_history[tier-1] = blocks[block].index / INDEX_W'(tier_factor(tier));
              tier_stream_starts[tier-1]++;
              if (switch_start && !blocks[block].restart && previous_enable[tier-1]) begin
                tier_switch_starts[tier-1]++;
              end
            end
            blocks[block].tier_history[tier-1] = model_tier_history[tier-1];
            blocks[block].tier_position[tier-1] = (tier_passes[tier-1] * tier_length(tier)) %
                (BLOCK_SPECTRA * tier_s1_blocks[tier-1]);
            if (tier_passes[tier-1] != 0 && blocks[block].tier_position[tier-1] == 0) begin
              tier_position_wraps[tier-1]++;
            end
            tier_passes[tier-1]++;
            passes[passes_listed].block = block;
            passes[passes_listed].tier  = tier;
            passes[passes_listed].last  = (tier_enable >> tier) == '0;
            passes_listed++;
          end
        end
        if (block > 0 && blocks[block-1].enable == tier_enable && tier_enable != '0 &&
            !blocks[block].restart) begin
          kept_enables++;
        end
        previous_enable = tier_enable;
        if (model_armed) switch_blocks++;
        model_armed = 1'b0;
        model_armed_history = 1'b0;
        model_armed_flush = 1'b0;
        model_armed_tier_history = '0;
        model_armed_tier_flush = '0;
        seen_blocks++;
      end

      // Accept a swap, merged with one that no block has taken yet
      if (swap_req && swap_busy) ignored_swaps++;
      if (swap_req && !swap_busy) begin
        if (pipeline_empty && !ingest_block_start) idle_swaps++;
        model_busy_target = !next_bank;
        model_armed_history = model_armed_history || swap_history;
        model_armed_flush = model_armed_flush || swap_flush;
        model_armed_tier_history = model_armed_tier_history | swap_tier_history;
        model_armed_tier_flush = model_armed_tier_flush | swap_tier_flush;
        model_armed = 1'b1;
      end

      // A claimed slot must not hold a block that stage 1 may still read
      if (tile.claim) begin
        int slot;
        int owner;
        int block;
        slot  = seen_claims % tm_tiles;
        owner = slot_owner[slot];
        block = seen_claims / TILES_PER_BLOCK;
        check(owner < 0 || owner + 2 < seen_s1_finished, $sformatf(
              "tile slot %0d claimed while block %0d may still be read (stage 1 finished %0d)",
              slot,
              owner,
              seen_s1_finished
              ));
        slot_owner[slot] = block;
        for (int tier = 1; tier <= NUM_TIERS; tier++) begin
          if (blocks[block].enable[tier-1] && seen_claims % tier_factor(tier) == 0) begin
            slot  = seen_tier_claims[tier-1] % tier_tm_tiles[tier-1];
            owner = tier_slot_owner[tier-1][slot];
            check(owner < 0 || owner + 2 * tier_factor(tier) < seen_s1_finished, $sformatf(
                  "tier %0d slot %0d claimed while block %0d may still be read (stage 1 finished %0d)",
                  tier,
                  slot,
                  owner,
                  seen_s1_finished
                  ));
            tier_slot_owner[tier-1][slot] = block;
            seen_tier_claims[tier-1]++;
          end
        end
        seen_claims++;
      end

      // Stage 1 releases the base tiles of block N - 2 and the tier tiles of block N - 2D
      // with the last pass of block N
      if (sb1.done && passes[seen_s1_passes_finished].last) begin
        for (int tier = 1; tier <= NUM_TIERS; tier++) begin
          int old;
          old = seen_s1_finished - 2 * tier_factor(tier);
          if (old >= 0 && blocks[old].enable[tier-1])
            seen_tier_released[tier-1] += tier_tiles(tier);
        end
        seen_s1_finished++;
      end
      if (sb1.done) seen_s1_passes_finished++;
      if (sb2.done && passes[seen_s2_passes_finished].last) seen_s2_finished++;
      if (sb2.done) seen_s2_passes_finished++;
      if (tile.done) seen_tiles_done++;
      // A storm release reaches the boxcar search a cycle later with the block's first index
      if (bxs_span_set != span_expected) begin
        cycle_errors++;
        check(1'b0, $sformatf("span set %0b, expected %0b", bxs_span_set, span_expected));
      end
      if (bxs_span_set && span_expected && bxs_span_index != span_index) begin
        cycle_errors++;
        check(1'b0, $sformatf("span index %0d, expected %0d", bxs_span_index, span_index));
      end
      if (bxs_span_set && span_expected && bxs_span_tier != span_tier) begin
        cycle_errors++;
        check(1'b0, $sformatf("span tier %0d, expected %0d", bxs_span_tier, span_tier));
      end
      if (bxs_span_set) spans_seen++;
      span_expected <= clu_release && clu_release_storm;
      if (clu_release && clu_release_storm) span_index <= blocks[passes[seen_released].block].index;
      if (clu_release && clu_release_storm) span_tier <= TIER_W'(passes[seen_released].tier);

      if (clu_release) begin
        if (passes[seen_released].last) seen_blocks_released++;
        seen_released++;
      end

      // TIER_CTRL.ACTIVE follows the tiers of the latest block started
      if (seen_blocks > 0 && tier_active != blocks[seen_blocks-1].enable && !ingest_block_start) begin
        cycle_errors++;
        check(1'b0, $sformatf(
              "active tiers %b, expected %b", tier_active, blocks[seen_blocks-1].enable));
      end
    end
  end

  // Clear the models and drive the inputs idle, while reset is asserted
  task automatic reset_models();
    passes_listed = 0;
    tier_fault_block_passes = '{0, 0};
    clean_after_block_passes = '{0, 0};
    empty_tier_block_passes = '{0, 0};
    mixed_tier_block_passes = '{0, 0};
    blocks_started = 0;
    claims = 0;
    tiles_done = 0;
    s1_passes_started = 0;
    s1_passes_finished = 0;
    s1_finished = 0;
    s2_passes_started = 0;
    s2_passes_finished = 0;
    s2_finished = 0;
    bxs_started = 0;
    released = 0;
    seen_blocks = 0;
    seen_released = 0;
    seen_blocks_released = 0;
    seen_claims = 0;
    seen_tiles_done = 0;
    seen_s1_finished = 0;
    seen_s2_finished = 0;
    seen_s1_passes_finished = 0;
    seen_s2_passes_finished = 0;
    cycle_errors = 0;
    switch_blocks = 0;
    idle_swaps = 0;
    ignored_swaps = 0;
    busy_clears = 0;
    slow_stage2 = 0;
    s1_waits = 0;
    model_armed = 1'b0;
    model_armed_history = 1'b0;
    model_armed_flush = 1'b0;
    model_armed_tier_history = '0;
    model_armed_tier_flush = '0;
    model_busy_target = 1'b0;
    flush_blocks_seen = 0;
    fault_blocks_seen = 0;
    tile_fault_blocks_seen = 0;
    empty_blocks_seen = '{0, 0};
    table_only_blocks_seen = 0;
    model_history_start = '0;
    previous_enable = '0;
    tier_holds = 0;
    queue_holds = 0;
    spans_seen = 0;
    base_holds = 0;
    kept_enables = 0;
    glitches = 0;
    reports_before_tiles = 0;
    foreach (tier_passes_seen[pass]) tier_passes_seen[pass] = 0;
    foreach (enable_sets_seen[set]) enable_sets_seen[set] = 0;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      tier_claims[tier-1] = 0;
      tier_passes[tier-1] = 0;
      seen_tier_claims[tier-1] = 0;
      seen_tier_released[tier-1] = 0;
      tier_stream_starts[tier-1] = 0;
      tier_switch_starts[tier-1] = 0;
      tier_flush_passes[tier-1] = 0;
      tier_fault_passes[tier-1] = 0;
      tier_empty_passes[tier-1] = 0;
      tier_slot_wraps[tier-1] = 0;
      tier_position_wraps[tier-1] = 0;
      model_tier_history[tier-1] = '0;
      tier_slot_owner[tier-1] = new[tier_tm_tiles[tier-1]];
      foreach (tier_slot_owner[tier-1][slot]) tier_slot_owner[tier-1][slot] = -1;
    end
    slot_owner = new[tm_tiles];
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    foreach (s1_slot_owner[slot]) s1_slot_owner[slot] = -1;
    tiles_in_flight.delete();
    foreach (tier_tiles_in_flight[tier]) tier_tiles_in_flight[tier].delete();
    release_due.delete();
    bxs_due.delete();
    ingest_block_start = 1'b0;
    ingest_block_index = '0;
    tile.claim = 1'b0;
    tier_enable = '0;
    sb1.start = 1'b0;
    sb1.done = 1'b0;
    sb1.fault = '0;
    sb2.start = 1'b0;
    sb2.done = 1'b0;
    sb2.fault = '0;
    swap_req = 1'b0;
    swap_history = 1'b0;
    swap_flush = 1'b0;
    swap_tier_history = '0;
    swap_tier_flush = '0;
  endtask

  // Run the models of the units around the sequencer
  task automatic start_models(int count);
    fork
      ingest_model(count);
      stage1_model();
      stage2_model();
      swap_model();
    join_none
  endtask

  // Reset, run and report
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    pause_percent = 12;

    // With 80 tile slots the descriptor queue fills before the time-major ring
    tm_tiles = seed % 3 == 1 ? 80 : 32 + 8 * $urandom_range(1);

    // Tier 1 gets fewer slots than the specification's minimum, so the corner turn waits for them.
    // The stage-1 rings are far smaller than allowed, because the positions wrap the same way at
    // any size and a short run must wrap them.
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      int least;
      int minimum;
      least = 16 + tier_tiles(tier);
      minimum = 16 + tier_tiles(tier) * (tm_tiles / TILES_PER_BLOCK - 2);
      tier_tm_tiles[tier-1] = tier == 1 ? least : $urandom_range(minimum, least);
      tier_s1_blocks[tier-1] = $urandom_range(3, 1);
    end
    cfg = '0;
    cfg.tm_tiles = RING_POS_W'(tm_tiles);
    cfg.s1_blocks = RING_POS_W'(S1_BLOCKS);
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      cfg.tier_tm_tiles[tier]  = RING_POS_W'(tier_tm_tiles[tier]);
      cfg.tier_s1_blocks[tier] = RING_POS_W'(tier_s1_blocks[tier]);
    end
    $display(
        "sequencer test: seed %0d, %0d blocks, %0d tile slots, %0d stage-1 slots, tier slots %0d %0d %0d, tier stage-1 slots %0d %0d %0d",
        seed, NUM_BLOCKS, tm_tiles, S1_BLOCKS, tier_tm_tiles[0], tier_tm_tiles[1],
        tier_tm_tiles[2], tier_s1_blocks[0], tier_s1_blocks[1], tier_s1_blocks[2]);
    rst_n = 1'b0;
    reset_models();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset while stage 1 runs a tier pass and stage 2 another pass
    start_models(RESET_BLOCKS);
    while (!(s1_passes_started > s1_passes_finished && s1_passes_started > 20 &&
             passes[s1_passes_started-1].tier != 0 && s2_passes_started > s2_passes_finished) &&
           cycle < WATCHDOG_CYCLES / 4) begin
      @(posedge clk);
    end
    check(s1_passes_started > s1_passes_finished && passes[s1_passes_started-1].tier != 0,
          "no reset in a tier pass of stage 1");
    $display("cycle %0d: reset in tier %0d pass of block %0d, %0d passes started by stage 2",
             cycle, passes[s1_passes_started-1].tier, passes[s1_passes_started-1].block,
             s2_passes_started);
    rst_n <= 1'b0;
    disable fork;
    repeat (2) @(posedge clk);
    check(
        !sb1.avail && !sb2.avail && idle && tile.space && !swap_busy && !next_bank &&
          tier_active == '0 && claim_tier_enable == '0 && !bxs_span_set,
        "sequencer outputs in reset");
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      check(claim_tier_pos[tier] == '0, $sformatf("tier %0d slot in reset", tier + 1));
    end
    reset_models();
    @(posedge clk);
    rst_n <= 1'b1;

    // Run the checked blocks from the reset
    start_models(NUM_BLOCKS);
    for (int step = 1; step <= 4; step++) begin
      wait (s2_finished >= step * NUM_BLOCKS / 4 && released == s2_passes_started);
      $display("cycle %0d: %0d blocks in %0d passes released, %0d switch blocks, %0d busy clears",
               cycle, s2_finished, released, switch_blocks, busy_clears);
    end
    repeat (50) @(posedge clk);

    check(s1_finished == NUM_BLOCKS && s2_finished == NUM_BLOCKS && released == passes_listed,
          "not every pass passed every stage");
    check(idle, "not idle at the end");
    check(cycle_errors == 0,
          "idle, space, claim tiers and swap busy followed the pipeline on every cycle");
    check(switch_blocks > 0, "no swap took effect at a block");
    check(idle_swaps > 0, "no swap while idle");
    check(s1_waits > 0, "stage 1 never waited for stage 2");
    check(flush_blocks_seen > 0, "no switch block carried the flush to stage 2");
    check(fault_blocks_seen > 0, "no stage-1 memory fault reached stage 2");
    check(tile_fault_blocks_seen > 0, "no block with a failed tile reached stage 1");
    check(empty_blocks_seen[0] > 0 && empty_blocks_seen[1] > 0, $sformatf(
          "blocks with empty tiles and no failed tile: %0d reached stage 1, %0d stage 2",
          empty_blocks_seen[0],
          empty_blocks_seen[1]
          ));
    check(table_only_blocks_seen > 0, "block 6 with only a table fault was not checked");
    check(tier_holds > 0, "no claim waited for a tier slot alone");
    check(spans_seen > 0, "no storm release reached the boxcar search");
    if (tm_tiles == 80) check(queue_holds > 0, "no claim waited for the descriptor queue");
    check(kept_enables > 0, "no block kept the tiers of the block before");
    check(glitches > 0, "no tier was cleared and set again between two block starts");
    check(reports_before_tiles > 0, "no tier tile was reported before its block's tiles");
    for (int stage = 0; stage < 2; stage++) begin
      check(tier_fault_block_passes[stage] == 1 && clean_after_block_passes[stage] == 1, $sformatf(
            "stage %0d: tier-3 passes of blocks %0d and %0d seen %0d and %0d times, expected once each",
            stage + 1,
            TIER_FAULT_BLOCK,
            CLEAN_AFTER_BLOCK,
            tier_fault_block_passes[stage],
            clean_after_block_passes[stage]
            ));
    end
    for (int stage = 0; stage < 2; stage++) begin
      check(
          empty_tier_block_passes[stage] == NUM_TIERS &&
                mixed_tier_block_passes[stage] == NUM_TIERS,
          $sformatf(
          "stage %0d: tier passes of blocks %0d and %0d seen %0d and %0d times, expected %0d each",
          stage + 1,
          EMPTY_TIER_BLOCK,
          MIXED_TIER_BLOCK,
          empty_tier_block_passes[stage],
          mixed_tier_block_passes[stage],
          NUM_TIERS
          ));
    end
    for (int set = 0; set < 8; set++) begin
      check(enable_sets_seen[set] > 0, $sformatf("no block with tiers %b", NUM_TIERS'(set)));
    end
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      check(tier_passes_seen[tier] > 0, $sformatf("no pass of tier %0d", tier));
      check(tier_stream_starts[tier-1] > 1, $sformatf("tier %0d started its stream once only", tier
            ));
      check(tier_switch_starts[tier-1] > 0, $sformatf(
            "tier %0d never started at a switch block", tier));
      check(tier_flush_passes[tier-1] > 0, $sformatf("no flushed pass of tier %0d", tier));
      check(tier_fault_passes[tier-1] > 0, $sformatf(
            "no pass of tier %0d with a failed tier tile", tier));
      check(tier_empty_passes[tier-1] > 0, $sformatf(
            "no pass of tier %0d with an empty tier tile", tier));
      check(tier_slot_wraps[tier-1] > 0, $sformatf("tier %0d slots did not wrap", tier));
      check(tier_position_wraps[tier-1] > 0, $sformatf(
            "tier %0d stage-1 positions did not wrap", tier));
      $display(
          "tier %0d: %0d passes, %0d stream starts, %0d at a switch block, %0d flushed, %0d with failed tiles, %0d with empty tiles",
          tier, tier_passes_seen[tier], tier_stream_starts[tier-1], tier_switch_starts[tier-1],
          tier_flush_passes[tier-1], tier_fault_passes[tier-1], tier_empty_passes[tier-1]);
    end
    $display("%0d flushed switch blocks, %0d blocks faulted by stage 1", flush_blocks_seen,
             fault_blocks_seen);
    $display("%0d swaps while idle, %0d ignored while busy, %0d slow stage-2 passes", idle_swaps,
             ignored_swaps, slow_stage2);
    $display(
        "%0d cycles held for a tier slot alone, %0d for a base slot, %0d for the descriptor queue",
        tier_holds, base_holds, queue_holds);
    finish_test("sequencer test");
  end

endmodule

// Block sequencer testbench

module tb_chl_seq;
  import chl_pkg::*;

  localparam int NUM_BLOCKS = 90;
  localparam int MAX_BLOCKS = 128;
  localparam int S1_BLOCKS = 36;
  localparam int WATCHDOG_CYCLES = 600_000;

  // One block as the pipeline models see it
  typedef struct {
    logic [INDEX_W-1:0] index;
    logic bank;
    logic restart;
    logic gap;
    logic [BLOCK_SPECTRA-1:0] spectrum_mask;
    logic fault;
    logic [TILES_PER_BLOCK-1:0] tile_fault;
    int tm_tile;
    int tiles_done;
    logic [INDEX_W-1:0] history_start;
    logic swap_switch;
    logic swap_history;
    logic swap_flush;
    logic s1_memory_fault;
  } block_t;

  typedef struct {
    int due;
    int block;
    int tile;
    int tile_pos;
    logic fault;
    int masked;
    logic [TILE_SPECTRA-1:0] spectrum_mask;
  } tile_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  chl_tile_if tile ();
  chl_stage_if sb1 ();
  chl_stage_if sb2 ();

  logic ingest_block_start;
  logic [INDEX_W-1:0] ingest_block_index;
  logic next_bank;
  logic swap_req;
  logic swap_history;
  logic swap_flush;
  logic swap_busy;
  logic bxs_block_start;
  logic bxs_bank;
  logic clu_release;
  logic idle;

  chl_seq #(
      .NUM_CHANNELS(256),
      .NUM_COARSE  (8)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tile(tile),
      .sb1_stage(sb1),
      .sb2_stage(sb2),
      .ingest_block_start(ingest_block_start),
      .ingest_block_index(ingest_block_index),
      .next_bank(next_bank),
      .swap_req(swap_req),
      .swap_history(swap_history),
      .swap_flush(swap_flush),
      .swap_busy(swap_busy),
      .bxs_block_start(bxs_block_start),
      .bxs_bank(bxs_bank),
      .clu_release(clu_release),
      .clu_release_storm(1'b0),
      .clu_release_index('0),
      .bxs_span_set(),
      .bxs_span_index(),
      .idle(idle)
  );

  int seed;
  int cycle;
  `include "chl_tb_results.svh"
  int tm_tiles;

  block_t blocks[MAX_BLOCKS];
  int blocks_started;
  int claims;
  int tiles_done;
  int s1_started;
  int s1_finished;
  int s2_started;
  int s2_finished;
  int bxs_started;
  int released;
  int slot_owner[];
  int s1_slot_owner[S1_BLOCKS];
  tile_t tiles_in_flight[$];
  int release_due[$];
  int bxs_due[$];

  // Swap model
  logic model_armed;
  logic model_armed_history;
  logic model_armed_flush;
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
  int table_only_blocks_seen;
  logic [INDEX_W-1:0] model_history_start;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display(
          "FAIL: watchdog after %0d cycles: %0d blocks started, %0d through stage 1, %0d through stage 2, %0d released",
          cycle, blocks_started, s1_finished, s2_finished, released);
      stop_at_watchdog();
    end
  end

  // Ingest and corner turn: start blocks, claim slots, fill tiles
  initial begin
    logic [INDEX_W-1:0] index;
    ingest_block_start = 1'b0;
    ingest_block_index = '0;
    tile.claim = 1'b0;
    @(posedge rst_n);
    repeat (3) @(posedge clk);
    index = INDEX_W'($urandom_range(5000)) * BLOCK_SPECTRA;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      logic restart;

      // Pause now and then so that the pipeline drains
      if ($urandom_range(99) < pause_percent) begin
        int pause;
        pause = $urandom_range(6000, 500);
        repeat (pause) @(posedge clk);
      end

      restart = block == 0 || $urandom_range(9) == 0;
      if (restart && block != 0) index = INDEX_W'($urandom) * BLOCK_SPECTRA;
      blocks[block].index = index;
      blocks[block].restart = restart;
      blocks[block].gap = 1'b0;
      blocks[block].fault = 1'b0;
      blocks[block].tile_fault = '0;
      blocks[block].s1_memory_fault = 1'b0;
      blocks[block].tiles_done = 0;
      ingest_block_start <= 1'b1;
      ingest_block_index <= index;
      blocks_started++;
      @(posedge clk);
      ingest_block_start <= 1'b0;

      for (int tile_number = 0; tile_number < TILES_PER_BLOCK; tile_number++) begin
        tile_t entry;
        repeat ($urandom_range(60, 4)) @(posedge clk);
        while (!tile.space) @(posedge clk);
        tile.claim <= 1'b1;
        entry.block = block;
        entry.tile = tile_number;
        entry.tile_pos = claims % tm_tiles;
        entry.fault = !(block inside {[5 : 7]}) && $urandom_range(29) == 0;
        case ($urandom_range(
            19
        ))
          0: entry.spectrum_mask = '1;
          1, 2: entry.spectrum_mask = TILE_SPECTRA'($urandom);
          default: entry.spectrum_mask = '0;
        endcase
        entry.masked = $countones(entry.spectrum_mask);
        blocks[block].spectrum_mask[tile_number*TILE_SPECTRA+:TILE_SPECTRA] = entry.spectrum_mask;
        if (tile_number == 0) blocks[block].tm_tile = entry.tile_pos;
        if (entry.fault) blocks[block].fault = 1'b1;
        blocks[block].tile_fault[tile_number] = entry.fault;
        if (entry.masked != 0) blocks[block].gap = 1'b1;
        entry.due = cycle + $urandom_range(200, 10);
        if (tiles_in_flight.size() != 0 && entry.due < tiles_in_flight[$].due) begin
          entry.due = tiles_in_flight[$].due + 1;
        end
        tiles_in_flight.push_back(entry);
        claims++;
        @(posedge clk);
        tile.claim <= 1'b0;
      end
      index = index + INDEX_W'(BLOCK_SPECTRA);
    end
  end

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

  function automatic string desc_text(blk_desc_t desc);
    return $sformatf(
        "index %0d H %0d bank %0b restart %0b gap %0b fault %0b tiles %b flush %0b tm_tile %0d s1_block %0d mask %h",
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
        desc.spectrum_mask
    );
  endfunction

  // Stage 2 also sees the memory errors that stage 1 reported for the block
  function automatic bit desc_matches(blk_desc_t desc, int block, bit stage2);
    logic fault;
    fault = blocks[block].fault || (stage2 && blocks[block].s1_memory_fault);
    return desc.index == blocks[block].index && desc.history_start == blocks[block].history_start &&
        desc.bank == blocks[block].bank && desc.restart == blocks[block].restart &&
        desc.gap == blocks[block].gap && desc.fault == fault &&
        desc.tile_fault == blocks[block].tile_fault &&
        desc.flush == blocks[block].swap_flush &&
        desc.tm_tile == RING_POS_W'(blocks[block].tm_tile) &&
        desc.s1_block == RING_POS_W'(block % S1_BLOCKS) &&
        desc.spectrum_mask == blocks[block].spectrum_mask;
  endfunction

  // Stage 1 model
  initial begin
    sb1.start = 1'b0;
    sb1.done  = 1'b0;
    sb1.fault = '0;
    @(posedge rst_n);
    forever begin
      int block;
      int previous;
      int waited;
      repeat ($urandom_range(20)) @(posedge clk);
      waited = 0;
      do begin
        @(posedge clk);
        block = s1_started;
        previous = block - S1_BLOCKS;

        // The block is ready when its tiles are in and stage 2 is done with the old slot
        if (block < blocks_started && blocks[block].tiles_done == TILES_PER_BLOCK &&
            s2_finished > previous + S2_REACH_BLOCKS - 1 && !sb1.avail) begin
          waited++;
        end
        if (block < blocks_started && blocks[block].tiles_done == TILES_PER_BLOCK &&
            s2_finished <= previous + S2_REACH_BLOCKS - 1) begin
          s1_waits++;
        end
        if (waited == 3) check(1'b0, $sformatf("stage 1 not offered block %0d", block));
      end while (!sb1.avail);
      check(block < blocks_started && blocks[block].tiles_done == TILES_PER_BLOCK, $sformatf(
            "stage 1 offered block %0d before its tiles", block));
      check(s2_finished > previous + S2_REACH_BLOCKS - 1, $sformatf(
            "stage 1 offered block %0d over slot of block %0d, stage 2 finished %0d",
            block,
            previous,
            s2_finished
            ));
      if ($countones(blocks[block].tile_fault) > 0) tile_fault_blocks_seen++;
      check(desc_matches(sb1.desc, block, 1'b0), $sformatf(
            "stage 1 block %0d descriptor: %s", block, desc_text(sb1.desc)));
      sb1.start <= 1'b1;
      s1_started++;
      s1_slot_owner[block%S1_BLOCKS] = block;
      @(posedge clk);
      sb1.start <= 1'b0;
      repeat ($urandom_range(300, 5)) @(posedge clk);

      // Report faults with done: fixed ones on blocks without tile faults, then random ones
      begin
        logic [FAULT_W-1:0] fault;
        fault = '0;
        case (block)
          5: fault[FAULT_RRESP] = 1'b1;
          6: fault[FAULT_TABLE] = 1'b1;
          7: fault[FAULT_BRESP] = 1'b1;
          default: begin
            if ($urandom_range(7) == 0) fault[FAULT_RRESP] = 1'b1;
            if ($urandom_range(7) == 0) fault[FAULT_BRESP] = 1'b1;
            if ($urandom_range(5) == 0) fault[FAULT_TABLE] = 1'b1;
          end
        endcase
        blocks[block].s1_memory_fault = fault[FAULT_RRESP] || fault[FAULT_BRESP];
        sb1.fault <= fault;
      end
      sb1.done <= 1'b1;
      s1_finished++;
      @(posedge clk);
      sb1.done  <= 1'b0;
      sb1.fault <= '0;
    end
  end

  // Stage 2 model
  initial begin
    sb2.start = 1'b0;
    sb2.done  = 1'b0;
    sb2.fault = '0;
    @(posedge rst_n);
    forever begin
      int block;
      int duration;
      int waited;
      bit window_ok;
      repeat ($urandom_range(20)) @(posedge clk);
      waited = 0;
      do begin
        @(posedge clk);
        block = s2_started;
        if (block < s1_finished && !sb2.avail) waited++;
        if (waited == 3) check(1'b0, $sformatf("stage 2 not offered block %0d", block));
      end while (!sb2.avail);
      check(block < s1_finished, $sformatf(
            "stage 2 offered block %0d before stage 1 finished it", block));
      check(desc_matches(sb2.desc, block, 1'b1), $sformatf(
            "stage 2 block %0d descriptor: %s", block, desc_text(sb2.desc)));
      if (sb2.desc.flush) flush_blocks_seen++;
      if (blocks[block].s1_memory_fault && !blocks[block].fault) fault_blocks_seen++;
      if (block == 6 && !blocks[block].fault) table_only_blocks_seen++;

      // Every stage-1 slot in the window must still hold its block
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
      s2_started++;
      bxs_due.push_back(cycle + $urandom_range(10, 2));
      @(posedge clk);
      sb2.start <= 1'b0;
      duration = $urandom_range(7) == 0 ? $urandom_range(5000, 2000) : $urandom_range(200, 5);
      if (duration >= 2000) slow_stage2++;
      repeat (duration) @(posedge clk);

      // Keep the window slots owned until the block is done
      window_ok = 1'b1;
      for (int back = 0; back < S2_REACH_BLOCKS; back++) begin
        if (block - back >= 0 && s1_slot_owner[(block-back)%S1_BLOCKS] != block - back) begin
          window_ok = 1'b0;
        end
      end
      check(window_ok, $sformatf("stage 2 block %0d window overwritten while read", block));
      sb2.done <= 1'b1;
      s2_finished++;
      release_due.push_back(cycle + $urandom_range(400, 20));
      @(posedge clk);
      sb2.done <= 1'b0;
    end
  end

  // Boxcar search start and clustering release
  always @(posedge clk) begin
    if (!rst_n) begin
      bxs_block_start <= 1'b0;
      bxs_bank <= 1'b0;
      clu_release <= 1'b0;
    end else begin
      bxs_block_start <= 1'b0;
      clu_release <= 1'b0;
      if (bxs_due.size() != 0 && bxs_due[0] <= cycle) begin
        void'(bxs_due.pop_front());
        bxs_block_start <= 1'b1;
        bxs_bank <= blocks[bxs_started].bank;
        bxs_started++;
      end
      if (release_due.size() != 0 && release_due[0] <= cycle && released < bxs_started) begin
        void'(release_due.pop_front());
        clu_release <= 1'b1;
        released++;
      end
    end
  end

  // Register file: swap requests, some of them while busy. The first one flushes without a new
  // history start.
  initial begin
    int request;
    swap_req = 1'b0;
    swap_history = 1'b0;
    swap_flush = 1'b0;
    request = 0;
    @(posedge rst_n);
    forever begin
      repeat ($urandom_range(5000, 200)) @(posedge clk);
      swap_req <= 1'b1;
      swap_history <= request != 0 && $urandom_range(1) == 0;
      swap_flush <= request == 0 || $urandom_range(2) == 0;
      request++;
      @(posedge clk);
      swap_req <= 1'b0;
      swap_history <= 1'b0;
      swap_flush <= 1'b0;
    end
  end

  // Monitor the sequencer ports in one place, checking before counting
  int   seen_blocks;
  int   seen_released;
  int   seen_claims;
  int   seen_tiles_done;
  int   seen_s1_finished;
  int   cycle_errors;
  logic busy_before;
  logic clear_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_before <= 1'b0;
      clear_expected <= 1'b0;
    end else begin
      bit pipeline_empty;
      pipeline_empty = seen_blocks == seen_released && seen_claims == seen_tiles_done;
      if (idle != pipeline_empty) begin
        cycle_errors++;
        check(1'b0, $sformatf(
              "idle %0b with %0d blocks started, %0d released, %0d claims, %0d tiles done",
              idle,
              seen_blocks,
              seen_released,
              seen_claims,
              seen_tiles_done
              ));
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

      // Record each block start with the bank that ingest samples
      if (ingest_block_start) begin
        blocks[seen_blocks].bank = next_bank;
        blocks[seen_blocks].swap_switch = model_armed;
        blocks[seen_blocks].swap_history = model_armed && model_armed_history;
        blocks[seen_blocks].swap_flush = model_armed && model_armed_flush;
        if (model_armed) switch_blocks++;
        model_armed = 1'b0;
        model_armed_history = 1'b0;
        model_armed_flush = 1'b0;
        seen_blocks++;
      end

      // Accept a swap, merged with one that no block has taken yet
      if (swap_req && swap_busy) ignored_swaps++;
      if (swap_req && !swap_busy) begin
        if (pipeline_empty && !ingest_block_start) idle_swaps++;
        model_busy_target = !next_bank;
        model_armed_history = model_armed_history || swap_history;
        model_armed_flush = model_armed_flush || swap_flush;
        model_armed = 1'b1;
      end

      // A claimed slot must not hold a block that stage 1 may still read
      if (tile.claim) begin
        int slot;
        int owner;
        slot  = seen_claims % tm_tiles;
        owner = slot_owner[slot];
        check(owner < 0 || owner + 2 < seen_s1_finished, $sformatf(
              "tile slot %0d claimed while block %0d may still be read (stage 1 finished %0d)",
              slot,
              owner,
              seen_s1_finished
              ));
        slot_owner[slot] = seen_blocks - 1;
        seen_claims++;
      end

      if (tile.done) seen_tiles_done++;
      if (clu_release) seen_released++;
      if (sb1.done) seen_s1_finished++;
    end
  end

  // Reset, run and report
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    blocks_started = 0;
    claims = 0;
    tiles_done = 0;
    s1_started = 0;
    s1_finished = 0;
    s2_started = 0;
    s2_finished = 0;
    bxs_started = 0;
    released = 0;
    seen_blocks = 0;
    seen_released = 0;
    seen_claims = 0;
    seen_tiles_done = 0;
    seen_s1_finished = 0;
    cycle_errors = 0;
    switch_blocks = 0;
    idle_swaps = 0;
    ignored_swaps = 0;
    busy_clears = 0;
    slow_stage2 = 0;
    s1_waits = 0;
    pause_percent = 15;
    model_armed = 1'b0;
    model_armed_history = 1'b0;
    model_armed_flush = 1'b0;
    model_busy_target = 1'b0;
    flush_blocks_seen = 0;
    fault_blocks_seen = 0;
    tile_fault_blocks_seen = 0;
    table_only_blocks_seen = 0;
    model_history_start = '0;
    tm_tiles = 24 + 8 * $urandom_range(2);
    slot_owner = new[tm_tiles];
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    foreach (s1_slot_owner[slot]) s1_slot_owner[slot] = -1;
    cfg = '0;
    cfg.tm_tiles = RING_POS_W'(tm_tiles);
    cfg.s1_blocks = RING_POS_W'(S1_BLOCKS);
    $display("sequencer test: seed %0d, %0d blocks, %0d tile slots, %0d stage-1 slots", seed,
             NUM_BLOCKS, tm_tiles, S1_BLOCKS);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int step = 1; step <= 3; step++) begin
      wait (released >= step * NUM_BLOCKS / 3);
      $display("cycle %0d: %0d blocks released, %0d switch blocks, %0d busy clears", cycle,
               released, switch_blocks, busy_clears);
    end
    repeat (50) @(posedge clk);

    check(s1_finished == NUM_BLOCKS && s2_finished == NUM_BLOCKS && released == NUM_BLOCKS,
          "not every block passed every stage");
    check(idle, "not idle at the end");
    check(cycle_errors == 0, "idle and swap busy followed the pipeline on every cycle");
    check(switch_blocks > 0, "no swap took effect at a block");
    check(idle_swaps > 0, "no swap while idle");
    check(s1_waits > 0, "stage 1 never waited for stage 2");
    check(flush_blocks_seen > 0, "no switch block carried the flush to stage 2");
    check(fault_blocks_seen > 0, "no stage-1 memory fault reached stage 2");
    check(tile_fault_blocks_seen > 0, "no block with a failed tile reached stage 1");
    check(table_only_blocks_seen > 0, "block 6 with only a table fault was not checked");
    $display("%0d flushed switch blocks, %0d blocks faulted by stage 1", flush_blocks_seen,
             fault_blocks_seen);
    $display("%0d swaps while idle, %0d ignored while busy, %0d slow stage-2 blocks", idle_swaps,
             ignored_swaps, slow_stage2);
    finish_test("sequencer test");
  end

endmodule

// Corner turn testbench

module tb_chl_ctt #(
    parameter int NUM_CHANNELS = 256,
    parameter int NUM_TILES = 48
);
  import chl_pkg::*;

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int BURST_MAX = 8;
  localparam int RUN_BEATS = 8;
  // The tier unit queues 16 lines and asks for a burst of 8
  localparam int TIER_QUEUE_LINES = 16;
  localparam int TIER_BURST_LINES = 8;
  localparam int WATCHDOG_CYCLES = 600_000 * (NUM_CHANNELS / 256);
  localparam int BEAT_COUNT_W = $clog2(NUM_CHANNELS) + 1;
  localparam logic [BEAT_COUNT_W-1:0] LAST_CHANNEL = BEAT_COUNT_W'(NUM_CHANNELS - 1);
  localparam logic [BEAT_COUNT_W-1:0] ALIGN_CHANNEL = BEAT_COUNT_W'(NUM_CHANNELS - 2);
  // Before the reset: a block cut short by fill tiles, a restart, then aligned hand-offs
  localparam int FILL_FIRST = 10;
  localparam int RESTART_TILE = 16;
  localparam int MEET_TILE = 17;
  localparam int RESET_TILE = 20;
  // Empty tiles after the checked run: behind a written tile, for the rate, and with tiers
  localparam int FILL_RUN_TILES = 8;
  localparam int FILL_RATE_TILES = 16;
  localparam int FILL_TIER_TILES = 8;
  // About one fill per cycle: at most one stalled cycle per eight fills, and a few per run
  localparam int FILL_RATE_SLACK = 8;
  // The claim of an empty tile with tiers starts the readout, which offers the empty beat from a
  // register in the next cycle, and the half is released in the cycle the beat is taken. The
  // claim-to-release span is therefore one cycle plus the cycles the tier unit holds the beat.
  localparam int EMPTY_RELEASE_CYCLES = 1;
  // Blocks of mixed empty and written tiles (a set bit is an empty tile), and whole empty blocks
  localparam logic [TILES_PER_BLOCK-1:0] MIXED_FILLS = 8'b1101_0110;
  localparam logic [TILES_PER_BLOCK-1:0] MIXED_FILLS_LEAD = 8'b0110_1011;
  localparam logic [TILES_PER_BLOCK-1:0] ALL_FILLS = '1;
  // Tier choices of a tile: random tiers, none, at least one
  localparam int TIERS_ANY = 0;
  localparam int TIERS_NONE = 1;
  localparam int TIERS_SOME = 2;
  localparam int PHASE_TIMEOUT = 40_000 * (NUM_CHANNELS / 256);

  // Expected content of one tile, written from the interface specification
  class tile_record;
    logic [NORM_W-1:0] sample[TILE_SPECTRA][NUM_CHANNELS];
    logic [TILE_SPECTRA-1:0] spectrum_mask;
    logic [NUM_CHANNELS-1:0] tile_mask;
    logic [INDEX_W-1:0] index;
    logic restart;
    logic bank;
    int masked;
    int tile_pos;
    logic fault;
    int acked;
    logic [NUM_TIERS-1:0] tier_enable;
    logic [RING_POS_W-1:0] tier_pos[NUM_TIERS];
    bit tier_stream;
    int tier_choice;

    // A tile of 32 masked spectra is empty and writes no time-major run
    function bit empty();
      return spectrum_mask == '1;
    endfunction

    function logic [AXI_DATA_W-1:0] beat(int channel);
      logic [AXI_DATA_W-1:0] value;
      value = '0;
      for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
        if (!spectrum_mask[spectrum] && !tile_mask[channel]) begin
          value[spectrum*NORM_W+:NORM_W] = sample[spectrum][channel];
        end
      end
      return value;
    endfunction
  endclass

  typedef struct {
    int due;
    logic [TAG_W-1:0] tag;
    int beats;
    logic error;
    tile_record record;
  } ack_entry_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events;

  chl_norm_if norm ();
  chl_mem_wr_if wr ();
  chl_tile_if tile ();
  chl_tier_beat_if tier_beat ();

  logic [NUM_TIERS-1:0] claim_tier_enable;
  logic [RING_POS_W-1:0] claim_tier_pos[NUM_TIERS];

  chl_ctt #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .norm_in(norm),
      .tm_wr(wr),
      .tile(tile),
      .claim_tier_enable(claim_tier_enable),
      .claim_tier_pos(claim_tier_pos),
      .tier_beat(tier_beat),
      .events(events)
  );

  int seed;
  int cycle;
  `include "chl_tb_results.svh"
  int phase;
  int gap_percent;
  int ready_percent;
  int tier_ready_percent;
  int tier_beats;
  int tier_stalls;
  int tier_first;
  int base_first;
  int base_total;
  int tier_total;
  int tier_model;
  int full_rate;
  int tier_lines;
  int tier_burst_left;
  int tier_bursts;
  int tier_full_cycles;
  bit tier_withhold;
  bit withhold_phase;
  int withhold_stretches;
  int withhold_cycles;
  int run_left;
  bit stray_run;
  int stray_runs;
  int empty_flag_errors;
  int stray_tier_tiles;
  int fill_only;
  bit tier_fills_sent;
  logic [TAG_W-1:0] stray_tag;
  int runs;
  int claim_cycle;
  int claim_gap;
  int readout_tiles;
  int readout_sum;
  int readout_min;
  int readout_max;
  tile_record tier_queue[$];
  tile_record tier_current;
  int tier_beat_number;
  int tier_errors;
  int space_percent;
  int tm_tiles;
  int tiles_sent;
  int tiles_done;
  int stalled_cycles;
  int idle_read_cycles;
  int claims;
  int tiles_done_before_reset;
  int write_meets;
  int first_write_meets;
  int reset_meets;
  bit first_write_q;
  bit reset_armed;
  int ack_delay_min;
  int ack_delay_max;
  int tier_enable_mode;
  int skip_span_max;
  logic [NUM_TIERS-1:0] tier_unit_enable;
  int tile_count;
  int runs_expected;
  int tier_beats_expected;
  int empty_claims;
  int empty_done;
  int empty_tier_tiles;
  int empty_beats;
  int empty_beat_waits;
  int empty_zero_beats;
  int empty_release_errors;
  int empty_release_max;
  int empty_held_beats;
  int fill_stalls;
  int fill_sent;
  int fill_cycles;
  bit fill_timing;

  tile_record read_queue[$];
  tile_record base_queue[$];
  tile_record release_queue[$];
  tile_record done_queue[$];
  tile_record current;
  int beat_number;
  int burst_left;
  int burst_beats;
  int data_errors;
  ack_entry_t acks[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles, %0d of %0d tiles done", cycle, tiles_done,
               NUM_TILES);
      stop_at_watchdog();
    end
  end

  // Send one normalizer beat, holding it until it is taken. An aligned beat is offered in the
  // cycle in which the readout issues its last-but-one read, so it is written to the free half
  // in the cycle of the last read of the full one.
  task automatic send(norm_beat_t beat, bit aligned = 1'b0);
    if (aligned) begin
      norm.valid <= 1'b0;
      do @(negedge clk); while (!(dut.read_issue && dut.read_channel == ALIGN_CHANNEL));
      check(norm.ready, "aligned beat meets a full half");
      norm.valid <= 1'b1;
      norm.beat  <= beat;
      @(posedge clk);
      return;
    end
    if ($urandom_range(99) < gap_percent) begin
      norm.valid <= 1'b0;
      do @(posedge clk); while ($urandom_range(99) < gap_percent);
    end
    norm.valid <= 1'b1;
    norm.beat  <= beat;
    do @(posedge clk); while (!norm.ready);
  endtask

  // Drive one tile of spectra and record what it must read back as. A fill tile, as sent to
  // complete a block before a restart, has fill markers and flagged groups at the last spectrum.
  task automatic send_tile(tile_record record, bit fill_only, bit aligned);
    norm_beat_t beat;
    for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
      int kind;
      beat = '0;
      beat.index = record.index + INDEX_W'(spectrum);
      beat.restart = record.restart && spectrum == 0;
      beat.bank = record.bank;
      kind = fill_only ? 0 : $urandom_range(15);
      // Open an aligned tile with groups, so that its first beat writes the banks
      if (aligned && spectrum == 0 && kind == 0) kind = 1;

      // Fill marker, at the last spectrum sometimes sent as flagged groups instead
      if (kind == 0 && !(spectrum == TILE_SPECTRA - 1 && (fill_only || $urandom_range(
              1
          ) == 0))) begin
        beat.kind = NORM_FILL;
        record.spectrum_mask[spectrum] = 1'b1;
        send(beat, aligned && spectrum == 0);
        continue;
      end

      for (int group = 0; group < NUM_GROUPS; group++) begin
        beat.kind = NORM_GROUP;
        beat.group = GROUP_W'(group);
        beat.tile_mask = '0;
        for (int lane = 0; lane < GROUP_CHANNELS; lane++) begin
          int channel;
          channel = group * GROUP_CHANNELS + lane;
          beat.data[lane*NORM_W+:NORM_W] = kind == 0 ? '0 : NORM_W'($urandom);
          record.sample[spectrum][channel] = beat.data[lane*NORM_W+:NORM_W];
          if ((spectrum == TILE_SPECTRA - 1 && $urandom_range(
                  9
              ) == 0) || $urandom_range(
                  199
              ) == 0) begin
            beat.tile_mask[lane] = 1'b1;
            record.tile_mask[channel] = 1'b1;
          end
        end
        send(beat, aligned && spectrum == 0 && group == 0);
        if (aligned && reset_armed) return;
      end

      beat.kind = NORM_END;
      beat.group = '0;
      beat.data = '0;
      beat.tile_mask = '0;
      beat.spectrum_mask = kind == 0 || $urandom_range(9) == 0;
      record.spectrum_mask[spectrum] = beat.spectrum_mask;
      send(beat);
    end
    for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
      if (record.spectrum_mask[spectrum]) record.masked++;
    end
  endtask

  // Set the producer's gaps and the ready and space rates, in percent of cycles
  task automatic set_pacing(int gap, int ready, int tier_ready, int space);
    gap_percent = gap;
    ready_percent = ready;
    tier_ready_percent = tier_ready;
    space_percent = space;
  endtask

  // Pick the pacing of producer, memory and tile space
  task automatic set_phase(int tile_number);
    phase = (tile_number / 6) % 4;
    withhold_phase = phase == 1 || phase == 3;
    case (phase)
      0: set_pacing(0, 15, 100, 100);
      1: set_pacing(60, 100, 20, 100);
      2: set_pacing(5, 60, 60, 40);
      default: set_pacing(20, 80, 90, 90);
    endcase
    if (full_rate != 0) begin
      ready_percent = 100;
      tier_ready_percent = 100;
      space_percent = 100;
    end
  endtask

  // Send tiles, numbered from the last reset. With reset_at set, the first beat of that tile
  // is aligned and reset is asserted in the cycle in which it is written.
  task automatic produce(int count, int reset_at);
    logic [INDEX_W-1:0] index;
    logic restart;
    logic bank;
    index = INDEX_W'($urandom_range(1000)) * BLOCK_SPECTRA;
    restart = 1'b1;
    bank = 1'b0;
    for (int tile_number = 0; tile_number < count; tile_number++) begin
      tile_record record;
      bit fill_only;
      bit aligned;
      set_phase(tile_number);
      if (tile_number % TILES_PER_BLOCK == 0 && tile_number > 0) begin
        restart = $urandom_range(3) == 0 || (reset_at >= 0 && tile_number == RESTART_TILE);
        if (restart) index = INDEX_W'($urandom) * BLOCK_SPECTRA;
        if ($urandom_range(3) == 0) bank = !bank;
      end
      fill_only = reset_at >= 0 && tile_number >= FILL_FIRST && tile_number < RESTART_TILE;
      aligned = reset_at >= 0 && (tile_number == MEET_TILE || tile_number == reset_at);
      reset_armed = tile_number == reset_at;
      if (aligned) begin
        set_pacing(0, 100, 100, 100);
        withhold_phase = 1'b0;
      end
      record = queue_record(index, restart && tile_number % TILES_PER_BLOCK == 0, bank,
                            tier_enable_mode);
      send_tile(record, fill_only, aligned);
      if (reset_armed) begin
        rst_n <= 1'b0;
        norm.valid <= 1'b0;
        $display("cycle %0d: reset with tile %0d in flight, %0d tiles done", cycle, tile_number,
                 tiles_done);
        return;
      end
      tiles_sent++;
      tile_count++;
      if (tile_number % 8 == 7) begin
        $display("cycle %0d: %0d tiles sent, %0d done, phase %0d", cycle, tiles_sent, tiles_done,
                 phase);
      end
      index = index + TILE_SPECTRA;
    end
    norm.valid <= 1'b0;
  endtask

  // Queue the record of the next tile, with its ring slot and no mask yet
  function automatic tile_record queue_record(logic [INDEX_W-1:0] index, logic restart, logic bank,
                                              int tier_choice);
    tile_record record;
    record = new();
    record.index = index;
    record.restart = restart;
    record.bank = bank;
    record.spectrum_mask = '0;
    record.tile_mask = '0;
    record.masked = 0;
    record.tile_pos = tile_count % tm_tiles;
    record.fault = 1'b0;
    record.acked = 0;
    record.tier_choice = tier_choice;
    read_queue.push_back(record);
    return record;
  endfunction

  // Send a run of tiles from the first tile of a block, fill tiles from fill_from up to fill_to
  task automatic produce_tiles(int count, int fill_from, int fill_to, int tier_choice);
    logic [INDEX_W-1:0] index;
    index = INDEX_W'($urandom_range(1000)) * BLOCK_SPECTRA;
    for (int tile_number = 0; tile_number < count; tile_number++) begin
      tile_record record;
      record = queue_record(index, tile_number == 0, 1'b0, tier_choice);
      send_tile(record, tile_number >= fill_from && tile_number < fill_to, 1'b0);
      tile_count++;
      index = index + TILE_SPECTRA;
    end
    norm.valid <= 1'b0;
  endtask

  // Send one block of tiles, empty where fills has a bit set. The first tile takes the tiers of
  // first_choice and the others those of rest_choice.
  task automatic produce_block(logic [TILES_PER_BLOCK-1:0] fills, int first_choice,
                               int rest_choice);
    logic [INDEX_W-1:0] index;
    index = INDEX_W'($urandom_range(1000)) * BLOCK_SPECTRA;
    for (int tile_number = 0; tile_number < TILES_PER_BLOCK; tile_number++) begin
      tile_record record;
      record = queue_record(index, tile_number == 0, 1'b0,
                            tile_number == 0 ? first_choice : rest_choice);
      send_tile(record, fills[tile_number], 1'b0);
      tile_count++;
      index = index + TILE_SPECTRA;
    end
    norm.valid <= 1'b0;
  endtask

  // Check the runs, tier readouts and done flags of empty tiles since the last check
  function automatic void check_empty_tiles(string what);
    check(stray_runs == 0, $sformatf("%s: %0d time-major runs of empty tiles", what, stray_runs));
    check(empty_zero_beats == 0, $sformatf(
          "%s: %0d zero beats of empty tiles to the tier unit", what, empty_zero_beats));
    check(empty_release_errors == 0, $sformatf(
          "%s: %0d empty tiles with tiers released over %0d cycle after the claim, beside the cycles held",
          what,
          empty_release_errors,
          EMPTY_RELEASE_CYCLES
          ));
    check(stray_tier_tiles == 0, $sformatf(
          "%s: %0d tiles read out to the tier unit without tiers", what, stray_tier_tiles));
    check(empty_flag_errors == 0, $sformatf(
          "%s: %0d tiles done with the wrong empty flag", what, empty_flag_errors));
    stray_runs = 0;
    stray_tier_tiles = 0;
    empty_flag_errors = 0;
    empty_zero_beats = 0;
    empty_release_errors = 0;
  endfunction

  // Wait until every tile sent since the reset is done and its half released, or fail after a
  // bounded time. An empty tile is done before the tier unit takes its beat.
  task automatic wait_done(string what);
    int start;
    start = cycle;
    while ((tiles_done < tiles_done_before_reset + tile_count || release_queue.size() != 0) &&
           cycle - start < PHASE_TIMEOUT) begin
      @(posedge clk);
    end
    check(tiles_done == tiles_done_before_reset + tile_count && release_queue.size() == 0,
          $sformatf(
          "%s: %0d of %0d tiles done and %0d not released after %0d cycles",
          what,
          tiles_done - tiles_done_before_reset,
          tile_count,
          release_queue.size(),
          cycle - start
          ));
  endtask

  // Count writes of one half in the cycle of the last read of the other
  always @(posedge clk) begin
    first_write_q <= dut.in_group && dut.in_spectrum == '0 && norm.beat.group == '0;
    if (dut.wr_en != '0 && dut.read_issue && dut.read_channel == LAST_CHANNEL) begin
      write_meets++;
      if (first_write_q) begin
        first_write_meets++;
        if (!rst_n) reset_meets++;
      end
    end
  end

  // Tile space and claim accounting. The tiers and tier slots that the sequencer offers change
  // every cycle, and the tile takes those of its claim cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      tile.space <= 1'b0;
      tier_unit_enable = '0;
      claim_tier_enable <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) claim_tier_pos[tier] <= '0;
    end else begin
      tile.space <= $urandom_range(99) < space_percent;
      case (read_queue.size() != 0 ? read_queue[0].tier_choice : tier_enable_mode)
        TIERS_NONE: claim_tier_enable <= '0;
        TIERS_SOME: claim_tier_enable <= NUM_TIERS'($urandom_range(2 ** NUM_TIERS - 1, 1));
        default: claim_tier_enable <= NUM_TIERS'($urandom);
      endcase
      for (int tier = 0; tier < NUM_TIERS; tier++) claim_tier_pos[tier] <= RING_POS_W'($urandom);
      if (tile.claim) begin
        check(read_queue.size() != 0, "claim without a finished tile");
        if (read_queue.size() != 0) begin
          tile_record record;
          record = read_queue.pop_front();
          record.tier_enable = claim_tier_enable;
          record.tier_pos = claim_tier_pos;

          // The tier unit keeps the tiers of the first tile of a block for the whole block, so an
          // empty tile goes to it unless neither the tile nor its block has a tier
          record.tier_stream = !record.empty() || claim_tier_enable != '0 || tier_unit_enable != '0;
          if (record.tier_stream && record.index[BLOCK_W-1:TILE_W] == '0) begin
            tier_unit_enable = claim_tier_enable;
          end
          if (record.tier_stream) begin
            tier_queue.push_back(record);
            tier_beats_expected += record.empty() ? 1 : NUM_CHANNELS;
          end
          release_queue.push_back(record);
          if (record.empty()) begin
            empty_claims++;
            if (record.tier_stream) empty_tier_tiles++;
          end else begin
            base_queue.push_back(record);
            runs_expected += NUM_CHANNELS / RUN_BEATS;
          end
          done_queue.push_back(record);
        end
        claims++;
        claim_gap = cycle - claim_cycle;
        claim_cycle = cycle;
        empty_beat_waits = 0;
      end
      if (norm.valid && !norm.ready) stalled_cycles++;
      if (fill_timing && norm.valid && !norm.ready) fill_stalls++;
      if (fill_timing && norm.valid && norm.ready) fill_sent++;
      if (dut.read_state == 0 && !dut.half_full[dut.read_half]) idle_read_cycles++;
    end
  end

  // Time the readout of each tile from its claim until both sides took its last beat
  always @(posedge clk) begin
    if (rst_n && dut.half_release) begin
      int span;
      tile_record record;
      span = cycle - claim_cycle;
      check(release_queue.size() != 0, "release without a claimed tile");
      record = release_queue.size() != 0 ? release_queue.pop_front() : null;
      if (record != null && !record.tier_stream && span > skip_span_max) skip_span_max = span;
      if (record != null && record.tier_stream && record.empty()) begin
        if (span - empty_beat_waits > empty_release_max) begin
          empty_release_max = span - empty_beat_waits;
        end
        if (span - empty_beat_waits > EMPTY_RELEASE_CYCLES) begin
          empty_release_errors++;
          if (empty_release_errors <= 4) begin
            $display("  empty tile %0d released %0d cycles after its claim, %0d of them held",
                     record.tile_pos, span, empty_beat_waits);
          end
        end
      end
      readout_tiles++;
      readout_sum += span;
      if (readout_min == 0 || span < readout_min) readout_min = span;
      if (span > readout_max) readout_max = span;
    end
  end

  // Memory engine model. Like the real engine it serves one write run at a time, so a tier
  // burst waits while a corner-turn run is open and a corner-turn request waits for a tier burst.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr.req_ready <= 1'b0;
      wr.data_ready <= 1'b0;
      wr.ack_valid <= 1'b0;
      wr.ack_tag <= '0;
      wr.ack_beats <= '0;
      wr.ack_error <= 1'b0;
      run_left = 0;
      stray_run = 1'b0;
      tier_burst_left = 0;
      tier_lines = 0;
      tier_withhold = 1'b0;
    end else begin
      bit request_fire;
      request_fire = wr.req_valid && wr.req_ready;

      // Check each run against the next beats of its tile
      if (request_fire) begin
        check(run_left == 0, "request while a run is open");
        check(tier_burst_left == 0, "request granted during a tier burst");
        // A run that no written tile expects is still taken and acknowledged, as memory would
        stray_run = 1'b0;
        if (current == null || beat_number >= NUM_CHANNELS) begin
          stray_run = base_queue.size() == 0;
          if (stray_run) stray_runs++;
          stray_tag = wr.req.tag;
          if (base_queue.size() != 0) begin
            current = base_queue.pop_front();
            beat_number = 0;
            burst_left = 0;
            burst_beats = 0;
            data_errors = 0;
          end
        end
        if (current != null && !stray_run) begin
          check(
              wr.req.ring == RING_TM && wr.req.stream == '0 &&
                    wr.req.offset == OFFSET_W'(current.tile_pos * NUM_CHANNELS + beat_number) &&
                    wr.req.beats == RUN_W'(RUN_BEATS) &&
                    wr.req.tag == TAG_W'(current.tile_pos),
              $sformatf(
              "request for tile %0d beat %0d: offset %0d tag %0d beats %0d",
              current.tile_pos,
              beat_number,
              wr.req.offset,
              wr.req.tag,
              wr.req.beats
              ));
        end
        run_left = int'(wr.req.beats);
        runs++;
      end

      // Compare data beats and close bursts of up to eight beats inside the run
      if (wr.data_valid && wr.data_ready) begin
        if (stray_run && run_left != 0) begin
          base_total++;
          run_left--;
          if (run_left == 0) begin
            ack_entry_t entry;
            tier_withhold = 1'b0;
            entry.due = cycle + $urandom_range(ack_delay_max, ack_delay_min);
            entry.tag = stray_tag;
            entry.beats = RUN_BEATS;
            entry.error = 1'b0;
            entry.record = null;
            acks.push_back(entry);
          end
        end else if (current == null || beat_number >= NUM_CHANNELS || run_left == 0) begin
          check(1'b0, "data beat outside a request");
        end else begin
          ack_entry_t entry;
          if (wr.data != current.beat(beat_number)) begin
            if (data_errors < 4) begin
              $display("  tile %0d channel %0d: got %h expected %h", current.tile_pos, beat_number,
                       wr.data, current.beat(beat_number));
            end
            data_errors++;
          end
          if (burst_left == 0) begin
            burst_left = $urandom_range(BURST_MAX, 1);
            if (burst_left > run_left) burst_left = run_left;
            burst_beats = burst_left;
          end
          burst_left--;
          beat_number++;
          base_total++;
          run_left--;
          if (run_left == 0) tier_withhold = 1'b0;
          if (burst_left == 0) begin
            entry.due = cycle + $urandom_range(ack_delay_max, ack_delay_min);
            entry.tag = TAG_W'(current.tile_pos);
            entry.beats = burst_beats;
            entry.error = $urandom_range(49) == 0;
            entry.record = current;
            acks.push_back(entry);
          end
          if (beat_number == NUM_CHANNELS) begin
            check(
                data_errors == 0, $sformatf(
                "tile %0d data, %0d of %0d beats wrong", current.tile_pos, data_errors, NUM_CHANNELS
                ));
          end
        end
      end

      // Grant the tier unit its burst once no run is open, and drain its queue
      if (tier_model != 0) begin
        if (tier_burst_left == 0 && run_left == 0 && !request_fire &&
            tier_lines >= TIER_BURST_LINES) begin
          tier_burst_left = TIER_BURST_LINES;
          tier_bursts++;
        end else if (tier_burst_left != 0 && $urandom_range(3) != 0) begin
          tier_burst_left--;
          tier_lines--;
        end
      end

      wr.req_ready <= $urandom_range(
          3
      ) != 0 && tier_burst_left == 0 &&
          !(tier_model != 0 && run_left == 0 && tier_lines >= TIER_BURST_LINES);
      wr.data_ready <= $urandom_range(99) < ready_percent;

      // Return one acknowledgement a cycle, in random order
      wr.ack_valid <= 1'b0;
      if (acks.size() != 0 && $urandom_range(1) == 0) begin
        int pick;
        pick = $urandom_range(acks.size() - 1);
        if (acks[pick].due <= cycle) begin
          wr.ack_valid <= 1'b1;
          wr.ack_tag   <= acks[pick].tag;
          wr.ack_beats <= 4'(acks[pick].beats);
          wr.ack_error <= acks[pick].error;
          if (acks[pick].record != null) begin
            if (acks[pick].error) acks[pick].record.fault = 1'b1;
            acks[pick].record.acked += acks[pick].beats;
          end
          acks.delete(pick);
        end
      end
    end
  end

  // Tier unit: take beats with back-pressure and check each against the tile's base beat
  always @(posedge clk) begin
    if (!rst_n) begin
      tier_beat.ready <= 1'b0;
    end else begin
      if (tier_beat.valid && !tier_beat.ready) begin
        tier_stalls++;
        if (tier_beat.empty === 1'b1) begin
          empty_beat_waits++;
          empty_held_beats++;
        end
      end
      if (tier_beat.valid && tier_beat.ready) begin
        bit empty_beat;
        empty_beat = tier_beat.empty === 1'b1;

        // Count data beats only, because an empty beat takes no buffer entry and no queue line
        if (!empty_beat) begin
          if (tier_total >= base_total) tier_first++;
          tier_total++;
          if (tier_model != 0) begin
            tier_lines++;
            check(tier_lines <= TIER_QUEUE_LINES, "tier beat into a full tier queue");
          end
        end
        if (tier_beat_number == 0) begin
          if (tier_queue.size() == 0) stray_tier_tiles++;
          tier_current = tier_queue.size() != 0 ? tier_queue.pop_front() : null;
          tier_errors  = 0;
        end

        // Check an empty beat, which stands for the whole of an empty tile
        if (empty_beat) begin
          int place;
          empty_beats++;
          place = tier_current != null ? int'(tier_current.index[BLOCK_W-1:TILE_W]) : -1;
          check(
              tier_current != null && tier_current.empty() && tier_beat_number == 0 &&
                tier_beat.channel == '0 && tier_beat.data == '0 && tier_beat.place == 3'(place) &&
                tier_beat.enable == tier_current.tier_enable &&
                tier_beat.tier_pos == tier_current.tier_pos,
              $sformatf(
              "empty beat of tile %0d: channel %0d of %0d, place %0d/%0d, tiers %b, data %0s zero",
              tier_current != null ? tier_current.tile_pos : -1,
              tier_beat.channel,
              tier_beat_number,
              tier_beat.place,
              place,
              tier_beat.enable,
              tier_beat.data == '0 ? "" : "not"
              ));
          tier_beat_number = 0;
        end

        // Check a data beat against the tile's base beat
        if (!empty_beat && tier_current != null) begin
          int place;
          bit fields_ok;
          if (tier_current.empty()) empty_zero_beats++;
          place = int'(tier_current.index[BLOCK_W-1:TILE_W]);
          fields_ok = tier_beat.channel == CHAN_W'(tier_beat_number) &&
              tier_beat.place == 3'(place) && tier_beat.enable == tier_current.tier_enable &&
              tier_beat.tier_pos == tier_current.tier_pos && tier_beat.empty === 1'b0 &&
              tier_beat.data == tier_current.beat(tier_beat_number);
          if (!fields_ok) begin
            if (tier_errors < 4) begin
              $display("  tier beat of tile %0d channel %0d/%0d place %0d/%0d tiers %b/%b empty %b",
                       tier_current.tile_pos, tier_beat.channel, tier_beat_number, tier_beat.place,
                       place, tier_beat.enable, tier_current.tier_enable, tier_beat.empty);
            end
            tier_errors++;
          end
          if (tier_beat_number == NUM_CHANNELS - 1) begin
            check(tier_errors == 0, $sformatf(
                  "tile %0d tier beats, %0d of %0d wrong",
                  tier_current.tile_pos,
                  tier_errors,
                  NUM_CHANNELS
                  ));
          end
        end
        tier_beats++;
        if (!empty_beat) tier_beat_number = (tier_beat_number + 1) % NUM_CHANNELS;

        // Withhold ready until a base burst is written, only where the corner turn can write one
        // without the tier side
        if (tier_model != 0 && withhold_phase && !tier_withhold && !empty_beat && $urandom_range(
                15
            ) == 0 && (run_left != 0 || (current == tier_current && beat_number + RUN_BEATS <=
                                         NUM_CHANNELS && beat_number <= tier_beat_number))) begin
          tier_withhold = 1'b1;
          withhold_stretches++;
        end
      end
      if (tier_withhold) withhold_cycles++;
      if (tier_lines >= TIER_QUEUE_LINES) tier_full_cycles++;

      tier_beat.ready <= $urandom_range(
          99
      ) < tier_ready_percent && !tier_withhold &&
          !(tier_model != 0 && tier_lines >= TIER_QUEUE_LINES);
    end
  end

  // Count beats that the write took before the tier unit
  always @(posedge clk) begin
    if (rst_n && wr.data_valid && wr.data_ready && base_total >= tier_total) base_first++;
  end

  // Check finished tiles in order
  always @(posedge clk) begin
    if (rst_n && tile.done) begin
      tile_record record;
      tiles_done++;
      check(done_queue.size() != 0, "done without a tile");
      if (done_queue.size() != 0) begin
        record = done_queue.pop_front();
        // Empty flags and empty tiles are counted here and checked once per run of tiles
        if (record.empty()) begin
          empty_done++;
        end else begin
          check(record.acked == NUM_CHANNELS, $sformatf(
                "tile %0d done after %0d acknowledged beats", record.tile_pos, record.acked));
        end
        if (tile.empty !== record.empty()) empty_flag_errors++;
        check(
            tile.index == record.index && tile.tile_pos == RING_POS_W'(record.tile_pos) &&
                  tile.restart == record.restart && tile.bank == record.bank &&
                  tile.fault == record.fault && tile.masked == (TILE_W + 1)'(record.masked),
            $sformatf(
            "done fields: index %0d/%0d pos %0d/%0d restart %0b/%0b bank %0b/%0b fault %0b/%0b masked %0d/%0d",
            tile.index,
            record.index,
            tile.tile_pos,
            record.tile_pos,
            tile.restart,
            record.restart,
            tile.bank,
            record.bank,
            tile.fault,
            record.fault,
            tile.masked,
            record.masked
            ));
        check(tile.spectrum_mask == record.spectrum_mask, $sformatf(
              "tile %0d spectrum mask %h, expected %h",
              record.tile_pos,
              tile.spectrum_mask,
              record.spectrum_mask
              ));
      end
    end
  end

  // Check the macro tiling of a tile half at full size
`ifdef CHL_SRAM_MACROS
  if (NUM_CHANNELS * NORM_W > 4096) begin : g_macro_check
    initial begin
      @(posedge rst_n);
      check(
          dut.g_bank[0].g_half[1].u_ram.g_macros.u_array.ROWS == 1 &&
                dut.g_bank[0].g_half[1].u_ram.g_macros.u_array.COLUMNS == 1 &&
                dut.g_bank[0].g_half[1].u_ram.g_macros.u_array.MACRO_DEPTH == NUM_CHANNELS,
          "tile half in one single-port macro");
      $display("tile halves in single-port macros of %0d x %0d",
               dut.g_bank[0].g_half[1].u_ram.g_macros.u_array.MACRO_DEPTH,
               dut.g_bank[0].g_half[1].u_ram.g_macros.u_array.MACRO_WIDTH);
    end
  end
`endif

  // Runs of fill tiles under a slow memory, checked against the rules for empty tiles
  task automatic run_fill_tiles();
    int start;

    // Slow the memory: late acknowledgements and half the data cycles withheld
    set_pacing(0, 50, 100, 100);
    withhold_phase = 1'b0;
    ack_delay_min = 32;
    ack_delay_max = 128;

    // Run fill tiles right behind a written tile, with every tier disabled
    $display("cycle %0d: %0d fill tiles behind a written tile, slow memory, no tiers", cycle,
             FILL_RUN_TILES);
    produce_tiles(FILL_RUN_TILES + 1, 1, FILL_RUN_TILES + 1, TIERS_NONE);
    wait_done("fill tiles behind a written tile");
    check_empty_tiles("fill tiles behind a written tile");

    // Time a run of fill tiles alone, which must pass at about one beat per cycle
    $display("cycle %0d: %0d fill tiles timed, no tiers", cycle, FILL_RATE_TILES);
    fill_timing = 1'b1;
    produce_tiles(FILL_RATE_TILES, 0, FILL_RATE_TILES, TIERS_NONE);
    fill_timing = 1'b0;
    wait_done("timed fill tiles");
    check_empty_tiles("timed fill tiles");
    check(fill_sent > 0 && fill_stalls <= fill_sent / 8 + FILL_RATE_SLACK, $sformatf(
          "fill tiles stalled %0d cycles for %0d beats, at most %0d allowed",
          fill_stalls,
          fill_sent,
          fill_sent / 8 + FILL_RATE_SLACK
          ));

    // Fill tiles with tiers, then a block without, while the memory takes no data beat at all.
    // Neither needs the memory, because no empty tile is read from the banks.
    $display("cycle %0d: %0d fill tiles with tiers and %0d without, no data beat taken", cycle,
             FILL_TIER_TILES, TILES_PER_BLOCK);
    ready_percent   = 0;
    tier_fills_sent = 1'b0;
    fork
      begin
        produce_tiles(FILL_TIER_TILES, 0, FILL_TIER_TILES, TIERS_SOME);
        produce_tiles(TILES_PER_BLOCK, 0, TILES_PER_BLOCK, TIERS_NONE);
        tier_fills_sent = 1'b1;
      end
    join_none
    start = cycle;
    while (!tier_fills_sent && cycle - start < PHASE_TIMEOUT) @(posedge clk);
    check(tier_fills_sent, "fill tiles with tiers not taken while the memory takes no data beat");
    if (tier_fills_sent) wait_done("fill tiles with tiers");

    // Let the memory take data again, so that a stalled readout can finish, and end on a written
    // tile
    ready_percent = 50;
    wait (tier_fills_sent);
    produce_tiles(1, 1, 1, TIERS_ANY);
    wait_done("written tile after the fill tiles");
    check_empty_tiles("fill tiles with tiers");

    check(empty_claims == FILL_RUN_TILES + FILL_RATE_TILES + FILL_TIER_TILES + TILES_PER_BLOCK,
          $sformatf("%0d empty tiles claimed", empty_claims));
    check(empty_done == empty_claims, $sformatf(
          "%0d empty tiles done for %0d claimed", empty_done, empty_claims));
    check(empty_tier_tiles == FILL_TIER_TILES + 1, $sformatf(
          "%0d empty tiles read out to the tier unit, expected %0d",
          empty_tier_tiles,
          FILL_TIER_TILES + 1
          ));
    check(runs == runs_expected, $sformatf(
          "%0d write runs, %0d expected for the written tiles", runs, runs_expected));
    check(tier_beats == tier_beats_expected, $sformatf(
          "%0d tier beats, %0d expected", tier_beats, tier_beats_expected));
    check(empty_beats == empty_tier_tiles, $sformatf(
          "%0d empty beats for %0d empty tiles with tiers", empty_beats, empty_tier_tiles));
    check(skip_span_max <= 3, $sformatf(
          "empty tile without tiers released %0d cycles after its claim", skip_span_max));
    check(
        read_queue.size() == 0 && done_queue.size() == 0 && acks.size() == 0 &&
          tier_queue.size() == 0 && base_queue.size() == 0 && release_queue.size() == 0,
        "tiles left over after the fill tiles");
    $display(
        "fill tiles: %0d empty tiles, %0d read out to the tier unit, %0d beats with %0d stalls",
        empty_claims, empty_tier_tiles, fill_sent, fill_stalls);
  endtask

  // Empty tiles between written ones and in whole blocks, with the tiers enabled in the block, held
  // from the block's first tile, and none. The tier side must see one empty beat per empty tile
  // with tiers and no zero beat, and the written tiles as before.
  task automatic run_empty_tiles();
    int start;
    bit block_sent;
    int claims_held;
    int beats_before;
    int tiers_before;
    int claims_before;
    int expected;

    // Pace producer, memory and tier unit at random
    set_pacing(5, 60, 50, 80);
    withhold_phase = 1'b0;
    ack_delay_min = 4;
    ack_delay_max = 80;
    beats_before = empty_beats;
    tiers_before = empty_tier_tiles;
    claims_before = empty_claims;
    // The empty first tile of the block without tiers goes to the tier unit as well, because the
    // tier unit holds the tiers of the block before until it sees the first tile of the next
    expected = 2 * $countones(MIXED_FILLS) + $countones(MIXED_FILLS_LEAD) + 1;
    $display("cycle %0d: empty tiles between written ones, tiers enabled, held and none", cycle);
    produce_block(MIXED_FILLS, TIERS_SOME, TIERS_SOME);
    produce_block(MIXED_FILLS, TIERS_SOME, TIERS_NONE);
    produce_block(MIXED_FILLS_LEAD, TIERS_SOME, TIERS_NONE);
    produce_block(MIXED_FILLS_LEAD, TIERS_NONE, TIERS_NONE);
    wait_done("empty tiles between written ones");
    check_empty_tiles("empty tiles between written ones");
    check(empty_beats - beats_before == expected && empty_tier_tiles - tiers_before == expected,
          $sformatf(
          "%0d empty beats and %0d empty tiles with tiers between written ones, expected %0d",
          empty_beats - beats_before,
          empty_tier_tiles - tiers_before,
          expected
          ));
    check(empty_claims - claims_before == expected - 1 + $countones(MIXED_FILLS_LEAD), $sformatf(
          "%0d empty tiles claimed between written ones", empty_claims - claims_before));

    // Send whole blocks of empty tiles back to back at the full rate, which must pass at about one
    // fill per cycle with tiers as without
    set_pacing(0, 100, 100, 100);
    beats_before = empty_beats;
    fill_stalls = 0;
    fill_sent = 0;
    expected = 3 * TILES_PER_BLOCK + 1;
    $display("cycle %0d: whole blocks of empty tiles timed, tiers enabled, held and none", cycle);
    fill_timing = 1'b1;
    produce_block(ALL_FILLS, TIERS_SOME, TIERS_SOME);
    produce_block(ALL_FILLS, TIERS_SOME, TIERS_NONE);
    produce_block(ALL_FILLS, TIERS_NONE, TIERS_NONE);
    produce_block(ALL_FILLS, TIERS_SOME, TIERS_SOME);
    fill_timing = 1'b0;
    wait_done("whole blocks of empty tiles");
    check_empty_tiles("whole blocks of empty tiles");
    check(empty_beats - beats_before == expected, $sformatf(
          "%0d empty beats for whole blocks of empty tiles, expected %0d",
          empty_beats - beats_before,
          expected
          ));
    check(fill_sent > 0 && fill_stalls <= fill_sent / 8 + FILL_RATE_SLACK, $sformatf(
          "empty blocks stalled %0d cycles for %0d beats, at most %0d allowed",
          fill_stalls,
          fill_sent,
          fill_sent / 8 + FILL_RATE_SLACK
          ));

    // Hold the claims until both halves hold an empty tile with tiers. Once let go, the second
    // claim must follow the first after the release cycle and the cycle back in idle.
    $display("cycle %0d: two empty tiles with tiers claimed back to back", cycle);
    space_percent = 0;
    block_sent = 1'b0;
    fork
      begin
        produce_block(ALL_FILLS, TIERS_SOME, TIERS_SOME);
        block_sent = 1'b1;
      end
    join_none
    start = cycle;
    while (dut.half_full != 2'b11 && cycle - start < PHASE_TIMEOUT) @(posedge clk);
    check(dut.half_full == 2'b11, "both halves never held an empty tile");
    claims_held   = claims;
    space_percent = 100;
    while (claims < claims_held + 2 && cycle - start < PHASE_TIMEOUT) @(posedge clk);
    check(claims == claims_held + 2 && claim_gap == EMPTY_RELEASE_CYCLES + 1, $sformatf(
          "second of two waiting empty tiles claimed %0d cycles after the first, expected %0d",
          claim_gap,
          EMPTY_RELEASE_CYCLES + 1
          ));
    wait (block_sent);
    wait_done("empty tiles claimed back to back");
    check_empty_tiles("empty tiles claimed back to back");

    // End on a written tile after the empty ones
    produce_tiles(1, 1, 1, TIERS_SOME);
    wait_done("written tile after the empty blocks");
    check_empty_tiles("written tile after the empty blocks");
    check(runs == runs_expected, $sformatf(
          "%0d write runs, %0d expected for the written tiles", runs, runs_expected));
    check(tier_beats == tier_beats_expected, $sformatf(
          "%0d tier beats, %0d expected", tier_beats, tier_beats_expected));
    check(empty_beats == empty_tier_tiles, $sformatf(
          "%0d empty beats for %0d empty tiles with tiers", empty_beats, empty_tier_tiles));
    check(empty_beats - beats_before == expected + TILES_PER_BLOCK, $sformatf(
          "%0d empty beats after the whole blocks, expected %0d",
          empty_beats - beats_before,
          expected + TILES_PER_BLOCK
          ));
    check(empty_held_beats > 0, "the tier unit never held an empty beat");
    check(
        read_queue.size() == 0 && done_queue.size() == 0 && acks.size() == 0 &&
          tier_queue.size() == 0 && base_queue.size() == 0 && release_queue.size() == 0,
        "tiles left over after the empty tiles");
    $display(
        "empty tiles: %0d empty beats, %0d of them held, release at most %0d cycle after the claim beside those held, %0d beats with %0d stalls",
        empty_beats, empty_held_beats, empty_release_max, fill_sent, fill_stalls);
  endtask

  // Reset, run and report
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tier_model=%d", tier_model)) tier_model = 1;
    if (!$value$plusargs("full_rate=%d", full_rate)) full_rate = 0;
    void'($urandom(seed));
    cycle = 0;
    tiles_sent = 0;
    tiles_done = 0;
    stalled_cycles = 0;
    idle_read_cycles = 0;
    claims = 0;
    write_meets = 0;
    first_write_meets = 0;
    reset_meets = 0;
    reset_armed = 0;
    current = null;
    tier_current = null;
    tier_beat_number = 0;
    tier_beats = 0;
    tier_stalls = 0;
    tier_first = 0;
    base_first = 0;
    base_total = 0;
    tier_total = 0;
    tier_bursts = 0;
    tier_full_cycles = 0;
    withhold_phase = 1'b0;
    withhold_stretches = 0;
    withhold_cycles = 0;
    runs = 0;
    claim_cycle = 0;
    claim_gap = 0;
    readout_tiles = 0;
    readout_sum = 0;
    readout_min = 0;
    readout_max = 0;
    ack_delay_min = 4;
    ack_delay_max = 80;
    tier_enable_mode = TIERS_ANY;
    tile_count = 0;
    runs_expected = 0;
    tier_beats_expected = 0;
    empty_claims = 0;
    empty_done = 0;
    empty_tier_tiles = 0;
    skip_span_max = 0;
    empty_beats = 0;
    empty_beat_waits = 0;
    empty_zero_beats = 0;
    empty_release_errors = 0;
    empty_release_max = 0;
    empty_held_beats = 0;
    fill_stalls = 0;
    fill_sent = 0;
    fill_timing = 1'b0;
    stray_runs = 0;
    stray_tier_tiles = 0;
    empty_flag_errors = 0;
    if (!$value$plusargs("fill_only=%d", fill_only)) fill_only = 0;
    set_pacing(0, 100, 100, 100);
    tm_tiles = 24 + 8 * $urandom_range(2);
    cfg = '0;
    cfg.tm_tiles = RING_POS_W'(tm_tiles);
    norm.valid = 1'b0;
    norm.beat = '0;
    $display("corner turn test: seed %0d, %0d channels, %0d tiles, ring of %0d tiles", seed,
             NUM_CHANNELS, NUM_TILES, tm_tiles);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run only the fill tiles from a clean start when asked
    if (fill_only != 0) begin
      repeat (5) @(posedge clk);
      run_fill_tiles();
      run_empty_tiles();
      finish_test("corner turn test");
    end

    // Run into a reset in mid-block, with a tile half written and the other half read out
    repeat (5) @(posedge clk);
    produce(RESET_TILE + 1, RESET_TILE);

    // Drop what was in flight once reset is seen
    @(posedge clk);
    tiles_done_before_reset = tiles_done;
    read_queue.delete();
    base_queue.delete();
    release_queue.delete();
    done_queue.delete();
    tier_queue.delete();
    acks.delete();
    current = null;
    tier_current = null;
    tier_beat_number = 0;
    tier_beats = 0;
    base_total = 0;
    tier_total = 0;
    repeat (4) @(posedge clk);
    claims = 0;
    runs = 0;
    readout_tiles = 0;
    readout_sum = 0;
    readout_min = 0;
    readout_max = 0;
    tiles_sent = 0;
    tile_count = 0;
    runs_expected = 0;
    tier_beats_expected = 0;
    empty_claims = 0;
    empty_done = 0;
    empty_tier_tiles = 0;
    skip_span_max = 0;
    empty_beats = 0;
    rst_n <= 1'b1;

    // Run the checked tiles from a clean start
    repeat (5) @(posedge clk);
    produce(NUM_TILES, -1);
    wait (tiles_done == tiles_done_before_reset + NUM_TILES);
    repeat (20) @(posedge clk);

    check(tiles_done_before_reset >= RESET_TILE - 4, $sformatf(
          "only %0d tiles done before the reset", tiles_done_before_reset));
    check(claims == NUM_TILES, $sformatf("%0d claims for %0d tiles", claims, NUM_TILES));
    check(
        read_queue.size() == 0 && done_queue.size() == 0 && acks.size() == 0 &&
          tier_queue.size() == 0,
        "tiles left over at the end");
    check(tier_beats == tier_beats_expected, $sformatf(
          "%0d tier beats for %0d tiles, %0d expected", tier_beats, NUM_TILES, tier_beats_expected
          ));
    check(tier_stalls > 0, "the tier unit never held a beat");
    check(tier_first > 0 && base_first > 0, "no beat was taken by one side before the other");
    check(stalled_cycles > 0, "input never stalled with both halves full");
    check(idle_read_cycles > 0, "readout never waited for a tile");
    check(first_write_meets >= 2, $sformatf(
          "first write of a tile met the last read of the other half %0d times, expected 2",
          first_write_meets
          ));
    check(reset_meets == 1, $sformatf("%0d such meets in reset, expected 1", reset_meets));
    check(events == '0, "events raised");
    check(runs == NUM_TILES * NUM_CHANNELS / RUN_BEATS, $sformatf(
          "%0d write runs for %0d tiles", runs, NUM_TILES));
    if (tier_model != 0) begin
      check(tier_bursts > 0 && tier_full_cycles > 0, "the tier queue never filled");
      check(withhold_stretches > 0, "the tier unit never withheld ready");
    end
    check(readout_tiles == NUM_TILES, $sformatf(
          "%0d tile readouts timed for %0d tiles", readout_tiles, NUM_TILES));
    $display("stalled input cycles %0d, idle readout cycles %0d, %0d cycles in all",
             stalled_cycles, idle_read_cycles, cycle);
    $display(
        "%0d tier beats, %0d held by the tier unit, %0d taken by it first, %0d by the write first",
        tier_beats, tier_stalls, tier_first, base_first);
    $display("writes during the last read of the other half %0d, of a first write %0d",
             write_meets, first_write_meets);
    $display(
        "%0d write runs, %0d tier bursts, tier queue full %0d cycles, %0d withheld stretches of %0d cycles",
        runs, tier_bursts, tier_full_cycles, withhold_stretches, withhold_cycles);
    $display("readout cycles per tile: min %0d mean %0d max %0d over %0d tiles", readout_min,
             readout_tiles != 0 ? readout_sum / readout_tiles : 0, readout_max, readout_tiles);

    check_empty_tiles("tiles before and after the reset");
    run_fill_tiles();
    run_empty_tiles();
    finish_test("corner turn test");
  end

endmodule

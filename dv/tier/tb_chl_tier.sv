// Tier unit testbench

module tb_chl_tier #(
    parameter int NUM_CHANNELS = 256,
    parameter int NUM_BLOCKS   = 35
);
  import chl_pkg::*;
  import chl_tier_pkg::*;

  localparam int TIERS = 3;
  localparam int LINE_BYTES = 32;
  localparam int TILE_BYTES = NUM_CHANNELS * LINE_BYTES;
  localparam int WATCHDOG_CYCLES = 400 * NUM_BLOCKS * NUM_CHANNELS;
  // Tier ring sizes, small and not powers of two so that slots wrap often
  localparam int RING_TIER1 = 9;
  localparam int RING_TIER2 = 7;
  localparam int RING_TIER3 = 5;
  localparam int RESET_BLOCK = 5;
  localparam int RESET_PLACE = 3;
  localparam int FULL_RATE_BLOCK = 2;
  localparam int ACK_DELAY_MAX = 40;
  // The first tier-3 burst of this block fails, in a block with every tier and no random errors
  localparam int FORCED_ERROR_BLOCK = 6;
  // Blocks from here on carry empty tiles, in the patterns of empty_places
  localparam int EMPTY_FIRST_BLOCK = 14;
  // The first burst of each tier's zero sweep fails in this block, whose last tile is empty
  localparam int SWEEP_ERROR_BLOCK = 21;
  // An empty tile that needs no sweep waits only for a tracker entry, and the oldest of the 4
  // entries is freed once its tile's last burst is acknowledged. At full rate that burst leaves
  // the beat pipeline 2 cycles after its last beat and the queue within two bursts, and its
  // acknowledgement comes at most 4 cycles later and takes 4 more cycles to free the entry.
  localparam int FULL_RATE_ACK_DELAY = 4;
  localparam int EMPTY_WAIT_LIMIT = 2 + 2 * GROUP_CHANNELS + FULL_RATE_ACK_DELAY + 4;

  // One tier tile as the reference expects it
  class tier_tile;
    int tier;
    int slot;
    int parts_sent;
    bit fault;
    bit forced;
    bit has_data;
    bit gap_before_data;
    bit last_empty;
    bit sweep_forced;
    bit [7:0] value[TILE_BYTES];
  endclass

  typedef struct {
    int offset;
    int part;
    logic [TAG_W-1:0] tag;
    int beat;
    bit error;
    bit forced;
    bit sweep_forced;
  } burst_t;

  typedef struct {
    int block;
    int channel;
    int place;
    logic [TIERS-1:0] tiers;
    int tier_pos[TIERS];
    logic [AXI_DATA_W-1:0] data;
    bit empty;
    bit sweep;
    bit full_rate;
  } beat_t;

  typedef struct {
    longint unsigned due;
    logic [TAG_W-1:0] tag;
    bit error;
  } ack_t;

  logic clk;
  logic rst_n;

  chl_tier_beat_if beat ();
  chl_tier_wr_if wr[TIERS] ();
  chl_tier_done_if done ();

  chl_tier #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .beat_in(beat),
      .tier1_wr(wr[0]),
      .tier2_wr(wr[1]),
      .tier3_wr(wr[2]),
      .done_out(done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Results
  longint unsigned cycle = 0;
  `include "chl_tb_results.svh"

  // Phase settings
  int seed;
  int gap_percent;
  int req_ready_percent;
  int data_ready_percent;
  int ack_error_percent;
  int ack_delay_max;

  // Reference and memory model state
  int ring_tiles[TIERS];
  int next_slot[TIERS];
  tier_tile open_tile[TIERS];
  tier_tile pending[TIERS][$];
  burst_t bursts[TIERS][$];
  ack_t acks[TIERS][$];
  bit [7:0] memory[TIERS][int];
  int write_count[TIERS][int];
  int tiles_checked[TIERS];
  int faults_reported[TIERS];
  int errors_injected;
  bit forced_error_armed;
  int forced_error_reports;
  bit [TIERS-1:0] sweep_error_armed;
  int sweep_error_reports[TIERS];
  int empty_tiles_checked[TIERS];
  int sweep_tiles_checked[TIERS];
  int gap_tiles_checked[TIERS];
  bit block_full_rate;
  longint unsigned offered_at;
  int empty_beats_timed;
  int empty_wait_max;
  int empty_wait_zero;
  int sweep_beats;
  bit after_sweep;
  int after_sweep_timed;
  int after_sweep_wait_max;
  int saturated_high;
  int saturated_low;
  int masked_samples;
  int stalled_cycles;
  int stray_writes;
  int enable_changes;
  bit in_reset_phase;
  beat_t source[$];
  int beats_taken;
  int current_block;
  longint unsigned full_rate_first;
  longint unsigned full_rate_last;
  beat_t offered;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      stop_at_watchdog();
    end
    if (rst_n && beat.valid && !beat.ready) stalled_cycles++;
  end

  function automatic int factor_of(int tier);
    return 1 << (tier + 1);
  endfunction

  // Tier sample from the D base samples it covers
  function automatic bit [7:0] tier_value(int tier, int samples[]);
    int sum;
    int shift;
    int value;
    shift = (tier == 2) ? 2 : 1;
    sum   = 0;
    foreach (samples[i]) sum += samples[i];
    value = (sum + (1 << (shift - 1))) >>> shift;
    if (value > 127) begin
      value = 127;
      saturated_high++;
    end
    if (value < -127) begin
      value = -127;
      saturated_low++;
    end
    return 8'(value);
  endfunction

  // Draw one base sample of a tile in the given style
  function automatic int draw_sample(int style);
    case (style)
      0: return $urandom_range(255) - 128;
      1: return 100 + $urandom_range(27);
      2: return -128 + $urandom_range(30);
      default: return $urandom_range(40) - 20;
    endcase
  endfunction

  // Build one base tile, record its parts in the reference, and send its beats. An empty tile
  // has every spectrum masked and goes out as one beat.
  task automatic send_tile(int place, logic [TIERS-1:0] block_tiers, logic [TIERS-1:0] sent_tiers,
                           int reset_channel, bit empty);
    int sample[TILE_SPECTRA][NUM_CHANNELS];
    bit [TILE_SPECTRA-1:0] spectrum_mask;
    bit [NUM_CHANNELS-1:0] channel_mask;
    int style;
    int tier_pos[TIERS];
    bit sweep;

    // Samples and masks, zeroed as the corner turn reads them out
    style = $urandom_range(4);
    spectrum_mask = '0;
    if (empty) begin
      spectrum_mask = '1;
    end else if ($urandom_range(2) == 0) begin
      for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
        spectrum_mask[spectrum] = $urandom_range(7) == 0;
      end
      // Mask a whole tier-3 sample and a tier-1 sample
      spectrum_mask[8*$urandom_range(3)+:8]  = '1;
      spectrum_mask[2*$urandom_range(15)+:2] = '1;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      channel_mask[channel] = $urandom_range(63) == 0;
    end
    for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        sample[spectrum][channel] = draw_sample(style);
        if (spectrum_mask[spectrum] || channel_mask[channel]) sample[spectrum][channel] = 0;
      end
    end

    // Expected tier samples of this part. An empty part leaves its bytes 0, and an empty last
    // part after a part with data makes the unit sweep zeros.
    sweep = 1'b0;
    for (int tier = 0; tier < TIERS; tier++) begin
      int factor;
      int part;
      int width;
      tier_pos[tier] = $urandom_range(ring_tiles[tier] - 1);
      if (!block_tiers[tier]) continue;
      factor = factor_of(tier);
      part   = place % factor;
      width  = LINE_BYTES / factor;
      if (part == 0) begin
        open_tile[tier] = new();
        open_tile[tier].tier = tier;
        open_tile[tier].slot = next_slot[tier];
        open_tile[tier].parts_sent = 0;
        open_tile[tier].fault = 1'b0;
        open_tile[tier].forced = 1'b0;
        open_tile[tier].has_data = 1'b0;
        open_tile[tier].gap_before_data = 1'b0;
        open_tile[tier].last_empty = 1'b0;
        open_tile[tier].sweep_forced = 1'b0;
        pending[tier].push_back(open_tile[tier]);
        next_slot[tier] = (next_slot[tier] + 1) % ring_tiles[tier];
      end
      tier_pos[tier] = open_tile[tier].slot;
      if (empty) begin
        if (part == factor - 1) begin
          open_tile[tier].last_empty = 1'b1;
          if (open_tile[tier].has_data) sweep = 1'b1;
        end
        open_tile[tier].parts_sent++;
        continue;
      end
      if (part != 0 && open_tile[tier].parts_sent != 0 && !open_tile[tier].has_data) begin
        open_tile[tier].gap_before_data = 1'b1;
      end
      open_tile[tier].has_data = 1'b1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int index = 0; index < width; index++) begin
          int covered[];
          bit all_masked;
          covered = new[factor];
          all_masked = 1'b1;
          for (int i = 0; i < factor; i++) begin
            covered[i] = sample[factor*index+i][channel];
            if (!spectrum_mask[factor*index+i]) all_masked = 1'b0;
          end
          open_tile[tier].value[channel*LINE_BYTES+part*width+index] = tier_value(tier, covered);
          if (all_masked) begin
            masked_samples++;
            check(open_tile[tier].value[channel*LINE_BYTES+part*width+index] == 0,
                  "masked tier sample is zero");
          end
        end
      end
      open_tile[tier].parts_sent++;
    end

    // Queue the beats in channel order, up to the reset point, or the one beat of an empty tile
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      beat_t next;
      next.block = current_block;
      next.channel = channel;
      next.place = place;
      next.tiers = sent_tiers;
      next.empty = empty;
      next.sweep = sweep;
      next.full_rate = block_full_rate;
      for (int tier = 0; tier < TIERS; tier++) next.tier_pos[tier] = tier_pos[tier];
      for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
        next.data[spectrum*NORM_W+:NORM_W] = NORM_W'(sample[spectrum][channel]);
      end
      source.push_back(next);
      if (channel == reset_channel || empty) break;
    end

    // Keep the source a tile ahead at most
    wait (source.size() < NUM_CHANNELS);
  endtask

  // Drop everything in flight and start again from slot 0, as after a reset of the block
  task automatic reset_block();
    wait (source.size() == 0);
    @(posedge clk);
    while (beat.valid) @(posedge clk);
    rst_n <= 1'b0;
    in_reset_phase = 1'b1;
    repeat (3) @(posedge clk);
    for (int tier = 0; tier < TIERS; tier++) begin
      pending[tier].delete();
      bursts[tier].delete();
      acks[tier].delete();
      write_count[tier].delete();
      next_slot[tier] = 0;
      open_tile[tier] = null;
    end
    rst_n <= 1'b1;
    in_reset_phase = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Offer the queued beats, with random gaps, and hold each until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      beat.valid <= 1'b0;
    end else begin
      bit taken;
      taken = beat.valid && beat.ready;
      if (taken) begin
        beats_taken++;
        // Time the empty beats that need no sweep at full rate. One that follows a sweep also
        // waits for the sweep's NUM_CHANNELS beats.
        if (offered.empty && !offered.sweep && offered.full_rate) begin
          int waited;
          waited = int'(cycle - offered_at);
          if (after_sweep) begin
            after_sweep_timed++;
            if (waited > after_sweep_wait_max) after_sweep_wait_max = waited;
            check(waited <= NUM_CHANNELS + EMPTY_WAIT_LIMIT, $sformatf(
                  "empty beat of block %0d tile %0d after a sweep taken after %0d cycles, limit %0d",
                  offered.block,
                  offered.place,
                  waited,
                  NUM_CHANNELS + EMPTY_WAIT_LIMIT
                  ));
          end else begin
            empty_beats_timed++;
            if (waited == 0) empty_wait_zero++;
            if (waited > empty_wait_max) empty_wait_max = waited;
            check(waited <= EMPTY_WAIT_LIMIT, $sformatf(
                  "empty beat of block %0d tile %0d taken after %0d cycles, limit %0d",
                  offered.block,
                  offered.place,
                  waited,
                  EMPTY_WAIT_LIMIT
                  ));
          end
        end
        if (offered.empty && offered.sweep) sweep_beats++;
        after_sweep = offered.empty && offered.sweep;
        if (offered.block == FULL_RATE_BLOCK && offered.place == 0 && offered.channel == 0) begin
          full_rate_first = cycle;
        end
        if (offered.block == FULL_RATE_BLOCK && offered.place == TILES_PER_BLOCK - 1 &&
            offered.channel == NUM_CHANNELS - 1) begin
          full_rate_last = cycle;
        end
      end
      if (taken || !beat.valid) begin
        if (source.size() != 0 && $urandom_range(99) >= gap_percent) begin
          beat_t next;
          next = source.pop_front();
          offered = next;
          offered_at = cycle + 1;
          beat.valid   <= 1'b1;
          beat.channel <= CHAN_W'(next.channel);
          beat.place   <= PLACE_W'(next.place);
          beat.enable  <= next.tiers;
          for (int tier = 0; tier < TIERS; tier++) begin
            beat.tier_pos[tier] <= RING_POS_W'(next.tier_pos[tier]);
          end
          beat.data  <= next.data;
          beat.empty <= next.empty;
        end else begin
          beat.valid <= 1'b0;
        end
      end
    end
  end

  // Memory engine model, one per tier port
  for (genvar tier = 0; tier < TIERS; tier++) begin : g_engine
    always @(posedge clk) begin
      if (!rst_n) begin
        wr[tier].req_ready <= 1'b0;
        wr[tier].data_ready <= 1'b0;
        wr[tier].ack_valid <= 1'b0;
        wr[tier].ack_tag <= '0;
        wr[tier].ack_beats <= '0;
        wr[tier].ack_error <= 1'b0;
      end else begin
        wr[tier].req_ready  <= $urandom_range(99) < req_ready_percent;
        wr[tier].data_ready <= $urandom_range(99) < data_ready_percent;

        // Take a burst request
        if (wr[tier].req_valid && wr[tier].req_ready) begin
          burst_t burst;
          burst.offset = int'(wr[tier].req_offset);
          burst.part = int'(wr[tier].req_part);
          burst.tag = wr[tier].req_tag;
          burst.beat = 0;
          burst.error = $urandom_range(99) < ack_error_percent;
          burst.forced = 1'b0;
          burst.sweep_forced = 1'b0;
          if (tier == TIERS - 1 && forced_error_armed) begin
            burst.error = 1'b1;
            burst.forced = 1'b1;
            forced_error_armed = 1'b0;
          end

          // Fail the first sweep burst of each tier: a burst of the last part of a tile with data
          // whose last part was sent empty
          if (sweep_error_armed[tier] && burst.part == factor_of(tier) - 1) begin
            for (int i = 0; i < pending[tier].size(); i++) begin
              if (pending[tier][i].slot == burst.offset / NUM_CHANNELS && pending[tier][i].last_empty &&
                  pending[tier][i].has_data) begin
                burst.error = 1'b1;
                burst.sweep_forced = 1'b1;
                sweep_error_armed[tier] = 1'b0;
              end
            end
          end
          check(burst.offset % GROUP_CHANNELS == 0, "burst at a multiple of 8 channels");
          bursts[tier].push_back(burst);
        end

        // Write a data beat into the model memory with its strobes
        if (wr[tier].data_valid && wr[tier].data_ready) begin
          check(bursts[tier].size() != 0, "data beat without a burst");
          if (bursts[tier].size() != 0) begin
            int line;
            int slot;
            tier_tile target;
            line   = bursts[tier][0].offset + bursts[tier][0].beat;
            slot   = line / NUM_CHANNELS;
            target = null;
            foreach (pending[tier][i]) if (pending[tier][i].slot == slot) target = pending[tier][i];
            check(target != null, $sformatf(
                  "tier %0d write to line %0d outside the open tiles", tier + 1, line));
            if (target == null) stray_writes++;
            for (int lane = 0; lane < LINE_BYTES; lane++) begin
              if (wr[tier].strb[lane]) begin
                int address;
                address = line * LINE_BYTES + lane;
                memory[tier][address] = wr[tier].data[lane*8+:8];
                if (write_count[tier].exists(address)) write_count[tier][address]++;
                else write_count[tier][address] = 1;
              end
            end
            if (target != null && bursts[tier][0].error) target.fault = 1'b1;
            if (target != null && bursts[tier][0].forced) target.forced = 1'b1;
            if (target != null && bursts[tier][0].sweep_forced) target.sweep_forced = 1'b1;
            bursts[tier][0].beat++;
            if (bursts[tier][0].beat == GROUP_CHANNELS) begin
              ack_t ack;
              ack.due   = cycle + longint'($urandom_range(ack_delay_max));
              ack.tag   = bursts[tier][0].tag;
              ack.error = bursts[tier][0].error;
              if (ack.error) errors_injected++;
              acks[tier].push_back(ack);
              void'(bursts[tier].pop_front());
            end
          end
        end

        // Answer one due burst, not always the oldest
        wr[tier].ack_valid <= 1'b0;
        begin
          int chosen;
          chosen = -1;
          foreach (acks[tier][i]) begin
            if (acks[tier][i].due <= cycle && (chosen < 0 || $urandom_range(1) == 0)) chosen = i;
          end
          if (chosen >= 0) begin
            wr[tier].ack_valid <= 1'b1;
            wr[tier].ack_tag   <= acks[tier][chosen].tag;
            wr[tier].ack_beats <= ACK_BEATS_W'(GROUP_CHANNELS);
            wr[tier].ack_error <= acks[tier][chosen].error;
            acks[tier].delete(chosen);
          end
        end
      end
    end
  end

  // Check each reported tier tile byte by byte against the reference, then scrub it
  always @(posedge clk) begin
    if (rst_n && !in_reset_phase) begin
      for (int tier = 0; tier < TIERS; tier++) begin
        if (done.done[tier]) begin
          check(pending[tier].size() != 0, $sformatf("tier %0d tile reported unexpectedly", tier + 1
                ));
          if (pending[tier].size() != 0) begin
            tier_tile tile;
            int wrong;
            tile = pending[tier].pop_front();
            check(tile.parts_sent == factor_of(tier), $sformatf(
                  "tier %0d tile reported after %0d of %0d parts",
                  tier + 1,
                  tile.parts_sent,
                  factor_of(
                      tier
                  )
                  ));
            check(int'(done.tile_pos[tier]) == tile.slot, $sformatf(
                  "tier %0d tile reported at slot %0d, expected %0d",
                  tier + 1,
                  done.tile_pos[tier],
                  tile.slot
                  ));
            check(done.fault[tier] == tile.fault, $sformatf(
                  "tier %0d tile at slot %0d fault %0b, expected %0b",
                  tier + 1,
                  tile.slot,
                  done.fault[tier],
                  tile.fault
                  ));
            check(done.empty[tier] == !tile.has_data, $sformatf(
                  "tier %0d tile at slot %0d empty %0b, expected %0b",
                  tier + 1,
                  tile.slot,
                  done.empty[tier],
                  !tile.has_data
                  ));
            if (tile.sweep_forced) begin
              check(done.fault[tier] && !done.empty[tier], $sformatf(
                    "tier %0d tile at slot %0d with a failed sweep burst reported fault %0b, empty %0b",
                    tier + 1,
                    tile.slot,
                    done.fault[tier],
                    done.empty[tier]
                    ));
              sweep_error_reports[tier]++;
            end
            if (!tile.has_data) empty_tiles_checked[tier]++;
            else if (tile.last_empty) sweep_tiles_checked[tier]++;
            if (tile.gap_before_data) gap_tiles_checked[tier]++;
            if (done.fault[tier]) faults_reported[tier]++;
            if (tile.forced) begin
              check(done.fault[tier], $sformatf(
                    "tier 3 tile at slot %0d with the failed first burst reported without its fault",
                    tile.slot
                    ));
              forced_error_reports++;
            end
            // A tile with data has every byte written once, an empty tile none
            wrong = 0;
            for (int offset = 0; offset < TILE_BYTES; offset++) begin
              int address;
              bit good;
              int writes;
              address = tile.slot * TILE_BYTES + offset;
              writes = write_count[tier].exists(address) ? write_count[tier][address] : 0;
              good = tile.has_data ? writes == 1 && memory[tier][address] == tile.value[offset] :
                  writes == 0;
              if (!good && wrong < 4) begin
                $display("tier %0d slot %0d line %0d byte %0d: %0d writes, %0d, expected %0d",
                         tier + 1, tile.slot, offset / LINE_BYTES, offset % LINE_BYTES,
                         write_count[tier].exists(address) ? write_count[tier][address] : 0,
                         $signed(memory[tier].exists(address) ? memory[tier][address] : 8'h0),
                         $signed(tile.value[offset]));
              end
              if (!good) wrong++;
              check(good,
                    tile.has_data ? "tier byte written once with its reference value" :
                    "byte of an empty tier tile left alone");
              write_count[tier][address] = 0;
              memory[tier][address] = 8'($urandom);
            end
            tiles_checked[tier]++;
          end
        end
      end
    end
  end

  // Run blocks with the given tiers and empty tiles, an enable field that may change inside a
  // block, and an optional reset in mid-tile
  task automatic run_block(int block, logic [TIERS-1:0] block_tiers,
                           bit [TILES_PER_BLOCK-1:0] empty, bit wobble_enable, bit with_reset);
    for (int place = 0; place < TILES_PER_BLOCK; place++) begin
      logic [TIERS-1:0] sent_tiers;
      int reset_channel;
      sent_tiers = block_tiers;
      if (wobble_enable && place != 0) begin
        sent_tiers = TIERS'($urandom_range(7));
        if (sent_tiers != block_tiers) enable_changes++;
      end
      reset_channel = (with_reset && place == RESET_PLACE) ? NUM_CHANNELS / 2 + 3 : -1;
      send_tile(place, block_tiers, sent_tiers, reset_channel, empty[place]);
      if (reset_channel >= 0) begin
        $display("block %0d: reset in mid-tile at tile %0d, channel %0d", block, place,
                 reset_channel);
        reset_block();
        return;
      end
    end
  endtask

  // Empty places of the blocks from EMPTY_FIRST_BLOCK on: leading empty tiles as at a stream
  // start, a gap, trailing empty tiles, leading ones again, three empty blocks, the last tile
  // alone, data only at the block's ends, then each place alone, then random places
  localparam int EMPTY_STEPS = 17;

  function automatic bit [TILES_PER_BLOCK-1:0] empty_places(int block);
    int step;
    step = block - EMPTY_FIRST_BLOCK;
    if (step < 0) return '0;
    case (step)
      0: return 8'b0000_0111;
      1: return 8'b0010_0100;
      2: return 8'b1110_0000;
      3: return 8'b0000_1111;
      4, 5, 6: return 8'b1111_1111;
      7: return 8'b1000_0000;
      8: return 8'b0111_1110;
      default: begin
        if (step < EMPTY_STEPS) return 8'(1 << (step - 9));
        return 8'($urandom_range(255));
      end
    endcase
  endfunction

  // Full-rate blocks: the throughput block, then empty tiles between sweeps, after a block that
  // ends with data and after empty tiles
  function automatic bit is_full_rate(int block);
    int step;
    step = block - EMPTY_FIRST_BLOCK;
    return block == FULL_RATE_BLOCK || (step >= 2 && step <= 6) || step == 8;
  endfunction

  // Let every beat be taken, and every tier tile sent so far be reported
  task automatic drain_readout();
    wait (source.size() == 0);
    @(posedge clk);
    while (beat.valid) @(posedge clk);
  endtask

  task automatic drain_reports();
    for (int tier = 0; tier < TIERS; tier++) begin
      while (pending[tier].size() != 0) @(posedge clk);
    end
  endtask

  initial begin
    logic [TIERS-1:0] block_tiers;
    bit [TILES_PER_BLOCK-1:0] block_empty;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ring_tiles[0] = RING_TIER1;
    ring_tiles[1] = RING_TIER2;
    ring_tiles[2] = RING_TIER3;
    for (int tier = 0; tier < TIERS; tier++) begin
      next_slot[tier] = 0;
      tiles_checked[tier] = 0;
      faults_reported[tier] = 0;
    end
    errors_injected = 0;
    forced_error_armed = 1'b0;
    forced_error_reports = 0;
    sweep_error_armed = '0;
    block_full_rate = 1'b0;
    offered_at = 0;
    empty_beats_timed = 0;
    empty_wait_max = 0;
    empty_wait_zero = 0;
    sweep_beats = 0;
    after_sweep = 1'b0;
    after_sweep_timed = 0;
    after_sweep_wait_max = 0;
    for (int tier = 0; tier < TIERS; tier++) begin
      sweep_error_reports[tier] = 0;
      empty_tiles_checked[tier] = 0;
      sweep_tiles_checked[tier] = 0;
      gap_tiles_checked[tier]   = 0;
    end
    saturated_high = 0;
    saturated_low = 0;
    masked_samples = 0;
    stalled_cycles = 0;
    stray_writes = 0;
    enable_changes = 0;
    in_reset_phase = 1'b0;
    beats_taken = 0;
    current_block = 0;
    full_rate_first = 0;
    full_rate_last = 0;
    beat.valid = 1'b0;
    beat.channel = '0;
    beat.place = '0;
    beat.enable = '0;
    beat.data = '0;
    beat.empty = 1'b0;
    for (int tier = 0; tier < TIERS; tier++) beat.tier_pos[tier] = '0;
    $display("tier test: seed %0d, %0d channels, %0d blocks", seed, NUM_CHANNELS, NUM_BLOCKS);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int block = 0; block < NUM_BLOCKS; block++) begin
      bit wobble;
      bit full_rate;
      full_rate = is_full_rate(block);
      // Keep the settings of full-rate blocks to their own beats, and start them with every tile
      // before them reported
      if (full_rate && !is_full_rate(block - 1)) begin
        drain_readout();
        drain_reports();
      end
      if (!full_rate && is_full_rate(block - 1)) drain_readout();
      gap_percent = full_rate ? 0 : $urandom_range(30);
      req_ready_percent = full_rate ? 100 : 30 + $urandom_range(70);
      data_ready_percent = full_rate ? 100 : 20 + $urandom_range(80);
      ack_delay_max = full_rate ? FULL_RATE_ACK_DELAY : $urandom_range(ACK_DELAY_MAX);
      ack_error_percent = full_rate ? 0 : (block % 3 == 1 ? 20 : 0);
      case (block)
        0, 1, 2, 6: block_tiers = '1;
        3: block_tiers = '0;
        default: begin
          if (block >= EMPTY_FIRST_BLOCK && block < EMPTY_FIRST_BLOCK + EMPTY_STEPS)
            block_tiers = '1;
          else block_tiers = TIERS'($urandom_range(7));
        end
      endcase
      block_empty = empty_places(block);
      wobble = block >= 7 && block % 2 == 1;
      $display(
          "block %0d: tiers %03b, empty tiles %08b, gaps %0d%%, request ready %0d%%, data ready %0d%%, errors %0d%%%s",
          block, block_tiers, block_empty, gap_percent, req_ready_percent, data_ready_percent,
          ack_error_percent, wobble ? ", enable field changing" : "");
      current_block   = block;
      block_full_rate = full_rate;
      if (block == FORCED_ERROR_BLOCK) forced_error_armed = 1'b1;
      if (block == SWEEP_ERROR_BLOCK) sweep_error_armed = '1;
      run_block(block, block_tiers, block_empty, wobble, block == RESET_BLOCK);
    end

    // Let every tier tile be acknowledged and reported, after a last sweep too
    wait (source.size() == 0);
    req_ready_percent = 100;
    data_ready_percent = 100;
    ack_delay_max = 4;
    repeat (200 + NUM_CHANNELS) @(posedge clk);

    for (int tier = 0; tier < TIERS; tier++) begin
      check(pending[tier].size() == 0, $sformatf(
            "tier %0d: %0d tiles never reported", tier + 1, pending[tier].size()));
      check(bursts[tier].size() == 0 && acks[tier].size() == 0, "bursts left in the engine");
      check(tiles_checked[tier] >= 2 * NUM_BLOCKS / factor_of(tier), $sformatf(
            "tier %0d: only %0d tiles checked", tier + 1, tiles_checked[tier]));
      check(faults_reported[tier] > 0, $sformatf("tier %0d: no failed tile reported", tier + 1));
      $display("tier %0d: %0d tiles checked, %0d reported failed", tier + 1, tiles_checked[tier],
               faults_reported[tier]);
      $display(
          "tier %0d: %0d empty tiles, %0d tiles with a sweep, %0d with empty parts before data",
          tier + 1, empty_tiles_checked[tier], sweep_tiles_checked[tier], gap_tiles_checked[tier]);
      check(
          empty_tiles_checked[tier] > 0 && sweep_tiles_checked[tier] > 0 &&
                gap_tiles_checked[tier] > 0,
          $sformatf(
          "tier %0d: empty tiles, sweeps and empty parts before data all checked", tier + 1));
      check(sweep_error_reports[tier] == 1, $sformatf(
            "tier %0d: tile with the failed sweep burst of block %0d reported %0d times, expected once",
            tier + 1,
            SWEEP_ERROR_BLOCK,
            sweep_error_reports[tier]
            ));
    end
    check(sweep_error_armed == '0, $sformatf(
          "every sweep of block %0d had its failed burst", SWEEP_ERROR_BLOCK));
    $display(
        "empty beats without a sweep at full rate: %0d, %0d taken at once, the longest wait %0d cycles (limit %0d)",
        empty_beats_timed, empty_wait_zero, empty_wait_max, EMPTY_WAIT_LIMIT);
    $display(
        "empty beats without a sweep at full rate after one with a sweep: %0d, the longest wait %0d cycles (limit %0d)",
        after_sweep_timed, after_sweep_wait_max, NUM_CHANNELS + EMPTY_WAIT_LIMIT);
    check(empty_beats_timed > 0 && after_sweep_timed > 0, "empty beats timed at full rate");
    check(sweep_beats > 0, "empty beats that start a sweep");
    // One beat per cycle when memory takes everything at once
    check(full_rate_last - full_rate_first < longint'(TILES_PER_BLOCK * NUM_CHANNELS + 16),
          $sformatf(
          "full-rate block took %0d cycles for %0d beats",
          full_rate_last - full_rate_first + 1,
          TILES_PER_BLOCK * NUM_CHANNELS
          ));
    $display("full-rate block: %0d beats in %0d cycles", TILES_PER_BLOCK * NUM_CHANNELS,
             full_rate_last - full_rate_first + 1);
    check(saturated_high > 0 && saturated_low > 0, "saturation at both ends");
    check(masked_samples > 0, "masked tier samples");
    check(stalled_cycles > 0, "readout held back");
    check(enable_changes > 0, "enable field changed inside a block");
    check(stray_writes == 0, "writes outside the open tier tiles");
    check(!forced_error_armed && forced_error_reports == 1, $sformatf(
          "tier-3 tile with the failed first burst of block %0d reported %0d times, expected once",
          FORCED_ERROR_BLOCK,
          forced_error_reports
          ));
    $display("saturated %0d high and %0d low, %0d masked tier samples, %0d failed bursts",
             saturated_high, saturated_low, masked_samples, errors_injected);
    $display("readout held back for %0d cycles, %0d cycles in all", stalled_cycles, cycle);
    finish_test("tier test");
  end

endmodule

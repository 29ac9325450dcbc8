// Stage-2 dedispersion testbench

module tb_chl_sb2
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 256,
    parameter int NUM_COARSE = 8,
    parameter bit FULL_RUN = 1'b0
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_DMS = NUM_COARSE * FINE_PER_COARSE;
  localparam int S1_BLOCKS = 36;
  localparam int STREAM_BEATS = 16 * S1_BLOCKS;
  localparam int COMPUTE_CYCLES = NUM_DMS * 8 * NUM_SUBBANDS;
  localparam longint WATCHDOG_CYCLES = FULL_RUN ? 2_000_000 : 6_000 * NUM_DMS;
  localparam int NUM_STREAMS = NUM_COARSE * NUM_SUBBANDS;

  // Tier passes: half the coarse DMs, a lead-in of 64 outputs and rings of their own
  localparam int TIER_COARSE = NUM_COARSE / 2;
  localparam int TIER_DMS = TIER_COARSE * FINE_PER_COARSE;
  localparam int TIER_STREAMS = TIER_COARSE * NUM_SUBBANDS;
  localparam int TIER_LEAD = 64;
  localparam int TIER_RING_BLOCKS[NUM_TIERS] = '{36, 37, 40};
  localparam int STREAM_SEED_STEP = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events;
  logic [NUM_TIERS-1:0] tier_clamp;
  logic [FAULT_W-1:0] faults;

  chl_stage_if stage ();
  chl_mem_rd_if s1_rd ();
  chl_dd_if dd ();
  chl_tbl_rd_if #(
      .ADDR_W(SUBBAND_W),
      .DATA_W(FACTOR_W)
  ) k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + DM_W),
      .DATA_W(FACTOR_W)
  ) dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_sweep_rd ();
  logic [FACTOR_W-1:0] k1_top[2];

  logic poison_valid = 1'b0;
  logic [TIER_W-1:0] poison_tier = '0;
  logic [TIER_PART_W-1:0] poison_part = '0;
  logic [RECENT_W-1:0] poison_block = '0;
  logic [$clog2(NUM_COARSE)-1:0] poison_coarse = '0;
  logic [$clog2(NUM_SUBBANDS)-1:0] poison_subband = '0;
  logic poison_failed = 1'b0;

  chl_sb2 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(stage),
      .s1_rd(s1_rd),
      .dd_out(dd),
      .k2_rd(k2_rd),
      .dmf_rd(dmf_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .k1_top(k1_top),
      .poison_valid(poison_valid),
      .poison_tier(poison_tier),
      .poison_part(poison_part),
      .poison_block(poison_block),
      .poison_coarse(poison_coarse),
      .poison_subband(poison_subband),
      .poison_failed(poison_failed),
      .events(events),
      .tier_clamp(tier_clamp),
      .faults(faults)
  );

  always #5 clk = ~clk;

  // Random source, identical in every simulator
  int unsigned rng_state = 32'h1234_5678;
  int unsigned data_seed = 32'h5bd1_e995;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  // Second source for the stage-1 factors, so that the other tables keep their values
  int unsigned sweep_rng_state = 32'h2545_f491;

  function automatic int unsigned sweep_rnd_range(int unsigned low, int unsigned high);
    sweep_rng_state ^= sweep_rng_state << 13;
    sweep_rng_state ^= sweep_rng_state >> 17;
    sweep_rng_state ^= sweep_rng_state << 5;
    return low + sweep_rng_state % (high - low + 1);
  endfunction

  // Stage-1 ring contents, a hash of stream, beat and lane
  function automatic logic signed [S1_SUM_W-1:0] s1_sum(int stream, int beat, int lane);
    int unsigned x;
    x = data_seed ^ (stream * 32'h9e37_79b1) ^ (beat * 32'h85eb_ca6b) ^ (lane * 32'hc2b2_ae35);
    x ^= x >> 16;
    x *= 32'h7feb_352d;
    x ^= x >> 15;
    x *= 32'h846c_a68b;
    x ^= x >> 16;
    return S1_SUM_W'(int'(x % 8192) - 4096);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] s1_beat(int stream, int beat);
    logic [AXI_DATA_W-1:0] data;
    for (int j = 0; j < 16; j++) data[16*j+:16] = s1_sum(stream, beat, j);
    return data;
  endfunction

  // Loop bounds held in variables so that the simulator does not unroll the model
  int subband_count = NUM_SUBBANDS;
  int dm_count = NUM_DMS;

  // Pass in flight
  blk_desc_t current;

  // Pass shape, from the interface specification
  function automatic int pass_outputs(int tier);
    return tier == 0 ? BLOCK_SPECTRA : TIER_LEAD + BLOCK_SPECTRA / (2 ** tier);
  endfunction

  function automatic int pass_trials(int tier);
    return tier == 0 ? NUM_DMS : TIER_DMS;
  endfunction

  // A window holds 384 sums in the base and 192 + L in a tier pass
  function automatic int window_sums(int tier);
    return tier == 0 ? S2_WINDOW_SAMPLES : 192 + BLOCK_SPECTRA / (2 ** tier);
  endfunction

  function automatic int ring_stream_beats(int tier);
    return 16 * (tier == 0 ? S1_BLOCKS : TIER_RING_BLOCKS[tier-1]);
  endfunction

  // Test state
  longint cycle = 0;
  `include "chl_tb_results.svh"
  longint watchdog_mark = 0;
  int read_ready_pct = 80;
  int out_ready_pct = 70;
  int read_error_pct = 0;
  int read_latency_min = 3;
  int read_latency_max = 60;
  int read_timeout_pct = 0;
  int read_timeout = 200;
  int timeouts = 0;
  bit ready_burst = 1'b0;
  bit burst_enable = 1'b1;

  logic [FACTOR_W-1:0] k2_table[2][NUM_SUBBANDS];
  logic [FACTOR_W-1:0] dmf_table[2][NUM_DMS];
  logic [FACTOR_W-1:0] dmc_table[2][NUM_COARSE];
  logic [FACTOR_W-1:0] k1_top_table[2];
  logic [FACTOR_W-1:0] dmf_tier_table[2][NUM_TIERS][TIER_DMS];
  logic [FACTOR_W-1:0] dmc_tier_table[2][NUM_TIERS][TIER_COARSE];
  int bad_table_reads = 0;
  bit group_error[NUM_COARSE];
  bit group_poison[NUM_COARSE];
  bit last_poison[NUM_COARSE];
  bit run_history[S1_RECENT_BLOCKS][NUM_STREAMS];
  bit plan_failed[int][int];
  int blocks_started = 0;
  int read_requests = 0;
  int bad_requests = 0;
  int clamp_events = 0;
  int tier_clamp_pulses[NUM_TIERS] = '{default: 0};
  int unflagged[NUM_PASSES] = '{default: 0};
  int table_faults = 0;
  longint issue_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - watchdog_mark > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      stop_at_watchdog();
    end
    if (events[EV_TABLE_CLAMP]) clamp_events++;
    for (int k = 0; k < NUM_TIERS; k++) if (tier_clamp[k]) tier_clamp_pulses[k]++;
    if (faults[FAULT_TABLE]) table_faults++;
    if (dut.issue) issue_cycles++;
  end

  // Measure how closely a load write follows the last compute read of the same RAM
  longint last_read[8];
  longint closest_write = -1;

  always @(posedge clk) begin
    for (int ram = 0; ram < 8; ram++) begin
      if (dut.u_buffer.ram_read[ram]) last_read[ram] = cycle;
      if (dut.u_buffer.ram_write[ram] && last_read[ram] > 0 &&
          (closest_write < 0 || cycle - last_read[ram] < closest_write))
        closest_write = cycle - last_read[ram];
    end
  end

  // Table reads with two cycles of latency
  logic [FACTOR_W-1:0] k2_stage;
  logic [FACTOR_W-1:0] dmf_stage;
  logic [FACTOR_W-1:0] dmc_stage;

  // The tier sits above the entry; tier k answers from its own table
  function automatic logic [FACTOR_W-1:0] dmf_entry(bit bank, int tier, int entry);
    if (tier == 0) return dmf_table[bank][entry];
    if (entry >= TIER_DMS) begin
      bad_table_reads++;
      return 'x;
    end
    return dmf_tier_table[bank][tier-1][entry];
  endfunction

  function automatic logic [FACTOR_W-1:0] dmc_entry(bit bank, int tier, int entry);
    if (tier == 0) return dmc_table[bank][entry];
    if (entry >= TIER_COARSE) begin
      bad_table_reads++;
      return 'x;
    end
    return dmc_tier_table[bank][tier-1][entry];
  endfunction

  always @(posedge clk) begin
    if (k2_rd.en) k2_stage <= k2_table[k2_rd.bank][k2_rd.addr];
    if (dmf_rd.en) begin
      dmf_stage <=
          dmf_entry(dmf_rd.bank, int'(dmf_rd.addr[DM_W+:TIER_W]), int'(dmf_rd.addr[DM_W-1:0]));
    end
    if (dmc_sweep_rd.en) begin
      dmc_stage <= dmc_entry(
          dmc_sweep_rd.bank,
          int'(dmc_sweep_rd.addr[COARSE_W+:TIER_W]),
          int'(dmc_sweep_rd.addr[COARSE_W-1:0])
      );
    end
    k2_rd.data <= k2_stage;
    dmf_rd.data <= dmf_stage;
    dmc_sweep_rd.data <= dmc_stage;
  end

  // The highest channel's K1 entry of each bank, held in flops
  always_comb k1_top = k1_top_table;

  // Read responder, beats returned out of order
  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    logic [RUN_W-1:0] beat;
    int stream;
    int address;
    bit timed_out;
    bit planned;
    bit in_window;
  } read_beat_t;

  read_beat_t read_pending[$];

  // Planned error in every request of one stream, on the beat error_from_end from the window's
  // end (0 the beat after the window, -1 its last beat)
  int error_stream = -1;
  int error_from_end = 0;
  int planned_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_rd.req_ready <= 1'b0;
      s1_rd.rsp_valid <= 1'b0;
      read_pending.delete();
    end else begin
      s1_rd.rsp_valid <= 1'b0;
      if (s1_rd.req_valid && s1_rd.req_ready) begin
        longint due;
        int returned;
        int tier;
        int run;
        int ring_beats;
        int first_beat;
        int beats;
        read_requests++;
        tier = int'(s1_rd.req.tier);
        run = int'(s1_rd.req.beats);
        ring_beats = ring_stream_beats(tier);
        first_beat = -1;
        beats = 0;
        if (s1_rd.req.ring != RING_S1 || tier != int'(current.tier) ||
            s1_rd.req.stream >= (tier == 0 ? NUM_STREAMS : TIER_STREAMS)) begin
          bad_requests++;
        end else begin
          window_span(current, int'(s1_rd.req.stream), first_beat, beats);
          if (int'(s1_rd.req.offset) != first_beat || run != beats) begin
            if (bad_requests < 5) begin
              $display("  request of stream %0d: beats %0d from %0d, expected %0d from %0d",
                       s1_rd.req.stream, run, s1_rd.req.offset, beats, first_beat);
            end
            bad_requests++;
          end
        end
        due = cycle + rnd_range(read_latency_min, read_latency_max);
        // A timed-out run returns its first beats, and the rest as errors at the timeout
        returned = run;
        if (rnd_range(1, 100) <= read_timeout_pct) begin
          returned = rnd_range(0, run - 1);
          timeouts++;
        end
        for (int k = 0; k < run; k++) begin
          read_beat_t entry;
          entry.timed_out = k >= returned;
          entry.planned = int'(s1_rd.req.stream) == error_stream && k == beats + error_from_end;
          entry.in_window = k < beats;
          entry.due = entry.timed_out ? cycle + read_timeout : due + rnd_range(0, 8);
          entry.tag = s1_rd.req.tag;
          entry.beat = RUN_W'(k);
          entry.stream = int'(s1_rd.req.stream) + STREAM_SEED_STEP * tier;
          entry.address = (int'(s1_rd.req.offset) + k) % ring_beats;
          read_pending.push_back(entry);
        end
      end
      s1_rd.req_ready <= rnd_range(1, 100) <= read_ready_pct;
      if (read_pending.size() > 0) begin
        int pick;
        pick = rnd_range(0, read_pending.size() > 16 ? 15 : read_pending.size() - 1);
        if (read_pending[pick].due <= cycle) begin
          bit error;
          error = rnd_range(1, 1000) <= read_error_pct || read_pending[pick].timed_out ||
              read_pending[pick].planned;
          planned_errors += int'(read_pending[pick].planned);
          s1_rd.rsp_valid <= 1'b1;
          s1_rd.rsp_tag <= read_pending[pick].tag;
          s1_rd.rsp_beat <= read_pending[pick].beat;
          s1_rd.rsp_error <= error;
          s1_rd.rsp_data <= error ? ~s1_beat(
              read_pending[pick].stream, read_pending[pick].address
          ) : s1_beat(
              read_pending[pick].stream, read_pending[pick].address
          );
          // Only a beat that holds sums of the window fails its group
          if (error && read_pending[pick].in_window) begin
            group_error[(read_pending[pick].stream%STREAM_SEED_STEP)/NUM_SUBBANDS] = 1'b1;
          end
          read_pending.delete(pick);
        end
      end
    end
  end

  // Output sink with bursts of back-pressure
  always @(posedge clk) begin
    if (!rst_n) begin
      dd.ready <= 1'b0;
    end else begin
      if (rnd_range(1, 200) == 1) ready_burst = burst_enable && !ready_burst;
      dd.ready <= !ready_burst && rnd_range(1, 100) <= out_ready_pct;
    end
  end

  // Table generation
  typedef enum {
    TABLES_PLAIN,
    TABLES_LIMIT,
    TABLES_CLAMP
  } table_mode_e;

  function automatic int raw_delay(logic [FACTOR_W-1:0] factor, logic [FACTOR_W-1:0] dm);
    longint product;
    product = longint'(factor) * longint'(dm) + 32768;
    return int'(product >> DELAY_FRAC);
  endfunction

  function automatic void fill_tables(bit bank, table_mode_e mode, int base);
    int step;
    step = 7500 / NUM_DMS > 7 ? 7 : 7500 / NUM_DMS;
    for (int s = 0; s < subband_count; s++) begin
      k2_table[bank][s] = FACTOR_W'(rnd_range(0, 65535));
      if (mode == TABLES_LIMIT && s % 2 == 1) k2_table[bank][s] = 16'hffff;
    end
    if (mode != TABLES_CLAMP) k2_table[bank][0] = '0;
    for (int dm = 0; dm < dm_count; dm++) begin
      if (mode == TABLES_CLAMP) dmf_table[bank][dm] = FACTOR_W'(rnd_range(0, 12000));
      else dmf_table[bank][dm] = FACTOR_W'(base + step * dm + int'(rnd_range(0, step - 1)));
    end
    if (mode == TABLES_LIMIT) begin
      for (int f = 0; f < FINE_PER_COARSE; f++) begin
        dmf_table[bank][NUM_DMS-FINE_PER_COARSE+f] = FACTOR_W'(DELAY2_MAX - SPREAD_MAX + (SPREAD_MAX * f) / 15);
      end
    end

    // Stage-1 factors of the highest channel. At the limit K1 is 0xffff, so the delay equals
    // DMC, which steps across 511.
    for (int d = 0; d < NUM_COARSE; d++) begin
      case (mode)
        TABLES_PLAIN: dmc_table[bank][d] = FACTOR_W'(sweep_rnd_range(0, 65535));
        TABLES_LIMIT: dmc_table[bank][d] = FACTOR_W'(DELAY1_MAX - NUM_COARSE / 2 + d);
        default: dmc_table[bank][d] = FACTOR_W'(sweep_rnd_range(20000, 65535));
      endcase
    end
    case (mode)
      TABLES_PLAIN: k1_top_table[bank] = FACTOR_W'(sweep_rnd_range(0, 500));
      TABLES_LIMIT: k1_top_table[bank] = '1;
      default: k1_top_table[bank] = FACTOR_W'(sweep_rnd_range(1000, 3000));
    endcase
  endfunction

  // Reference delays of one DM trial, of the base or of a tier
  function automatic bit trial_delays(bit bank, int dm, output int delays[NUM_SUBBANDS],
                                      input int tier = 0);
    bit clamp;
    int group;
    clamp = 1'b0;
    group = dm / FINE_PER_COARSE;
    for (int s = 0; s < subband_count; s++) begin
      int raw;
      int top;
      int u;
      top = raw_delay(k2_table[bank][s],
                      dmf_entry(bank, tier, FINE_PER_COARSE * group + FINE_PER_COARSE - 1));
      if (top > DELAY2_MAX) top = DELAY2_MAX;
      raw = raw_delay(k2_table[bank][s], dmf_entry(bank, tier, dm));
      u   = raw > DELAY2_MAX ? DELAY2_MAX : raw;
      if (raw > DELAY2_MAX) clamp = 1'b1;
      if (u < top - SPREAD_MAX) begin
        u = top - SPREAD_MAX;
        clamp = 1'b1;
      end
      if (u > top) begin
        u = top;
        clamp = 1'b1;
      end
      delays[s] = u;
    end
    return clamp;
  endfunction

  // Largest stage-2 delay of one DM trial
  function automatic int trial_sweep(bit bank, int dm);
    int delays  [NUM_SUBBANDS];
    int largest;
    void'(trial_delays(bank, dm, delays));
    largest = 0;
    for (int s = 0; s < subband_count; s++) if (delays[s] > largest) largest = delays[s];
    return largest;
  endfunction

  // Stage-1 sum at an absolute time of the pass's units, read through the ring layout: the pass
  // wrote time J at position 256 s1_block + s1_part * L of its tier's ring
  function automatic logic signed [S1_SUM_W-1:0] s1_at(blk_desc_t desc, int stream, longint index);
    int tier;
    longint first;
    longint pos;
    longint ring;
    tier  = int'(desc.tier);
    first = longint'(desc.index) >> tier;
    pos   = longint'(desc.s1_block) * BLOCK_SPECTRA + (index - first);
    if (tier != 0) pos += longint'(desc.s1_part) * (BLOCK_SPECTRA >> tier);
    ring = longint'(ring_stream_beats(tier)) * 16;
    pos  = pos % ring;
    if (pos < 0) pos += ring;
    return s1_sum(stream + STREAM_SEED_STEP * tier, int'(pos / 16), int'(pos % 16));
  endfunction

  // Window of a request by the specification: the ring beat that holds its first sum, I - top in
  // the base and J - 64 - top in a tier pass, and the number of beats that hold its sums
  function automatic void window_span(blk_desc_t desc, int stream, output int first_beat,
                                      output int beats);
    int tier;
    int group;
    int top;
    longint start;
    longint ring;
    tier = int'(desc.tier);
    group = stream / NUM_SUBBANDS;
    top = raw_delay(
        k2_table[desc.bank][stream%NUM_SUBBANDS],
        dmf_entry(
            desc.bank, tier, FINE_PER_COARSE * group + FINE_PER_COARSE - 1)
    );
    if (top > DELAY2_MAX) top = DELAY2_MAX;
    start = longint'(desc.s1_block) * BLOCK_SPECTRA - top;
    if (tier != 0) start += longint'(desc.s1_part) * (BLOCK_SPECTRA >> tier) - TIER_LEAD;
    ring  = longint'(ring_stream_beats(tier)) * 16;
    start = start % ring;
    if (start < 0) start += ring;
    first_beat = int'(start / 16);
    beats = int'((start % 16 + window_sums(tier) + 15) / 16);
  endfunction

  // Expected sweep of a DM trial, and the trials seen with each term clamped
  int sweep_delta1_clamps = 0;
  int sweep_delta2_clamps = 0;
  int sweep_errors;

  function automatic int expected_sweep(bit bank, int dm, int top_delay, int tier = 0);
    int delta1;
    int raw;
    delta1 = raw_delay(k1_top_table[bank], dmc_entry(bank, tier, dm / FINE_PER_COARSE));
    if (delta1 > DELAY1_MAX) begin
      delta1 = DELAY1_MAX;
      sweep_delta1_clamps++;
    end
    raw = raw_delay(k2_table[bank][NUM_SUBBANDS-1], dmf_entry(bank, tier, dm));
    if (raw != top_delay) sweep_delta2_clamps++;
    return delta1 + top_delay;
  endfunction

  // Expected series of the DM trial in flight
  int expect_sweep;
  logic signed [S2_SUM_W-1:0] expect_value[BLOCK_SPECTRA];
  bit expect_flag[BLOCK_SPECTRA];
  bit expect_masked[BLOCK_SPECTRA];
  blk_desc_t queued;
  bit queued_valid = 1'b0;
  bit first_clamp;
  bit first_error;
  int expect_dm;
  int expect_time;
  int mismatches;
  int order_errors;
  int samples;
  bit block_clamp;
  int mask_flags;
  int low_dm_mask_flags;
  int probe_dm = -1;
  logic probe_flag;
  bit got_flag[NUM_DMS][BLOCK_SPECTRA];
  bit got_fault[NUM_DMS][BLOCK_SPECTRA];

  // Spectrum masks of the blocks presented since reset. Blocks outside the current run of
  // consecutive blocks were never seen by the stage, so their spectra count as not masked.
  logic [BLOCK_SPECTRA-1:0] presented[longint];
  longint run_first = -1;
  longint run_last = -1;
  localparam int MASK_REACH = DELAY2_MAX + 1;
  int mask_prefix[MASK_REACH+BLOCK_SPECTRA+1];
  longint mask_base;
  int mask_frac = 128;

  function automatic bit spectrum_masked(longint index);
    longint block;
    if (index < 0 || index < longint'(current.history_start)) return 1'b0;
    block = index / BLOCK_SPECTRA;
    if (block < run_first || block > run_last) return 1'b0;
    return presented[block][index%BLOCK_SPECTRA];
  endfunction

  // Prefix counts of masked spectra over every window of the block
  function automatic void build_mask_prefix();
    mask_base = longint'(current.index) - MASK_REACH;
    mask_prefix[0] = 0;
    for (int k = 0; k < MASK_REACH + BLOCK_SPECTRA; k++) begin
      mask_prefix[k+1] = mask_prefix[k] + int'(spectrum_masked(mask_base + k));
    end
  endfunction

  function automatic int masked_in(longint first, longint last);
    return mask_prefix[last-mask_base+1] - mask_prefix[first-mask_base];
  endfunction

  function automatic void present_block(longint index, logic [BLOCK_SPECTRA-1:0] mask);
    longint block;
    block = index / BLOCK_SPECTRA;
    if (run_last < 0 || block != run_last + 1) begin
      presented.delete();
      run_first = block;
    end
    presented[block] = mask;
    run_last = block;
  endfunction

  function automatic void forget_blocks();
    presented.delete();
    run_first = -1;
    run_last  = -1;
  endfunction

  // A tier trial's samples start 64 tier samples before J = I / D, the lead-in
  task automatic build_trial(int dm);
    int delays[NUM_SUBBANDS];
    int largest;
    int group;
    int tier;
    longint first;
    tier  = int'(current.tier);
    first = tier == 0 ? longint'(current.index) : (longint'(current.index) >> tier) - TIER_LEAD;
    if (trial_delays(current.bank, dm, delays, tier)) block_clamp = 1'b1;
    expect_sweep = expected_sweep(current.bank, dm, delays[NUM_SUBBANDS-1], tier);
    group = dm / FINE_PER_COARSE;
    largest = 0;
    for (int s = 0; s < subband_count; s++) if (delays[s] > largest) largest = delays[s];
    for (int t = 0; t < pass_outputs(tier); t++) begin
      logic signed [S2_SUM_W-1:0] sum;
      int masked;
      sum = '0;
      for (int s = 0; s < subband_count; s++) begin
        sum += S2_SUM_W'(s1_at(current, group * NUM_SUBBANDS + s, first + t - delays[s]));
      end
      masked = masked_in(first + t - largest, first + t);
      expect_masked[t] = 256 * masked > mask_frac * (largest + 1);
      expect_flag[t] = group_error[group] || group_poison[group] || expect_masked[t] ||
          first + t - largest - DELAY1_MAX < longint'(current.history_start);
      expect_value[t] = expect_flag[t] ? '0 : sum;
    end
  endtask

  // Check every transfer against the reference
  always @(posedge clk) begin
    if (rst_n && dd.valid && dd.ready) begin
      dd_sample_t sample;
      bit ok;
      int outputs;
      sample  = dd.sample;
      outputs = pass_outputs(int'(current.tier));
      if (expect_time == 0) build_trial(expect_dm);
      ok = sample.dm == DM_W'(expect_dm) && sample.time_offset == BLOCK_W'(expect_time) &&
          sample.tier == current.tier && sample.dm_first == (expect_time == 0) &&
          sample.dm_last == (expect_time == outputs - 1) &&
          sample.block_last == (expect_time == outputs - 1 &&
                                expect_dm == pass_trials(int'(current.tier)) - 1) &&
          sample.block_index == current.index && sample.bank == current.bank && sample.fault ==
          (current.fault || group_error[expect_dm/FINE_PER_COARSE] ||
           group_poison[expect_dm/FINE_PER_COARSE]) && sample.flush == current.flush;
      if (!ok) begin
        if (order_errors < 5) begin
          $display("  order: got dm %0d t %0d flush %0b, expected dm %0d t %0d flush %0b",
                   sample.dm, sample.time_offset, sample.flush, expect_dm, expect_time,
                   current.flush);
        end
        order_errors++;
      end
      if (sample.sweep !== SWEEP_W'(expect_sweep)) begin
        if (sweep_errors < 5) begin
          $display("  dm %0d t %0d: sweep %0d, expected %0d", expect_dm, expect_time, sample.sweep,
                   expect_sweep);
        end
        sweep_errors++;
      end
      if (sample.value !== expect_value[expect_time] || sample.flag !== expect_flag[expect_time])
      begin
        if (mismatches < 5) begin
          $display("  dm %0d t %0d: got %0d flag %0b, expected %0d flag %0b", expect_dm,
                   expect_time, sample.value, sample.flag, expect_value[expect_time],
                   expect_flag[expect_time]);
        end
        mismatches++;
      end
      if (expect_masked[expect_time]) begin
        mask_flags++;
        if (expect_dm < FINE_PER_COARSE) low_dm_mask_flags++;
      end
      if (expect_dm == probe_dm && expect_time == 0) probe_flag = sample.flag;
      if (!sample.flag) unflagged[sample.tier]++;
      if (expect_dm < NUM_DMS) begin
        got_flag[expect_dm][expect_time]  = sample.flag;
        got_fault[expect_dm][expect_time] = sample.fault;
      end
      samples++;
      expect_time++;
      if (expect_time == outputs) begin
        expect_time = 0;
        expect_dm++;
      end

      // Follow into the block offered behind this one
      if (expect_dm == NUM_DMS && queued_valid) begin
        first_clamp = block_clamp;
        first_error = 1'b0;
        foreach (group_error[i]) begin
          first_error |= group_error[i];
          group_error[i] = 1'b0;
        end
        block_clamp = 1'b0;
        current = queued;
        queued_valid = 1'b0;
        present_block(longint'(current.index), current.spectrum_mask);
        build_mask_prefix();
        expect_dm = 0;
      end
    end
  end

  // Count the blocks since reset, as stage 1 numbers its runs
  always @(posedge clk) begin
    if (!rst_n) blocks_started <= 0;
    else if (stage.start && stage.desc.tier == '0) blocks_started <= blocks_started + 1;
  end

  // Write one stage-1 run result to the poison map, as stage 1 does when its last burst is
  // acknowledged
  task automatic send_run(int tier, int part, int block, int stream, bit run_failed);
    @(posedge clk);
    poison_valid   <= 1'b1;
    poison_tier    <= TIER_W'(tier);
    poison_part    <= TIER_PART_W'(part);
    poison_block   <= RECENT_W'(block);
    poison_coarse  <= $bits(poison_coarse)'(stream / NUM_SUBBANDS);
    poison_subband <= $bits(poison_subband)'(stream % NUM_SUBBANDS);
    poison_failed  <= run_failed;
    @(posedge clk);
    poison_valid <= 1'b0;
  endtask

  // Return the poison port to the base pass after a series of tier results
  task automatic end_tier_runs();
    @(posedge clk);
    poison_valid <= 1'b0;
    poison_tier  <= '0;
    poison_part  <= '0;
  endtask

  // Report one stage-1 run result of a base block
  task automatic report_run(int block, int stream, bit run_failed);
    run_history[block%S1_RECENT_BLOCKS][stream] = run_failed;
    send_run(0, 0, block, stream, run_failed);
  endtask

  // Mark every run of every recent block as written without error
  task automatic clear_poison();
    $display("clearing the run results of %0d blocks", S1_RECENT_BLOCKS);
    for (int b = 0; b < S1_RECENT_BLOCKS; b++) begin
      for (int q = 0; q < NUM_STREAMS; q++) report_run(b, q, 1'b0);
    end
  endtask

  // Report the runs of the block about to start, failing the planned ones
  task automatic report_block_runs();
    int block;
    block = blocks_started;
    for (int q = 0; q < NUM_STREAMS; q++) begin
      bit run_failed;
      run_failed = plan_failed.exists(block) && plan_failed[block].exists(q);
      report_run(block, q, run_failed);
    end
    plan_failed.delete(block);
  endtask

  // Reference: a group is flagged when the window of one of its subbands, I - top ... I - top + 383,
  // overlaps the slot of a block since reset whose run for that stream failed
  function automatic void find_poisoned_groups(bit bank);
    int block;
    block = blocks_started;
    foreach (group_poison[d]) group_poison[d] = 1'b0;
    for (int d = 0; d < NUM_COARSE; d++) begin
      for (int s = 0; s < subband_count; s++) begin
        int top;
        top = raw_delay(k2_table[bank][s], dmf_table[bank][FINE_PER_COARSE*d+FINE_PER_COARSE-1]);
        if (top > DELAY2_MAX) top = DELAY2_MAX;
        for (int back = 0; back <= block && back <= S2_REACH_BLOCKS; back++) begin
          if (BLOCK_SPECTRA * back >= top - (S2_WINDOW_SAMPLES - 1) &&
              BLOCK_SPECTRA * back - (BLOCK_SPECTRA - 1) <= top &&
              run_history[(block-back)%S1_RECENT_BLOCKS][d*NUM_SUBBANDS+s])
            group_poison[d] = 1'b1;
        end
      end
    end
  endfunction

  // Fail stage-1 runs at the edges of the windows of the last block of a run of blocks
  task automatic run_poisoned(string name, longint index, int s1_block, int base);
    int last;
    int leads;
    int groups;
    int failures;
    fill_tables(1'b0, TABLES_PLAIN, base);
    plan_failed.delete();
    leads = 0;
    for (int d = 0; d < NUM_COARSE; d++) begin
      int s;
      int top;
      int oldest;
      int newest;
      top = 0;
      s   = 0;
      for (int k = 0; k < subband_count; k++) begin
        int t;
        t = raw_delay(k2_table[0][k], dmf_table[0][FINE_PER_COARSE*d+FINE_PER_COARSE-1]);
        if (t > top) begin
          top = t;
          s   = k;
        end
      end
      if (top > DELAY2_MAX) top = DELAY2_MAX;
      oldest = (top + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;
      if (oldest + 1 > leads) leads = oldest + 1;
    end
    last = blocks_started + leads;
    failures = 0;
    for (int d = 0; d < NUM_COARSE; d++) begin
      int s;
      int top;
      int back;
      s   = int'(rnd_range(0, NUM_SUBBANDS - 1));
      top = raw_delay(k2_table[0][s], dmf_table[0][FINE_PER_COARSE*d+FINE_PER_COARSE-1]);
      if (top > DELAY2_MAX) top = DELAY2_MAX;
      case (d % 4)
        0: back = (top + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;
        1: back = (top + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 1;
        2: back = top > S2_WINDOW_SAMPLES - 1 ? (top - 128) / BLOCK_SPECTRA : 0;
        default: back = top > S2_WINDOW_SAMPLES - 1 ? (top - 128) / BLOCK_SPECTRA - 1 : -1;
      endcase
      if (back < 0 || back > leads) continue;
      plan_failed[last-back][d*NUM_SUBBANDS+s] = 1'b1;
      failures++;
    end
    $display("%0d stage-1 runs fail over %0d blocks", failures, leads + 1);
    for (int k = 0; k <= leads; k++) begin
      run_block($sformatf("%s, %0d of %0d", name, k + 1, leads + 1),
                index + BLOCK_SPECTRA * (k - leads), 0, 1'b0, (s1_block + k) % S1_BLOCKS, 1'b0,
                TABLES_PLAIN, base, 1'b0, '0, 1'b1);
    end
    groups = 0;
    foreach (last_poison[d]) groups += int'(last_poison[d]);
    check(groups > 0 && groups < NUM_COARSE, $sformatf(
          "%0d of %0d groups flagged in the last block", groups, NUM_COARSE));
  endtask

  // Fail a time-major read of one subband in the first block of a run. Stage 1 then reports the
  // runs of that subband failed for every coarse DM, and each group must be flagged in the blocks
  // whose window of that subband reaches the first block's slot.
  task automatic run_read_poisoned(string name, longint index, int s1_block, int base);
    int first;
    int leads;
    int subband;
    int flagged_blocks[NUM_COARSE];
    int never_flagged;
    int clean;
    fill_tables(1'b0, TABLES_PLAIN, base);
    plan_failed.delete();
    // Take the subband of the largest factor, whose windows reach back over several blocks
    subband = 0;
    for (int k = 1; k < NUM_SUBBANDS; k++) if (k2_table[0][k] > k2_table[0][subband]) subband = k;
    leads = 0;
    for (int d = 0; d < NUM_COARSE; d++) begin
      int top;
      top = raw_delay(k2_table[0][subband], dmf_table[0][FINE_PER_COARSE*d+FINE_PER_COARSE-1]);
      if (top > DELAY2_MAX) top = DELAY2_MAX;
      if ((top + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA > leads)
        leads = (top + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;
    end
    first = blocks_started;
    for (int d = 0; d < NUM_COARSE; d++) plan_failed[first][d*NUM_SUBBANDS+subband] = 1'b1;
    $display("a time-major read of subband %0d fails in the first of %0d blocks", subband,
             leads + 1);
    foreach (flagged_blocks[d]) flagged_blocks[d] = 0;
    clean = 0;
    for (int k = 0; k <= leads; k++) begin
      run_block($sformatf("%s, %0d of %0d", name, k + 1, leads + 1), index + BLOCK_SPECTRA * k, 0,
                1'b0, (s1_block + k) % S1_BLOCKS, 1'b0, TABLES_PLAIN, base, 1'b0, '0, 1'b1);
      foreach (last_poison[d]) begin
        flagged_blocks[d] += int'(last_poison[d]);
        clean += int'(!last_poison[d]);
      end
    end
    never_flagged = 0;
    foreach (flagged_blocks[d]) never_flagged += int'(flagged_blocks[d] == 0);
    check(never_flagged == 0, $sformatf(
          "%0d coarse groups never flagged for the failed read", never_flagged));
    check(clean > 0, "some groups of these blocks are not flagged");
  endtask

  // Running counts at the start of the pass under test
  int clamp_mark;
  int table_fault_mark;
  longint issue_mark;

  // Clear the results of the pass under test and mark the running counts
  function automatic void start_results();
    mask_flags = 0;
    low_dm_mask_flags = 0;
    foreach (got_flag[dm, t]) got_flag[dm][t] = 1'b0;
    foreach (got_fault[dm, t]) got_fault[dm][t] = 1'b0;
    expect_dm = 0;
    expect_time = 0;
    mismatches = 0;
    order_errors = 0;
    sweep_errors = 0;
    samples = 0;
    block_clamp = 1'b0;
    watchdog_mark = cycle;
    read_requests = 0;
    bad_requests = 0;
    clamp_mark = clamp_events;
    table_fault_mark = table_faults;
    issue_mark = issue_cycles;
  endfunction

  // Offer one pass and take it off the port once the stage starts it
  task automatic offer_pass(blk_desc_t desc);
    @(posedge clk);
    stage.desc  <= desc;
    stage.avail <= 1'b1;
    @(posedge clk iff stage.start);
    stage.avail <= 1'b0;
  endtask

  // Run one pass to its done pulse and give its fault bits
  task automatic drive_pass(blk_desc_t desc, longint nominal,
                            output logic [FAULT_W-1:0] fault_bits);
    longint start_cycle;
    offer_pass(desc);
    start_cycle = cycle;
    @(posedge clk iff stage.done);
    fault_bits = stage.fault;
    $display("  done after %0d cycles, %0d compute cycles (%0d nominal)", cycle - start_cycle,
             issue_cycles - issue_mark, nominal);
  endtask

  // Show the closest load write after a compute read, and start a new measure
  function automatic void show_closest_write();
    $display("  closest load write after a compute read of the same RAM: %0d cycles",
             closest_write);
    closest_write = -1;
  endfunction

  // Count the groups flagged by read errors and by failed runs, and clear the poison flags
  function automatic void take_flagged_groups(output bit any_error, output int error_groups,
                                              output int poison_groups);
    any_error = 1'b0;
    error_groups = 0;
    foreach (group_error[i]) begin
      any_error |= group_error[i];
      error_groups += int'(group_error[i]);
    end
    poison_groups = 0;
    foreach (group_poison[i]) poison_groups += int'(group_poison[i]);
    last_poison = group_poison;
    foreach (group_poison[i]) group_poison[i] = 1'b0;
  endfunction

  // Check the stream of samples and requests of the passes since start_results
  function automatic void check_stream(int requests, int sample_count, longint compute_cycles);
    check(read_requests == requests, $sformatf(
          "%0d window requests, expected %0d", read_requests, requests));
    check(bad_requests == 0, "window request fields");
    check(samples == sample_count, $sformatf("%0d samples", samples));
    check(order_errors == 0, $sformatf("%0d samples out of order or with wrong fields", order_errors
          ));
    check(mismatches == 0, $sformatf("%0d dedispersed samples differ", mismatches));
    check(sweep_errors == 0, $sformatf("%0d samples with a wrong sweep", sweep_errors));
    check(issue_cycles - issue_mark == compute_cycles, "compute cycle count");
  endfunction

  // Check the fault bits and the table fault pulses of one pass
  function automatic void check_pass_faults(logic [FAULT_W-1:0] fault_bits, bit any_error);
    check(fault_bits[FAULT_TABLE] == block_clamp, $sformatf(
          "table fault %0b, expected %0b", fault_bits[FAULT_TABLE], block_clamp));
    check(fault_bits[FAULT_RRESP] == any_error, "read error fault");
    check(table_faults - table_fault_mark == int'(block_clamp), "table fault pulse count");
  endfunction

  // Reset the stage some cycles into the pass that the model follows, then check that every
  // port is quiet
  task automatic reset_in_pass(blk_desc_t desc, int delay);
    int busy_ports;
    watchdog_mark = cycle;
    offer_pass(desc);
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    forget_tiers();
    forget_blocks();
    @(posedge clk);
    busy_ports = 0;
    repeat (4) begin
      @(posedge clk);
      busy_ports += int'(s1_rd.req_valid) + int'(dd.valid) + int'(stage.start) +
          int'(stage.done) + int'(events != '0) + int'(tier_clamp != '0) + int'(faults != '0);
    end
    check(busy_ports == 0, $sformatf("%0d port cycles active in reset", busy_ports));
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Run one block through the stage
  task automatic run_block(string name, longint index, longint history, bit bank, int s1_block,
                           bit fault, table_mode_e mode, int base, bit flush = 1'b0,
                           logic [BLOCK_SPECTRA-1:0] mask = '0, bit keep_tables = 1'b0);
    blk_desc_t desc;
    logic [FAULT_W-1:0] fault_bits;
    bit any_error;
    int error_groups;
    int poison_groups;

    if (!keep_tables) fill_tables(bank, mode, base);
    foreach (group_error[i]) group_error[i] = 1'b0;
    report_block_runs();
    find_poisoned_groups(bank);
    desc = '0;
    desc.index = INDEX_W'(index);
    desc.history_start = INDEX_W'(history);
    desc.bank = bank;
    desc.fault = fault;
    desc.flush = flush;
    desc.s1_block = RING_POS_W'(s1_block);
    desc.spectrum_mask = mask;
    current = desc;
    cfg.mask_frac = 8'(mask_frac);
    present_block(index, mask);
    build_mask_prefix();
    start_results();
    probe_flag = 1'bx;
    $display("block %s: index %0d, history %0d, bank %0d, slot %0d, flush %0b, %0d masked spectra",
             name, index, history, bank, s1_block, flush, $countones(mask));

    drive_pass(desc, COMPUTE_CYCLES, fault_bits);
    show_closest_write();
    repeat (2) @(posedge clk);

    take_flagged_groups(any_error, error_groups, poison_groups);
    if (error_groups > 0) $display("  %0d groups flagged by read errors", error_groups);
    if (poison_groups > 0) $display("  %0d groups flagged by failed stage-1 runs", poison_groups);
    if (mask_flags > 0) begin
      $display("  %0d samples flagged by the masked fraction, %0d in coarse group 0", mask_flags,
               low_dm_mask_flags);
    end
    check_stream(NUM_COARSE * NUM_SUBBANDS, NUM_DMS * BLOCK_SPECTRA, COMPUTE_CYCLES);
    check_pass_faults(fault_bits, any_error);
    check(clamp_events - clamp_mark == int'(block_clamp), "clamp event count");
    $display("  %0d passed, %0d failed so far", passed, failed);
  endtask

  // Mask the oldest spectra of the first window of one trial, up to the fraction or one past it
  task automatic run_edge(string name, longint last_block, int dm, bit over);
    int span;
    int limit;
    longint index;
    longint first;
    logic [BLOCK_SPECTRA-1:0] masks[longint];

    fill_tables(1'b0, TABLES_PLAIN, 300);
    span  = trial_sweep(1'b0, dm) + 1;
    limit = mask_frac * span / 256 + int'(over);
    index = last_block * BLOCK_SPECTRA;
    first = index - span + 1;
    $display("edge %s: dm %0d, window of %0d spectra, %0d masked, fraction %0d/256", name, dm,
             span, limit, mask_frac);

    for (longint block = first / BLOCK_SPECTRA; block <= last_block; block++) masks[block] = '0;
    for (longint i = first; i < first + limit; i++) begin
      masks[i/BLOCK_SPECTRA][i%BLOCK_SPECTRA] = 1'b1;
    end

    probe_dm = -1;
    for (longint block = first / BLOCK_SPECTRA; block < last_block; block++) begin
      run_block($sformatf("%s, lead-in", name), block * BLOCK_SPECTRA, 0, 1'b0,
                int'(block % S1_BLOCKS), 1'b0, TABLES_PLAIN, 300, 1'b0, masks[block], 1'b1);
    end
    probe_dm = dm;
    run_block(name, index, 0, 1'b0, int'(last_block % S1_BLOCKS), 1'b0, TABLES_PLAIN, 300, 1'b0,
              masks[last_block], 1'b1);
    check(probe_flag === over, $sformatf("dm %0d t 0 flag %0b, expected %0b", dm, probe_flag, over
          ));
    probe_dm = -1;
  endtask

  // Lose the first spectra of a block at the default fraction. Trial 0 is given no sweep, and
  // each of its samples made from a fill must be flagged. The last trial sweeps over twice the
  // gap and must not be flagged at all.
  task automatic run_gap(longint block, int gap);
    int zero_flags;
    int zero_clear;
    int wide_flags;
    int zero_sweep;
    int wide_sweep;
    logic [BLOCK_SPECTRA-1:0] mask;

    mask = '0;
    for (int k = 0; k < gap; k++) mask[k] = 1'b1;
    fill_tables(1'b0, TABLES_PLAIN, 0);
    dmf_table[0][0] = '0;
    k2_table[0][NUM_SUBBANDS-1] = '1;
    zero_sweep = trial_sweep(1'b0, 0);
    wide_sweep = trial_sweep(1'b0, NUM_DMS - 1);
    $display("gap of %0d spectra: trial 0 sweep %0d, trial %0d sweep %0d", gap, zero_sweep,
             NUM_DMS - 1, wide_sweep);
    check(zero_sweep == 0, "trial 0 has no sweep");
    check(wide_sweep + 1 > 2 * gap, $sformatf(
          "trial %0d sweep %0d is over twice the gap", NUM_DMS - 1, wide_sweep));

    run_block("gap", block * BLOCK_SPECTRA, 0, 1'b0, int'(block % S1_BLOCKS), 1'b0, TABLES_PLAIN, 0,
              1'b0, mask, 1'b1);
    zero_flags = 0;
    zero_clear = 0;
    wide_flags = 0;
    for (int t = 0; t < BLOCK_SPECTRA; t++) begin
      if (t < gap) zero_flags += int'(got_flag[0][t]);
      else zero_clear += int'(!got_flag[0][t]);
      wide_flags += int'(got_flag[NUM_DMS-1][t]);
    end
    check(zero_flags == gap, $sformatf(
          "%0d of %0d trial-0 samples in the gap flagged", zero_flags, gap));
    check(zero_clear == BLOCK_SPECTRA - gap, "trial-0 samples after the gap not flagged");
    check(wide_flags == 0, $sformatf("%0d samples of trial %0d flagged", wide_flags, NUM_DMS - 1));

    run_block("after the gap", (block + 1) * BLOCK_SPECTRA, 0, 1'b1, int'((block + 1) % S1_BLOCKS),
              1'b0, TABLES_PLAIN, 0);
    zero_flags = 0;
    for (int t = 0; t < BLOCK_SPECTRA; t++) zero_flags += int'(got_flag[0][t]);
    check(zero_flags == 0, "no trial-0 sample flagged after the gap");
  endtask

  // Offer the next block while one runs, so that it starts as soon as the first is done
  task automatic run_back_to_back(string name, longint index, int s1_block, bit restart = 1'b0);
    blk_desc_t desc[2];
    logic [FAULT_W-1:0] fault_bits[2];
    longint done_cycle;
    int timeouts_before;
    bit second_error;

    fill_tables(1'b0, TABLES_PLAIN, 100);
    fill_tables(1'b1, TABLES_PLAIN, 300);
    foreach (group_error[i]) group_error[i] = 1'b0;
    for (int b = 0; b < 2; b++) begin
      desc[b] = '0;
      desc[b].index = INDEX_W'(index + BLOCK_SPECTRA * b);
      desc[b].bank = 1'(b);
      desc[b].s1_block = RING_POS_W'((s1_block + b) % S1_BLOCKS);
    end
    // A restart and a flush at the second block
    if (restart) begin
      desc[1].history_start = desc[1].index;
      desc[1].flush = 1'b1;
    end
    current = desc[0];
    queued = desc[1];
    queued_valid = 1'b1;
    cfg.mask_frac = 8'(mask_frac);
    present_block(index, '0);
    build_mask_prefix();
    start_results();
    $display("blocks %s: index %0d and %0d, slot %0d, restart %0b", name, index,
             index + BLOCK_SPECTRA, s1_block, restart);
    timeouts_before = timeouts;

    @(posedge clk);
    stage.desc  <= desc[0];
    stage.avail <= 1'b1;
    @(posedge clk iff stage.start);
    stage.desc <= desc[1];
    @(posedge clk iff stage.done);
    fault_bits[0] = stage.fault;
    done_cycle = cycle;
    @(posedge clk iff stage.start);
    stage.avail <= 1'b0;
    watchdog_mark = cycle;
    $display("  second block started %0d cycles after the first was done", cycle - done_cycle);
    check(cycle - done_cycle == 1, "second block starts in the cycle after done");
    @(posedge clk iff stage.done);
    fault_bits[1] = stage.fault;
    $display("  done, %0d compute cycles (%0d nominal), %0d runs timed out",
             issue_cycles - issue_mark, 2 * COMPUTE_CYCLES, timeouts - timeouts_before);
    show_closest_write();
    repeat (2) @(posedge clk);
    second_error = 1'b0;
    foreach (group_error[i]) second_error |= group_error[i];

    check(!queued_valid, "the second block followed the first");
    check_stream(2 * NUM_COARSE * NUM_SUBBANDS, 2 * NUM_DMS * BLOCK_SPECTRA, 2 * COMPUTE_CYCLES);
    check(fault_bits[0][FAULT_TABLE] == first_clamp && fault_bits[1][FAULT_TABLE] == block_clamp,
          "table faults");
    check(fault_bits[0][FAULT_RRESP] == first_error && fault_bits[1][FAULT_RRESP] == second_error,
          "read error faults");
    check(clamp_events - clamp_mark == int'(first_clamp) + int'(block_clamp), "clamp event count");
    $display("  %0d passed, %0d failed so far", passed, failed);
  endtask

  // Reset in the middle of a block, then check that every port is quiet
  task automatic reset_mid_block(int delay);
    blk_desc_t desc;
    fill_tables(1'b0, TABLES_PLAIN, 100);
    foreach (group_error[i]) group_error[i] = 1'b0;
    desc = '0;
    desc.index = INDEX_W'(256 * 50);
    desc.s1_block = RING_POS_W'(9);
    current = desc;
    present_block(longint'(desc.index), '0);
    expect_dm   = 0;
    expect_time = 0;
    $display("reset %0d cycles into a block", delay);
    reset_in_pass(desc, delay);
  endtask

  // Fail one beat in every subband-0 window of coarse group 1, whose K2 entry of 0 puts the
  // window on a beat boundary: its last beat, or the beat after it, which holds no sum of the
  // window. Only the first fails the group, which then carries the fault bit in every sample.
  task automatic run_window_edge(string name, int tier, longint index, longint history, bit bank,
                                 bit last_beat);
    int outputs;
    int group_faults;
    int group_flags;
    error_stream   = NUM_SUBBANDS;
    error_from_end = last_beat ? -1 : 0;
    planned_errors = 0;
    if (tier == 0) begin
      fill_tables(bank, TABLES_PLAIN, 300);
      run_block(name, index, history, bank, int'((index / BLOCK_SPECTRA) % S1_BLOCKS), 1'b0,
                TABLES_PLAIN, 300, 1'b0, '0, 1'b1);
    end else begin
      run_tier_pass(name, tier, index, history, bank);
    end
    error_stream = -1;
    outputs = pass_outputs(tier);
    group_faults = 0;
    group_flags = 0;
    for (int dm = FINE_PER_COARSE; dm < 2 * FINE_PER_COARSE; dm++) begin
      for (int t = 0; t < outputs; t++) begin
        group_faults += int'(got_fault[dm][t]);
        group_flags += int'(got_flag[dm][t]);
      end
    end
    $display("  %0d failed beats at the window's end, %0d samples of group 1 with the fault bit",
             planned_errors, group_faults);
    check(k2_table[bank][0] == '0, "subband 0 windows start on a beat boundary");
    check(planned_errors == int'(last_beat), $sformatf(
          "%0d beats failed %s the window", planned_errors, last_beat ? "inside" : "after"));
    check(group_faults == (last_beat ? FINE_PER_COARSE * outputs : 0), $sformatf(
          "%0d samples of group 1 with the fault bit, expected %0d",
          group_faults,
          last_beat ? FINE_PER_COARSE * outputs : 0
          ));
    if (last_beat) begin
      check(group_flags == FINE_PER_COARSE * outputs, $sformatf(
            "%0d samples of group 1 flagged, expected all", group_flags));
    end
  endtask


  // ---------------------------------------------------------------- tier passes
  // Stage-1 write position and slot uses of each tier since reset, as stage 1 keeps them
  int tier_position[NUM_TIERS];
  int tier_uses[NUM_TIERS];
  // Poison of every tier stage-1 slot and stream, by the rule of the specification
  bit tier_slot_poison[NUM_TIERS][64][TIER_STREAMS];
  // Tier spectrum masks of the passes presented, by tier time
  bit tier_masks[NUM_TIERS][longint];
  int tier_fail_streams[$];
  int tier_poison_groups;
  int tier_error_groups;
  int tier_mask_flags[NUM_TIERS];

  function automatic void forget_tiers();
    for (int k = 0; k < NUM_TIERS; k++) begin
      tier_position[k] = 0;
      tier_uses[k] = 0;
      tier_masks[k].delete();
      for (int slot = 0; slot < 64; slot++) begin
        for (int q = 0; q < TIER_STREAMS; q++) tier_slot_poison[k][slot][q] = 1'b0;
      end
    end
  endfunction

  // Tier DMs step up slowly from a base, so that many trials have a short sweep
  function automatic void fill_tier_tables(bit bank, int tier, table_mode_e mode, int base,
                                           int step);
    for (int dm = 0; dm < TIER_DMS; dm++) begin
      if (mode == TABLES_CLAMP) dmf_tier_table[bank][tier-1][dm] = FACTOR_W'(rnd_range(0, 12000));
      else
        dmf_tier_table[bank][tier-1][dm] = FACTOR_W'(base + step * dm + int'(rnd_range(0, step)));
    end
    for (int d = 0; d < TIER_COARSE; d++) begin
      dmc_tier_table[bank][tier-1][d] = mode == TABLES_CLAMP ?
          FACTOR_W'(sweep_rnd_range(20000, 65535)) : FACTOR_W'(sweep_rnd_range(0, 65535));
    end
  endfunction

  function automatic bit tier_spectrum_masked(int tier, longint index);
    if (index < longint'(current.history_start)) return 1'b0;
    if (!tier_masks[tier-1].exists(index)) return 1'b0;
    return tier_masks[tier-1][index];
  endfunction

  // Prefix counts of masked tier spectra over every window of the pass
  function automatic void build_tier_prefix();
    int tier;
    tier = int'(current.tier);
    mask_base = (longint'(current.index) >> tier) - TIER_LEAD - MASK_REACH;
    mask_prefix[0] = 0;
    for (int k = 0; k < MASK_REACH + pass_outputs(tier); k++) begin
      mask_prefix[k+1] = mask_prefix[k] + int'(tier_spectrum_masked(tier, mask_base + k));
    end
  endfunction

  // Fill the map entries of the next slot uses with stale failures, as left by writes of a part
  // 64 uses earlier. The part that starts each slot must clear them.
  task automatic dirty_tier_map();
    $display("stale failures in the poison map of every tier slot use");
    for (int k = 1; k <= NUM_TIERS; k++) begin
      for (int u = 1; u < S1_RECENT_BLOCKS - S2_REACH_BLOCKS; u++) begin
        for (int q = 0; q < TIER_STREAMS; q++) send_run(k, 1, u, q, 1'b1);
      end
    end
    end_tier_runs();
  endtask

  // Report the pass's stage-1 runs as stage 1 does, with the slot use of the pass, failing the
  // planned ones. A pass that starts its slot replaces the slot's poison, a later part adds to it.
  task automatic report_tier_runs(blk_desc_t desc);
    int tier;
    int use_number;
    int failures;
    tier = int'(desc.tier);
    if (desc.s1_part == '0) tier_uses[tier-1]++;
    use_number = tier_uses[tier-1] - 1;
    failures   = 0;
    for (int q = 0; q < TIER_STREAMS; q++) begin
      bit run_failed;
      run_failed = 1'b0;
      foreach (tier_fail_streams[i]) if (tier_fail_streams[i] == q) run_failed = 1'b1;
      failures += int'(run_failed);
      if (desc.s1_part == '0) tier_slot_poison[tier-1][desc.s1_block][q] = run_failed;
      else tier_slot_poison[tier-1][desc.s1_block][q] |= run_failed;
      send_run(tier, int'(desc.s1_part), use_number, q, run_failed);
    end
    end_tier_runs();
    if (failures > 0) begin
      $display("  %0d stage-1 runs of slot %0d part %0d failed", failures, desc.s1_block,
               desc.s1_part);
    end
    tier_fail_streams.delete();
  endtask

  // Reference: a group is flagged when the sums of a subband's window, tier times J - 64 - top
  // to J + L + 127 - top, up to the pass's last sum J + L - 1, lie in a poisoned slot
  function automatic void find_tier_poisoned_groups(blk_desc_t desc);
    int tier;
    int part_sums;
    longint first;
    longint start;
    longint ring;
    tier = int'(desc.tier);
    part_sums = BLOCK_SPECTRA >> tier;
    first = longint'(desc.index) >> tier;
    start = longint'(desc.s1_block) * BLOCK_SPECTRA + longint'(desc.s1_part) * part_sums;
    ring = longint'(TIER_RING_BLOCKS[tier-1]) * BLOCK_SPECTRA;
    foreach (group_poison[d]) group_poison[d] = 1'b0;
    for (int d = 0; d < TIER_COARSE; d++) begin
      for (int s = 0; s < subband_count; s++) begin
        int top;
        longint last;
        top = raw_delay(
            k2_table[desc.bank][s],
            dmf_tier_table[desc.bank][tier-1][FINE_PER_COARSE*d+FINE_PER_COARSE-1]
        );
        if (top > DELAY2_MAX) top = DELAY2_MAX;
        last = first + part_sums - 1;
        if (first + part_sums + 127 - top < last) last = first + part_sums + 127 - top;
        for (longint x = first - TIER_LEAD - top; x <= last; x++) begin
          longint pos;
          pos = (start + x - first) % ring;
          if (pos < 0) pos += ring;
          if (tier_slot_poison[tier-1][pos/BLOCK_SPECTRA][d*NUM_SUBBANDS+s]) group_poison[d] = 1'b1;
        end
      end
    end
  endfunction

  // Run one tier pass at the tier's write position
  task automatic run_tier_pass(string name, int tier, longint index, longint history, bit bank,
                               bit flush = 1'b0, logic [BLOCK_SPECTRA-1:0] mask = '0,
                               bit fault = 1'b0);
    blk_desc_t desc;
    int part_sums;
    int factor;
    int outputs;
    int tier_clamp_before;
    int error_groups;
    int poison_groups;
    longint first;
    longint compute_cycles;
    logic [FAULT_W-1:0] fault_bits;
    bit any_error;

    factor = 2 ** tier;
    part_sums = BLOCK_SPECTRA / factor;
    outputs = pass_outputs(tier);
    compute_cycles = TIER_DMS * outputs / S2_LANES * NUM_SUBBANDS;
    desc = '0;
    desc.tier = TIER_W'(tier);
    desc.index = INDEX_W'(index);
    desc.history_start = INDEX_W'(history);
    desc.bank = bank;
    desc.fault = fault;
    desc.flush = flush;
    desc.s1_block = RING_POS_W'(tier_position[tier-1] / BLOCK_SPECTRA);
    desc.s1_part = TIER_PART_W'((tier_position[tier-1] % BLOCK_SPECTRA) / part_sums);
    desc.spectrum_mask = mask;

    report_tier_runs(desc);
    first = index >> tier;
    for (int i = 0; i < part_sums; i++) begin
      bit all;
      all = 1'b1;
      for (int b = 0; b < factor; b++) all &= mask[i*factor+b];
      tier_masks[tier-1][first+i] = all;
    end
    foreach (group_error[i]) group_error[i] = 1'b0;
    find_tier_poisoned_groups(desc);
    current = desc;
    cfg.mask_frac = 8'(mask_frac);
    build_tier_prefix();
    start_results();
    tier_clamp_before = tier_clamp_pulses[tier-1];
    $display("tier %0d pass %s: J %0d, history %0d, bank %0d, slot %0d part %0d, flush %0b", tier,
             name, first, history, bank, desc.s1_block, desc.s1_part, flush);

    drive_pass(desc, compute_cycles, fault_bits);
    repeat (2) @(posedge clk);

    take_flagged_groups(any_error, error_groups, poison_groups);
    tier_error_groups += error_groups;
    tier_poison_groups += poison_groups;
    tier_mask_flags[tier-1] += mask_flags;
    if (mask_flags > 0) $display("  %0d samples flagged by the masked fraction", mask_flags);
    check_stream(TIER_COARSE * NUM_SUBBANDS, TIER_DMS * outputs, compute_cycles);
    check_pass_faults(fault_bits, any_error);
    check(clamp_events == clamp_mark, "no base clamp event in a tier pass");
    check(tier_clamp_pulses[tier-1] - tier_clamp_before == int'(block_clamp),
          "tier clamp event count");
    check(bad_table_reads == 0, "table reads within the tier's tables");
    tier_position[tier-1] = (tier_position[tier-1] + part_sums) %
        (TIER_RING_BLOCKS[tier-1] * BLOCK_SPECTRA);
    $display("  %0d passed, %0d failed so far", passed, failed);
  endtask

  // Reset in the middle of a tier pass, then check that every port is quiet
  task automatic reset_mid_pass(int tier, int delay);
    blk_desc_t desc;
    desc = '0;
    desc.tier = TIER_W'(tier);
    desc.index = INDEX_W'(256 * 3000);
    desc.history_start = INDEX_W'((256 * 3000) >> tier);
    desc.s1_block = RING_POS_W'(tier_position[tier-1] / BLOCK_SPECTRA);
    desc.s1_part = TIER_PART_W'((tier_position[tier-1] % BLOCK_SPECTRA) / (BLOCK_SPECTRA >> tier));
    report_tier_runs(desc);
    current = desc;
    foreach (group_error[i]) group_error[i] = 1'b0;
    find_tier_poisoned_groups(desc);
    build_tier_prefix();
    mismatches = 0;
    order_errors = 0;
    expect_dm = 0;
    expect_time = 0;
    $display("reset %0d cycles into a tier %0d pass", delay, tier);
    reset_in_pass(desc, delay);
  endtask

  // A stream of blocks with base and tier passes, every tier starting its stream at the first
  // block. Tier 1 moves its history start at a flushed switch block, the tiers' write positions
  // start near their rings' ends, and masks, failed runs and read errors come at given blocks.
  task automatic run_tier_stream();
    localparam int BLOCKS = 18;
    longint first_block;
    longint history[NUM_TIERS];
    bit bank;
    logic [BLOCK_SPECTRA-1:0] mask;

    first_block = 2000;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    forget_tiers();
    forget_blocks();
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int k = 0; k < NUM_TIERS; k++) begin
      cfg.tier_s1_blocks[k] = RING_POS_W'(TIER_RING_BLOCKS[k]);
      tier_position[k] = (TIER_RING_BLOCKS[k] - 1) * BLOCK_SPECTRA;
      history[k] = (first_block * BLOCK_SPECTRA) >> (k + 1);
      tier_mask_flags[k] = 0;
    end
    tier_poison_groups = 0;
    tier_error_groups = 0;
    unflagged = '{default: 0};
    // Stale failures of base blocks from before the reset, which no window may read
    $display("stale failures in the poison map of the base blocks before the reset");
    for (int block = S2_REACH_BLOCKS; block < S1_RECENT_BLOCKS; block++) begin
      for (int q = 0; q < NUM_STREAMS; q++) report_run(block, q, 1'b1);
    end
    dirty_tier_map();
    fill_tables(1'b0, TABLES_PLAIN, 100);
    fill_tables(1'b1, TABLES_PLAIN, 400);
    for (int k = 1; k <= NUM_TIERS; k++) begin
      fill_tier_tables(1'b0, k, TABLES_PLAIN, 0, k == 1 ? 6 : 2);
      fill_tier_tables(1'b1, k, TABLES_PLAIN, 20, k == 1 ? 5 : 2);
    end
    mask_frac = 128;
    out_ready_pct = 70;
    bank = 1'b0;

    for (int b = 0; b < BLOCKS; b++) begin
      longint index;
      index = (first_block + b) * BLOCK_SPECTRA;
      case (b)
        3, 7, 12: mask = '1;
        4: mask = {4{32'hffff_ffff, 32'h0}};
        8: mask = {16{16'h00ff}};
        13: mask = {8{32'h0f0f_0f0f}};
        default: mask = '0;
      endcase
      // The switch block takes the other bank, with tier 1's tables written
      if (b == 5) bank = 1'b1;
      read_error_pct = b == 10 ? 3 : 0;
      mask_frac = b == 14 ? 0 : 128;
      out_ready_pct = b == 9 ? 100 : 70;

      // Base passes between the tier passes, of the same stream
      if (b == 0 || b == 9 || b == 16) begin
        run_block($sformatf("stream %0d", b), index, first_block * BLOCK_SPECTRA, bank,
                  int'((first_block + b) % S1_BLOCKS), 1'b0, TABLES_PLAIN, 0, 1'b0, mask, 1'b1);
      end

      if (b < 15) begin
        if (b == 1) tier_fail_streams = '{3, NUM_SUBBANDS + 5};
        if (b == 5) history[0] = index >> 1;
        run_tier_pass($sformatf("stream %0d", b), 1, index, history[0], bank, b == 5, mask);
      end
      if (b < 12) begin
        if (b == 2) tier_fail_streams = '{NUM_SUBBANDS * 2 + 1};
        if (b == 11) fill_tier_tables(bank, 2, TABLES_CLAMP, 0, 0);
        run_tier_pass($sformatf("stream %0d", b), 2, index, history[1], bank, 1'b0, mask, b == 6);
      end
      if (b == 6) tier_fail_streams = '{NUM_SUBBANDS * 3 + 2, 0};
      run_tier_pass($sformatf("stream %0d", b), 3, index, history[2], bank, 1'b0, mask);
    end
    read_error_pct = 0;
    mask_frac = 128;
    out_ready_pct = 70;

    $display(
        "tier samples not flagged: %0d, %0d and %0d; flagged by the masked fraction: %0d, %0d and %0d",
        unflagged[1], unflagged[2], unflagged[3], tier_mask_flags[0], tier_mask_flags[1],
        tier_mask_flags[2]);
    $display("%0d tier groups flagged by poisoned slots, %0d by read errors", tier_poison_groups,
             tier_error_groups);
    for (int k = 1; k <= NUM_TIERS; k++) begin
      check(unflagged[k] > 0, $sformatf("some tier %0d samples are not flagged", k));
    end
    check(tier_mask_flags[0] > 0 && tier_mask_flags[1] > 0,
          "tier samples flagged by the masked fraction");
    check(tier_poison_groups > 0, "tier groups flagged by poisoned slots");
    check(tier_error_groups > 0, "tier groups flagged by read errors");

    // Two more tier-1 passes, whose subband-0 windows start on a beat boundary
    run_window_edge("stream 15, error on the beat after the window", 1,
                    (first_block + 15) * BLOCK_SPECTRA, history[0], bank, 1'b0);
    run_window_edge("stream 16, error on the last beat of the window", 1,
                    (first_block + 16) * BLOCK_SPECTRA, history[0], bank, 1'b1);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ seed;
    void'(rnd());
    data_seed = rnd();
    $display("tb_chl_sb2: %0d channels, %0d coarse DMs, seed %0d", NUM_CHANNELS, NUM_COARSE, seed);

    cfg = '0;
    cfg.s1_blocks = RING_POS_W'(S1_BLOCKS);
    for (int k = 0; k < NUM_TIERS; k++) cfg.tier_s1_blocks[k] = RING_POS_W'(TIER_RING_BLOCKS[k]);
    stage.avail = 1'b0;
    stage.desc  = '0;
    k2_rd.data  = '0;
    dmf_rd.data = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    clear_poison();

    if (FULL_RUN) begin
      out_ready_pct  = 100;
      read_ready_pct = 100;
      burst_enable   = 1'b0;
      run_block("full size", 256 * 1000, 0, 1'b1, 7, 1'b0, TABLES_PLAIN, 100);
      // One pass of each tier, each starting its stream
      for (int k = 1; k <= NUM_TIERS; k++) begin
        fill_tier_tables(1'b1, k, TABLES_PLAIN, 100, 7);
        run_tier_pass("full size", k, 256 * 1000, (256 * 1000) >> k, 1'b1);
      end
    end else begin
      run_block("plain", 256 * 40, 0, 1'b0, int'(rnd_range(0, S1_BLOCKS - 1)), 1'b0, TABLES_PLAIN,
                int'(rnd_range(0, 5000)));

      run_block("limits", 256 * 41, 0, 1'b1, 2, 1'b1, TABLES_LIMIT, 0);

      read_error_pct = 2;
      run_block("clamps, read errors", 256 * 42, 256 * 10, 1'b0, 35, 1'b0, TABLES_CLAMP, 0);

      read_error_pct = 0;
      run_window_edge("error on the beat after the window", 0, 256 * 600, 0, 1'b0, 1'b0);
      run_window_edge("error on the last beat of the window", 0, 256 * 601, 0, 1'b0, 1'b1);

      reset_mid_block(int'(rnd_range(100, 900)));
      reset_mid_block(int'(rnd_range(2000, 20000)));
      out_ready_pct = 100;
      run_block("history, full rate", 256 * 43, 256 * 40, 1'b1, 0, 1'b0, TABLES_PLAIN, 200);

      out_ready_pct = 30;
      run_block("history at block", 256 * 44, 256 * 44, 1'b0, 30, 1'b0, TABLES_PLAIN, 0);

      out_ready_pct = 100;
      run_block("flush at a switch block", 256 * 45, 256 * 40, 1'b1, 31, 1'b1, TABLES_PLAIN, 300,
                1'b1);

      // Lost spectra 0 to 239 of a block
      run_gap(300, 240);

      // Masks spread over several blocks
      out_ready_pct = 70;
      run_block("several blocks, all masked", 256 * 302, 0, 1'b0, 5, 1'b0, TABLES_PLAIN, 600, 1'b0,
                '1);
      run_block("several blocks, all masked again", 256 * 303, 0, 1'b1, 6, 1'b0, TABLES_PLAIN, 600,
                1'b0, '1);
      run_block("several blocks, sparse", 256 * 304, 0, 1'b0, 7, 1'b0, TABLES_PLAIN, 600, 1'b0,
                {8{32'h1111_1111}});
      check(mask_flags > 0, "windows reaching the masked blocks are flagged");
      run_block("several blocks, alternate tiles", 256 * 305, 0, 1'b1, 8, 1'b0, TABLES_PLAIN, 600,
                1'b0, {4{32'h0, 32'hffff_ffff}});
      mask_frac = 0;
      run_block("several blocks, zero fraction", 256 * 306, 256 * 301, 1'b0, 9, 1'b0, TABLES_PLAIN,
                1500);
      check(mask_flags > 0, "a zero fraction flags every window with a masked spectrum");
      mask_frac = 128;

      // One trial at the edge of the fraction
      out_ready_pct = 100;
      run_edge("just under", 400, 5, 1'b0);
      run_edge("just over", 420, 5, 1'b1);
      run_edge("wide, just over", 440, NUM_DMS - 1, 1'b1);

      // Responses as early as the responder allows, for the closest load after a release
      out_ready_pct = 100;
      read_ready_pct = 100;
      read_latency_min = 0;
      read_latency_max = 2;
      run_block("fast memory", 256 * 500, 0, 1'b1, 10, 1'b0, TABLES_PLAIN, 200);

      // Latency up to 2 us at 64 MHz, and runs that time out
      read_ready_pct   = 80;
      read_latency_min = 3;
      read_latency_max = 128;
      read_timeout_pct = 5;
      run_block("slow memory, timeouts", 256 * 501, 0, 1'b0, 11, 1'b0, TABLES_PLAIN, 100);
      run_back_to_back("back to back, slow memory", 256 * 502, 12);
      check(timeouts > 0, "some window runs timed out");

      read_latency_max = 60;
      read_timeout_pct = 0;
      out_ready_pct = 70;
      run_back_to_back("back to back, restart", 256 * 504, 14, 1'b1);

      // A failed time-major read flags every group whose window reads its subband's slots
      run_read_poisoned("failed time-major read", 256 * 520, 20, 1500);

      // Failed stage-1 runs flag the groups whose windows read them, until rewritten
      run_poisoned("failed stage-1 runs", 256 * 506, 16, 1500);

      // Tier passes of every tier between base passes, then a reset in a tier pass
      run_tier_stream();
      reset_mid_pass(1, int'(rnd_range(100, 3000)));
      reset_mid_pass(3, int'(rnd_range(3000, 9000)));
      tier_position = '{default: 0};
      run_tier_pass("after the reset", 3, 256 * 3100, (256 * 3100) >> 3, 1'b0);
    end

    if (!FULL_RUN) begin
      $display(
          "%0d trials with a clamped stage-1 term of the sweep, %0d with a clamped stage-2 term",
          sweep_delta1_clamps, sweep_delta2_clamps);
      check(sweep_delta1_clamps > 0, "some trials have their sweep's stage-1 delay clamped");
      check(sweep_delta2_clamps > 0, "some trials have their sweep's stage-2 delay clamped");
    end
    finish_test("tb_chl_sb2");
  end

endmodule

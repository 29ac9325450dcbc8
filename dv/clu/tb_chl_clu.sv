// Clustering testbench

module tb_chl_clu;
  import chl_pkg::*;

  localparam int NUM_DMS = 128;
  localparam int NUM_BLOCKS = 55;
  localparam int FIRST_BLOCKS = 47;
  localparam int RESET_BLOCK = 47;
  localparam int AFTER_RESET = 48;
  localparam int SPAN_STORM_LIMIT = 40;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int STORM_LIMIT = 24;
  localparam int SWEEP_STEP = 8;
  localparam int SPAN_SWEEP_STEP = 32;
  localparam int AHEAD_DM = 60;
  localparam int AHEAD_LOW = 40;
  localparam int AHEAD_HIGH = 70;
  localparam int RUN_DM = 40;
  localparam int AHEAD_OFFSET = 10;
  localparam int PAST_SPAN_BLOCK = 34;
  localparam int PAST_SPAN_DM = 15;
  localparam int PAST_SPAN_OFFSET = 127;
  localparam int TIER_BLOCKS = 12;
  localparam int TIER_DMS = 64;
  localparam int TIER_LEAD = 64;
  localparam int TIER_RESTART_BLOCK = 4;
  localparam int TIER_MERGE_DM = 5;
  localparam int TIER_MERGE_TIME = 20;
  localparam int SWAP_BLOCKS = 2;
  localparam int SWAP_DM = 10;
  localparam int TIER_DROP_DM = 35;
  localparam int OVERFLOW_BLOCKS = 3;
  localparam int OVERFLOW_DM = 20;
  localparam int OVERFLOW_HITS = 40;
  localparam int OVERFLOW_DELTA_T = 1;
  localparam int OVERFLOW_STORM_LIMIT = 100;
  localparam int OVERFLOW_STORM_ROW = 28;
  localparam int REACH_FIRST = 41;
  localparam int REACH_BLOCKS = 4;
  localparam int REACH_DM = 10;
  localparam int REACH_SHORT_DM = 60;
  localparam int REACH_TRIALS = 30;
  localparam int REACH_OFFSET = 203;

  // Veto expected of a block
  typedef enum int {
    VETO_ANY,
    VETO_NONE,
    VETO_STORM,
    VETO_OVERFLOW,
    VETO_BOTH
  } veto_e;

  `include "clu_model.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;

  chl_hit_if hit ();
  chl_cand_if cand ();

  logic release_block;
  logic release_storm;
  logic [INDEX_W-1:0] release_index;
  logic [TIER_W-1:0] release_tier;
  logic [NUM_EVENTS-1:0] events;

  chl_clu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .hit_in(hit),
      .cand_out(cand),
      .release_block(release_block),
      .release_storm(release_storm),
      .release_index(release_index),
      .release_tier(release_tier),
      .events(events)
  );

  always #8 clk = !clk;

  // Seeded generator
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int draw(int low, int high);
    longint unsigned value = next_random();
    return low + int'(value[63:32] % longint'(high - low + 1));
  endfunction

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "clustering test failed");
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      failed++;
      finish();
    end
  end

  // Hits per block, kept in DM and time order by a grid
  bit grid[NUM_BLOCKS][NUM_DMS][BLOCK_SPECTRA];
  logic [SNR_W-1:0] grid_snr[NUM_BLOCKS][NUM_DMS][BLOCK_SPECTRA];
  logic [WIDTH_CODE_W-1:0] grid_code[NUM_BLOCKS][NUM_DMS][BLOCK_SPECTRA];
  longint block_index[NUM_BLOCKS];
  bit block_fault[NUM_BLOCKS];
  bit block_flush[NUM_BLOCKS];
  bit block_dense[NUM_BLOCKS];
  string block_name[NUM_BLOCKS];
  veto_e block_veto[NUM_BLOCKS];
  hit_t stream[$];
  int stream_first[NUM_BLOCKS + 1];

  // Hits laid for the span tests, each with the outcome that the rule gives it
  typedef struct {
    int block;
    int dm;
    longint time_abs;
    clu_model::fate_e fate;
  } directed_t;
  directed_t directed[$];
  int gap_pct;
  int ready_pct;

  // Sweep of a DM trial: rising slowly, falling for a block of non-monotone tables, as steep as
  // at full size in blocks 18 to 21 and 24 to 29, and in between from block 30 on. Block 40
  // reaches the span's sweep bound at trial 80.
  function automatic int sweep_of(int b, int dm);
    if (b == 23) return 400 - 3 * dm;
    if (b == 40) return SPAN_SWEEP_STEP * dm;
    if (b >= 30) return SWEEP_STEP * dm;
    if (b >= 24 || (b >= 18 && b <= 21)) return 66 * dm;
    return 2 * dm;
  endfunction

  // Window edge of a peak for a hit, from the rule: 0 for the low edge, 1 for the high one
  function automatic longint window_edge(int b, int peak_dm, longint peak_time, int peak_code,
                                         int dm, int code, bit high);
    longint width = longint'(1) << (code > peak_code ? code : peak_code);
    longint difference = longint'(sweep_of(b, dm) - sweep_of(b, peak_dm));
    if (high) return peak_time + (difference > 0 ? difference : 0) + cfg.clu_delta_t + width;
    return peak_time - (difference < 0 ? -difference : 0) - cfg.clu_delta_t - width;
  endfunction

  function automatic void put(int b, int dm, longint time_abs, int snr, int code = -1);
    longint t = time_abs - longint'(b) * BLOCK_SPECTRA;
    if (b >= NUM_BLOCKS || dm < 0 || dm >= NUM_DMS) return;
    if (t < 0 || t >= BLOCK_SPECTRA) begin
      if (t >= BLOCK_SPECTRA) put(b + 1, dm, time_abs, snr, code);
      return;
    end
    grid[b][dm][t] = 1;
    grid_snr[b][dm][t] = SNR_W'(snr);
    grid_code[b][dm][t] = WIDTH_CODE_W'(code < 0 ? draw(0, 6) : code);
  endfunction

  // Lay one hit at an offset from the block start and note its expected outcome
  function automatic void lay(int b, int dm, int t, int code, int snr, clu_model::fate_e fate);
    longint time_abs = longint'(b) * BLOCK_SPECTRA + t;
    put(b, dm, time_abs, snr, code);
    directed.push_back('{b, dm, time_abs, fate});
  endfunction

  // Lay narrow hits 10 samples apart in one trial, each opening a cluster of its own
  function automatic void row(int b, int dm, int first, int count, clu_model::fate_e fate);
    for (int k = 0; k < count; k++) lay(b, dm, first + 10 * k, 0, 2000, fate);
  endfunction

  // Lay a dispersed pulse: its time drifts by slope/16 per DM trial
  function automatic void pulse(int b, int dm_low, int dm_high, longint time_abs, int slope,
                                int spread, int peak_snr);
    for (int dm = dm_low; dm <= dm_high; dm++) begin
      longint centre = time_abs + ((dm - dm_low) * slope) / 16;
      for (int j = -spread; j <= spread; j++) begin
        if (draw(0, 99) < 70)
          put(b, dm, centre + j, peak_snr - 40 * (j < 0 ? -j : j) - draw(0, 300));
      end
    end
  endfunction

  // Lay one cluster: a wide row to the block end in the first trial, which splits once at the run
  // span, narrow hits apart in the next two, the last of them with the given number of hits, and
  // two wide hits further apart than the run span, which are no event. The row opens a cluster
  // wherever it leaves the window of the one before, and the lattice gives 16 events besides its
  // last trial.
  function automatic void lattice(int b, int last_runs, int dm = 0);
    for (int t = 24; t < BLOCK_SPECTRA; t += 4) put(b, dm, b * BLOCK_SPECTRA + t, 3000, 6);
    put(b, dm + 3, b * BLOCK_SPECTRA + 24, 2000, 6);
    put(b, dm + 3, b * BLOCK_SPECTRA + 250, 2000, 6);
    for (int k = 0; k < 13; k++) put(b, dm + 1, b * BLOCK_SPECTRA + 30 + 18 * k, 2000 + k, k % 4);
    for (int k = 0; k < last_runs; k++) begin
      put(b, dm + 2, b * BLOCK_SPECTRA + 30 + 18 * k, 2000 + k, 3 - k % 4);
    end
  endfunction

  // Span tests from block 33 on, where the sweep is 8 samples per trial. A hit in an absorbing
  // block is a span hit when t <= S + w - 2 in the first block after the veto and
  // t <= S + w - 258 in the second, with t its offset from the block start.
  function automatic void build_span_stimulus();
    // Storm: one trial of 26 separate clusters, the last on the block end
    row(33, 0, 5, 26, clu_model::FATE_OPENED);
    block_name[33] = "storm that sets the span";
    block_veto[33] = VETO_STORM;

    // A pulse just past the span in trials 13 to 15, with a plateau of brighter span hits in
    // the trials above it and a brighter wide span hit after its peak. Had they counted, the
    // plateau's narrow hits 12 apart would veto the block.
    lay(34, 13, 119, 3, 2000, clu_model::FATE_OPENED);
    lay(34, 14, 123, 3, 2500, clu_model::FATE_JOINED);
    lay(34, PAST_SPAN_DM, PAST_SPAN_OFFSET, 3, 3000, clu_model::FATE_JOINED);
    lay(34, PAST_SPAN_DM, PAST_SPAN_OFFSET + 1, 3, 2800, clu_model::FATE_JOINED);
    lay(34, PAST_SPAN_DM, PAST_SPAN_OFFSET + 2, 3, 2700, clu_model::FATE_JOINED);
    lay(34, PAST_SPAN_DM, PAST_SPAN_OFFSET + 3, 6, 25000, clu_model::FATE_SPAN);
    for (int dm = 16; dm <= 23; dm++) begin
      for (int j = 0; j < 5; j++)
      lay(34, dm, sweep_of(34, dm) - 1 - 12 * j, 0, 20000, clu_model::FATE_SPAN);
    end

    // Hits past the span inside the window of the storm's last cluster, which the block could
    // not carry, so its entry absorbs them
    lay(34, 0, 2, 0, 2500, clu_model::FATE_ABSORBED);
    lay(34, 1, 10, 0, 2500, clu_model::FATE_ABSORBED);

    // Both sides of the bound for widths 64, 8 and 32, the span hit the brighter one
    lay(34, 8, 126, 6, 7000, clu_model::FATE_SPAN);
    lay(34, 8, 127, 6, 2500, clu_model::FATE_OPENED);
    lay(34, 24, 198, 3, 5000, clu_model::FATE_SPAN);
    lay(34, 24, 199, 3, 3000, clu_model::FATE_OPENED);
    lay(34, 24, 222, 5, 6000, clu_model::FATE_SPAN);
    lay(34, 24, 223, 5, 2000, clu_model::FATE_JOINED);
    block_name[34] = "pulse just past the span, plateau above it, both sides of the bound";
    block_veto[34] = VETO_NONE;

    // Second absorbing block at one event past the storm limit. The narrow hit at 71 is an
    // event because the narrow span hit at 70 is not seen by the trial's narrow tracking.
    row(35, 0, 5, 23, clu_model::FATE_OPENED);
    lay(35, 40, 64, 0, 3000, clu_model::FATE_OPENED);
    lay(35, 40, 70, 3, 9000, clu_model::FATE_SPAN);
    lay(35, 40, 71, 1, 2000, clu_model::FATE_JOINED);
    block_name[35] = "storm in the second absorbing block, one event past the limit";
    block_veto[35] = VETO_STORM;

    // Span hits of the moved span that the first span did not reach
    for (int t = 20; t <= 220; t += 20) lay(36, 30, t, 0, 2000, clu_model::FATE_SPAN);
    block_name[36] = "hits in the moved span";
    block_veto[36] = VETO_NONE;

    // Storm and overflow, with span hits counted in the veto record
    row(37, 0, 5, 26, clu_model::FATE_OPENED);
    for (int k = 0; k < 10; k++) lay(37, 10, 5 + 10 * k, 0, 2000, clu_model::FATE_ANY);
    for (int t = 0; t <= 140; t += 20) lay(37, 50, t, 0, 2000, clu_model::FATE_SPAN);
    block_name[37] = "storm with overflow in the second absorbing block";
    block_veto[37] = VETO_BOTH;

    // A flushed block keeps the span
    for (int t = 10; t <= 230; t += 20) lay(38, 30, t, 0, 2000, clu_model::FATE_SPAN);
    lay(38, 30, 245, 0, 3000, clu_model::FATE_OPENED);
    block_name[38] = "span hits in a flushed block";
    block_veto[38] = VETO_NONE;
    for (int t = 3; t <= 143; t += 20)
    lay(39, 50, t, 0, t == 143 ? 5000 : 2000, clu_model::FATE_SPAN);
    lay(39, 50, 144, 0, 3000, clu_model::FATE_OPENED);
    block_name[39] = "both sides of the bound in the second absorbing block";
    block_veto[39] = VETO_NONE;

    // The third block after the veto absorbs only in trials whose sweep is shorter than the
    // bound: trial 80 lies on it, trial 79 below it, and trial 20 on both sides of the span end
    lay(40, 80, 10, 0, 3000, clu_model::FATE_OPENED);
    lay(40, 80, 12, 0, 2500, clu_model::FATE_JOINED);
    lay(40, 79, 20, 0, 2800, clu_model::FATE_SPAN);
    lay(40, 20, 127, 0, 2600, clu_model::FATE_SPAN);
    lay(40, 20, 128, 0, 2400, clu_model::FATE_OPENED);
    block_name[40] = "third block after the veto, long and short sweeps in its span";
    block_veto[40] = VETO_NONE;

    // An overflow veto alone sets no span: 20 clusters carried and 13 opened
    for (int k = 0; k < 20; k++) put(41, 5 * k, 41 * BLOCK_SPECTRA + 253, 1500 + k, 6);
    for (int k = 0; k < 13; k++) put(42, 10 * k + 2, 42 * BLOCK_SPECTRA + 100, 1500 + k, 6);
    lay(43, 30, 50, 0, 3000, clu_model::FATE_OPENED);
    lay(43, 30, 52, 0, 2500, clu_model::FATE_JOINED);
    block_name[41] = "clusters carried into a full queue";
    block_name[42] = "queue overflow alone";
    block_name[43] = "hits where an overflow span would lie";
    block_veto[41] = VETO_NONE;
    block_veto[42] = VETO_OVERFLOW;
    block_veto[43] = VETO_NONE;

    // A stream start clears the span, in its own block and in the next
    row(44, 0, 5, 26, clu_model::FATE_OPENED);
    lay(45, 50, 10, 0, 3000, clu_model::FATE_OPENED);
    lay(45, 50, 12, 0, 2500, clu_model::FATE_JOINED);
    lay(46, 80, 20, 0, 3000, clu_model::FATE_OPENED);
    lay(46, 80, 22, 0, 2500, clu_model::FATE_JOINED);
    block_name[44] = "storm before a stream start";
    block_name[45] = "stream start one block after the storm's successor";
    block_name[46] = "block after the stream start";
    block_veto[44] = VETO_STORM;
    block_veto[45] = VETO_NONE;
    block_veto[46] = VETO_NONE;

    // After a reset: a storm, then the next block index as the first block after the reset
    row(47, 0, 5, 26, clu_model::FATE_OPENED);
    lay(48, 50, 10, 0, 3000, clu_model::FATE_OPENED);
    lay(48, 50, 12, 0, 2500, clu_model::FATE_JOINED);
    block_name[47] = "storm before a reset";
    block_name[48] = "first block after the reset, in the storm's span";
    block_veto[47] = VETO_STORM;
    block_veto[48] = VETO_NONE;

    // With a storm limit of 40: a storm, an overflow alone in the first absorbing block, span
    // hits in the second, and in the third only the hits of trial 80, whose short sweep reaches
    // back into the storm
    row(49, 0, 5, 26, clu_model::FATE_OPENED);
    for (int k = 0; k < 25; k++) lay(49, 10, 5 + 10 * k, 0, 2000, clu_model::FATE_ANY);
    row(50, 0, 9, 25, clu_model::FATE_OPENED);
    for (int k = 0; k < 8; k++) lay(50, 10, 105 + 10 * k, 0, 2000, clu_model::FATE_OPENED);
    for (int t = 10; t <= 130; t += 20) lay(51, 50, t, 0, 2000, clu_model::FATE_SPAN);
    lay(52, 50, 10, 0, 3000, clu_model::FATE_OPENED);
    lay(52, 50, 12, 0, 2500, clu_model::FATE_JOINED);
    lay(52, 80, 40, 0, 3000, clu_model::FATE_SPAN);
    lay(52, 80, 42, 0, 2500, clu_model::FATE_SPAN);
    block_name[49] = "storm with overflow";
    block_name[50] = "overflow alone in the first absorbing block";
    block_name[51] = "span hits in the second absorbing block";
    block_name[52] = "third block, in both spans";
    block_veto[49] = VETO_BOTH;
    block_veto[50] = VETO_OVERFLOW;
    block_veto[51] = VETO_NONE;
    block_veto[52] = VETO_NONE;

    // A storm that sets the span again, then a run of span hits in trial 31 that a taken hit
    // joining the cluster of trial 30 splits, 238 samples after the run's first span hit. The
    // narrow hits of trial 0 start past the short list of the storm and give 39 events, and the
    // cluster of trial 30 one more, so only the split puts the block past the limit of 40.
    row(53, 0, 5, 26, clu_model::FATE_OPENED);
    for (int k = 0; k < 25; k++) lay(53, 10, 5 + 10 * k, 0, 2000, clu_model::FATE_ANY);
    lay(54, 0, 9, 0, 2000, clu_model::FATE_OPENED);
    for (int k = 1; k < 39; k++) lay(54, 0, 9 + 6 * k, 0, 2000 + 10 * k, clu_model::FATE_JOINED);
    lay(54, 30, 245, 0, 3000, clu_model::FATE_OPENED);
    for (int t = 10; t <= 246; t += 4) lay(54, 31, t, 0, 2000, clu_model::FATE_SPAN);
    lay(54, 31, 248, 0, 2500, clu_model::FATE_JOINED);
    block_name[53] = "storm with overflow before a long span run";
    block_name[54] = "run of span hits split by a taken hit, one event past the limit";
    block_veto[53] = VETO_BOTH;
    block_veto[54] = VETO_STORM;
  endfunction

  task automatic build_stimulus();
    foreach (grid[b, d, t]) grid[b][d][t] = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      block_index[b] = 64'h0000_00AB_0000_0000 + longint'(b) * BLOCK_SPECTRA;
      if (b >= 11) block_index[b] += 64 * BLOCK_SPECTRA;
      if (b >= 45) block_index[b] += BLOCK_SPECTRA;
      block_fault[b] = b == 3 || b == 8;
      block_flush[b] = b == 2 || b == 6 || b == 38;
      block_dense[b] = b == 22;
      block_name[b]  = "random hits and pulses";
      block_veto[b]  = VETO_ANY;
    end

    // Background hits and ordinary pulses
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (b >= 7 && b <= 10 || b >= 12) continue;
      for (int i = 0; i < 12; i++) begin
        int dm = draw(0, NUM_DMS - 1);
        if (b >= 4 && b <= 6 && dm > 45 && dm < 80) dm -= 40;
        if (b >= 1 && b <= 2 && dm > 80 && dm < 100) dm -= 40;
        put(b, dm, b * BLOCK_SPECTRA + draw(0, 255), draw(1500, 2500));
      end
      for (int p = 0; p < 4; p++) begin
        int dm_low = draw(0, NUM_DMS - 10);
        if (b >= 4 && b <= 6 && dm_low > 45 && dm_low < 80) dm_low -= 40;
        if (b >= 1 && b <= 2 && dm_low > 70 && dm_low < 100) dm_low -= 40;
        pulse(b, dm_low, dm_low + draw(0, 9), b * BLOCK_SPECTRA + draw(0, 230), draw(-8, 8), draw(
              0, 3), draw(2000, 9000));
      end
    end

    // Pulses across block boundaries and at the top DM trials, and a hit in the window of a
    // cluster queued just before a flushed block. Random hits and pulses of blocks 1 and 2 keep
    // clear of trials 81 to 99, because one that joins the queued cluster moves its peak and
    // window away from the hit.
    pulse(1, 40, 50, 2 * BLOCK_SPECTRA - 6, 4, 2, 8000);
    pulse(2, 100, 110, 3 * BLOCK_SPECTRA - 3, 2, 1, 7000);
    pulse(2, NUM_DMS - 8, NUM_DMS - 1, 2 * BLOCK_SPECTRA + 120, 3, 2, 9000);
    pulse(4, NUM_DMS - 4, NUM_DMS - 1, 5 * BLOCK_SPECTRA - 4, 2, 2, 9000);
    put(1, 90, 1 * BLOCK_SPECTRA + 240, 5000, 6);
    put(2, 92, 2 * BLOCK_SPECTRA + 40, 2000, 6);
    block_name[1] = "pulse into the next block";
    block_name[2] = "top trials, flushed";

    // A bright wide pulse over a block end, brightest in the first block, is carried once. Its
    // entry then never grows, so hits past its window open clusters of their own.
    for (int dm = 60; dm <= 70; dm++) begin
      for (longint t = 4 * BLOCK_SPECTRA + 200; t < 5 * BLOCK_SPECTRA + 40; t++) begin
        put(4, dm, t, (t < 5 * BLOCK_SPECTRA ? 20000 : 14000) + draw(0, 5000), 6);
      end
      for (longint t = 6 * BLOCK_SPECTRA; t < 6 * BLOCK_SPECTRA + 3 + 2 * (dm - 60); t++) begin
        put(6, dm, t, 9000);
      end
    end
    block_name[4] = "bright wide pulse";
    block_name[6] = "hits past the wide pulse's window, flushed";

    // One cluster of separate events, one past the storm limit, then the limit exactly
    lattice(7, 9);
    block_name[7] = "storm";
    lattice(12, 8);
    block_name[12] = "events at the storm limit";

    // A track whose S/N rises over three blocks is carried while its peak moves, and a track
    // whose peak stays behind is queued in the block after it
    for (longint t = 13 * BLOCK_SPECTRA + 200; t < 16 * BLOCK_SPECTRA + 20; t += 4) begin
      int rising = 3000 + int'(t - 13 * BLOCK_SPECTRA) * 4;
      if (t >= 16 * BLOCK_SPECTRA) rising = 2500;
      for (int dm = 50; dm <= 52; dm++) put(13, dm, t, rising + dm, 6);
    end
    for (longint t = 13 * BLOCK_SPECTRA + 230; t < 15 * BLOCK_SPECTRA; t += 4) begin
      for (int dm = 110; dm <= 112; dm++) put(13, dm, t, t < 14 * BLOCK_SPECTRA ? 6000 : 3000, 6);
    end
    block_name[13] = "rising track, track carried once, events at the storm limit";

    // Runs that join the cluster carried from block 12 are no events, so the limit holds
    lattice(13, 4, 70);
    for (int t = 0; t <= 100; t += 4) put(13, 0, 13 * BLOCK_SPECTRA + t, 2000, 6);
    put(13, 1, 13 * BLOCK_SPECTRA + 10, 2000, 0);
    put(13, 1, 13 * BLOCK_SPECTRA + 60, 2000, 0);
    block_name[14] = "rising track carried, unmoved track queued";

    // The unmoved track then absorbs its sweep across two block ends
    for (longint t = 15 * BLOCK_SPECTRA; t < 17 * BLOCK_SPECTRA + 20; t += 4) begin
      for (int dm = 110; dm <= 112; dm++) put(15, dm, t, 2000, 6);
    end
    block_name[15] = "rising track carried again, sweep absorbed";
    block_name[16] = "rising track released, sweep absorbed";
    block_name[17] = "sweep absorbed, events at the storm limit";

    // A run that the short list absorbs is no event, so the limit holds
    lattice(17, 8);
    put(17, 113, 17 * BLOCK_SPECTRA + 2, 2000, 0);
    put(17, 113, 17 * BLOCK_SPECTRA + 14, 2000, 0);

    // Twelve clusters queued whose top trial's sweep keeps them over the next block end, behind 22
    // new clusters, so two entries fall off the short list. Each new cluster lies before the
    // window of the one in the trial below.
    for (int k = 0; k < 12; k++) begin
      put(19, 10 * k, 19 * BLOCK_SPECTRA + 240, 6000 + k, 6);
      put(19, 10 * k + 4, 19 * BLOCK_SPECTRA + 240, 3000, 6);
    end
    for (int n = 0; n < 22; n++)
      put(20, 120 + n / 3, 20 * BLOCK_SPECTRA + 240 - 10 * n, 2500 + n, 0);
    block_name[18] = "quiet";
    block_name[19] = "twelve clusters with long sweeps queued";
    block_name[20] = "twelve entries kept behind 22 new clusters";
    block_name[21] = "short list past its end";

    // Clusters that end on the edge of the carry window and one short of it
    for (int dm = 100; dm <= 102; dm++) put(3, dm, 4 * BLOCK_SPECTRA - 5, 5000 + dm);
    for (int dm = 110; dm <= 112; dm++) put(3, dm, 4 * BLOCK_SPECTRA - 6, 5000 + dm);
    for (int dm = 30; dm <= 32; dm++) put(10, dm, 11 * BLOCK_SPECTRA - 2, 5000 + dm);

    // Too many clusters at once, after hits that the storm's cluster absorbs instead of being
    // carried, then too many queued without a storm: 20 clusters carried and 13 opened
    for (int i = 0; i < 36; i++) put(8, 20, 8 * BLOCK_SPECTRA + 7 * i, 1000 + i, 0);
    for (int t = 0; t < 8; t += 2) put(8, 1, 8 * BLOCK_SPECTRA + t, 2500);
    block_name[8] = "cluster overflow with a memory fault";
    for (int k = 0; k < 20; k++) put(9, 5 * k, 9 * BLOCK_SPECTRA + 253, 1500 + k, 6);
    for (int k = 0; k < 13; k++) put(10, 10 * k + 2, 10 * BLOCK_SPECTRA + 100, 1500 + k, 6);
    block_name[9]  = "clusters carried into a full queue";
    block_name[10] = "queue overflow";
    block_name[11] = "restart";

    // Peaks with one hit just inside or just outside each edge of their sweep window, in a trial
    // above the peak's whose sweep is longer, then shorter, in records that follow each other
    // without a gap
    for (int b = 22; b <= 23; b++) begin
      for (int k = 0; k < 4; k++) begin
        longint peak_time = b * BLOCK_SPECTRA + 70 + 56 * k;
        bit high = k >= 2;
        longint bound = window_edge(b, 60, peak_time, 2, 63, 0, high);
        put(b, 60, peak_time, 9000, 2);
        put(b, 61, peak_time, 3000, 2);
        put(b, 63, bound + (k % 2 == 0 ? 0 : (high ? 1 : -1)), 2500, 0);
      end
    end

    // A peak that moves on consecutive hits, each next hit inside the window of the new peak
    // only, the last by the new peak's width
    put(22, 80, 22 * BLOCK_SPECTRA + 10, 5000, 0);
    put(22, 80, 22 * BLOCK_SPECTRA + 16, 6000, 0);
    put(22, 80, 22 * BLOCK_SPECTRA + 22, 7000, 4);
    put(22, 80, 22 * BLOCK_SPECTRA + 43, 3000, 0);
    put(22, 80, 22 * BLOCK_SPECTRA + 44, 3000, 0);
    block_name[22] = "window edges above the peak, a peak moving on consecutive hits";
    block_name[23] = "window edges with a shorter sweep above the peak";

    // A short-list entry kept over two block ends by the sweep of its top trial, absorbing
    // along that sweep up to the edge of its window and no further
    for (int dm = 2; dm <= 10; dm++)
      put(24, dm, 24 * BLOCK_SPECTRA + 200 + 2 * (dm - 2), 9000 - dm, 3);
    put(25, 9, 24 * BLOCK_SPECTRA + 500, 2000, 0);
    put(26, 9, window_edge(24, 2, 24 * BLOCK_SPECTRA + 200, 3, 9, 0, 1), 2000, 0);
    put(26, 9, window_edge(24, 2, 24 * BLOCK_SPECTRA + 200, 3, 9, 0, 1) + 1, 2000, 0);
    put(26, 10, window_edge(24, 2, 24 * BLOCK_SPECTRA + 200, 3, 10, 0, 1) + 1, 2000, 0);
    block_name[24] = "cluster with a long sweep above its peak";
    block_name[25] = "its sweep absorbed";
    block_name[26] = "its sweep absorbed to the window edge, past it opened";

    // A storm with a wide impulse whose sweep runs on: the storm's span absorbs the sweep, and a
    // pulse two blocks later, past the span but inside the window of the impulse's entry, is
    // found because an entry of a vetoed block stays in the next short list only
    lattice(27, 12, 40);
    put(27, 0, 27 * BLOCK_SPECTRA + 200, 20000, 6);
    for (int dm = 1; dm <= 20; dm++) put(27, dm, 27 * BLOCK_SPECTRA + 200 + 3 * dm, 6000, 0);
    for (int dm = 3; dm <= 6; dm++) begin
      longint time_abs = 27 * BLOCK_SPECTRA + 180 + sweep_of(28, dm);
      int b = int'(time_abs / BLOCK_SPECTRA);
      lay(b, dm, int'(time_abs - b * BLOCK_SPECTRA), 0, 3000, clu_model::FATE_SPAN);
    end
    lay(29, 4, 14, 0, 4400, clu_model::FATE_OPENED);
    lay(29, 5, 80, 0, 4000, clu_model::FATE_JOINED);
    block_name[27] = "storm with an impulse";
    block_name[28] = "impulse sweep absorbed by the span";
    block_name[29] = "pulse past the span in the impulse window found";
    block_veto[27] = VETO_STORM;
    block_veto[28] = VETO_NONE;
    block_veto[29] = VETO_NONE;

    // A narrow pulse whose hits in one trial run without a gap well past its peak's window on
    // both sides
    for (int t = 60; t <= 200; t += 2) begin
      put(30, RUN_DM, 30 * BLOCK_SPECTRA + t, 12000 - 40 * (t > 120 ? t - 120 : 120 - t), 2);
    end
    block_name[30] = "trial whose hits run past the peak's window";

    // A wide pulse just after a block start, whose sweep ahead of it in the lower trials runs
    // from the start of each trial's sweep to the block end, rising towards the pulse
    for (int dm = AHEAD_LOW; dm <= AHEAD_HIGH; dm++) begin
      longint peak_time = 32 * BLOCK_SPECTRA + AHEAD_OFFSET;
      longint first = peak_time - (dm < AHEAD_DM ? SWEEP_STEP * (AHEAD_DM - dm) : 0);
      longint last = peak_time + (dm > AHEAD_DM ? SWEEP_STEP * (dm - AHEAD_DM) : 0);
      int off_peak = 100 * (dm < AHEAD_DM ? AHEAD_DM - dm : dm - AHEAD_DM);
      for (longint t = first; t <= last; t += 2) begin
        int apart = int'(t < peak_time ? peak_time - t : t - peak_time);
        put(31, dm, t, 20000 - off_peak - 30 * apart, 6);
      end
    end
    block_name[31] = "sweep ahead of a pulse to the block end";
    block_name[32] = "pulse just after the block start";

    build_span_stimulus();
    build_stream();
  endtask

  // Build the record stream
  function automatic void build_stream();
    stream.delete();
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      stream_first[b] = stream.size();
      for (int d = 0; d < NUM_DMS; d++) begin
        for (int t = 0; t < BLOCK_SPECTRA; t++) begin
          if (grid[b][d][t]) begin
            stream.push_back('{kind: HIT_HIT, tier: '0, dm: DM_W'(d), sweep: SWEEP_W'(sweep_of(b, d)),
                             time_offset: BLOCK_W'(t), width_code: grid_code[b][d][t],
                             snr: grid_snr[b][d][t], block_index: block_index[b],
                             fault: block_fault[b], flush: block_flush[b]});
          end
        end
        stream.push_back('{kind: HIT_DM_END, tier: '0, dm: DM_W'(d), sweep: 0, time_offset: 0,
                         width_code: 0, snr: 0, block_index: block_index[b],
                         fault: block_fault[b], flush: block_flush[b]});
      end
      stream.push_back('{kind: HIT_BLOCK_END, tier: '0, dm: DM_W'(NUM_DMS - 1), sweep: 0, time_offset: 0,
                       width_code: 0, snr: 0, block_index: block_index[b],
                       fault: block_fault[b], flush: block_flush[b]});
    end
    stream_first[NUM_BLOCKS] = stream.size();
  endfunction

  // Two clusters queued in the second block, each with its top trial 30 above its peak, whose
  // reach ends exactly on the first sample of the fourth block and one sample short of it. Only
  // the first entry stays listed in the fourth block, where each would cover a hit on its first
  // sample.
  function automatic void build_reach_stimulus();
    foreach (grid[b, d, t]) grid[b][d][t] = 0;
    directed.delete();
    for (int b = REACH_FIRST; b < REACH_FIRST + REACH_BLOCKS; b++) begin
      block_index[b] = 64'h0000_00BC_0000_0000 + longint'(b) * BLOCK_SPECTRA;
      block_fault[b] = 0;
      block_flush[b] = 0;
      block_dense[b] = 0;
      block_name[b]  = "quiet";
      block_veto[b]  = VETO_NONE;
    end

    // Lay both clusters, DM trials 3 apart up to the top trial
    for (int k = 0; k < 2; k++) begin
      int peak_dm = k == 0 ? REACH_DM : REACH_SHORT_DM;
      int offset = REACH_OFFSET - k;
      lay(REACH_FIRST + 1, peak_dm, offset, 6, 9000, clu_model::FATE_OPENED);
      for (int dm = peak_dm + 3; dm <= peak_dm + REACH_TRIALS; dm += 3) begin
        lay(REACH_FIRST + 1, dm, offset, 6, 3000, clu_model::FATE_JOINED);
      end
    end

    // Put one hit on the first sample of the fourth block in the window of each entry
    lay(REACH_FIRST + 3, REACH_DM + REACH_TRIALS, 0, 6, 2500, clu_model::FATE_ABSORBED);
    lay(REACH_FIRST + 3, REACH_SHORT_DM + REACH_TRIALS + 4, 0, 6, 2500, clu_model::FATE_OPENED);
    block_name[REACH_FIRST+1] = "two clusters queued with reaches one sample apart";
    block_name[REACH_FIRST+2] = "both entries listed";
    block_name[REACH_FIRST+3] = "entry kept by its reach absorbs, entry one short dropped";
    build_stream();
  endfunction

  clu_model model = new();
  int cand_index = 0;
  int expected_cands = 0;

  // Tier passes: each block has its base pass and the passes of its enabled tiers, with hits
  // laid on a grid per pass in tier samples
  bit tier_grid[TIER_BLOCKS][4][NUM_DMS][BLOCK_SPECTRA];
  logic [SNR_W-1:0] tier_snr[TIER_BLOCKS][4][NUM_DMS][BLOCK_SPECTRA];
  logic [WIDTH_CODE_W-1:0] tier_code[TIER_BLOCKS][4][NUM_DMS][BLOCK_SPECTRA];
  longint tier_index[TIER_BLOCKS];
  logic [NUM_TIERS-1:0] tier_enable[TIER_BLOCKS];
  bit tier_flush[TIER_BLOCKS];
  string tier_name[TIER_BLOCKS];
  hit_t tier_stream[$];
  int tier_first[TIER_BLOCKS + 1];
  int tier_passes[TIER_BLOCKS + 1];
  clu_pass_model tier_model;
  int tier_release_tier[$];
  int tier_phase = 0;
  int tier_absorbed_events[4];
  int tier_veto_events[4];
  int tier_record_events[4];
  int merge_found[4];

  function automatic int tier_sweep(int tier, int dm);
    return tier == 0 ? 2 * dm : SWEEP_STEP * dm;
  endfunction

  function automatic void tier_put(int b, int tier, int dm, int t, int snr, int code);
    if (t < 0 || t >= (BLOCK_SPECTRA >> tier) || dm < 0 || dm >= NUM_DMS) return;
    tier_grid[b][tier][dm][t] = 1;
    tier_snr[b][tier][dm][t]  = SNR_W'(snr);
    tier_code[b][tier][dm][t] = WIDTH_CODE_W'(code);
  endfunction

  // Narrow hits 12 samples apart, each opening a cluster of its own
  function automatic void tier_row(int b, int tier, int dm, int first, int count);
    for (int k = 0; k < count; k++) tier_put(b, tier, dm, first + 12 * k, 2000, 0);
  endfunction

  function automatic void build_tier_stimulus();
    foreach (tier_grid[b, p, d, t]) tier_grid[b][p][d][t] = 0;
    for (int b = 0; b < TIER_BLOCKS; b++) begin
      tier_index[b] = 64'h0000_00CD_0000_0000 + longint'(b) * BLOCK_SPECTRA;
      if (b >= TIER_RESTART_BLOCK) tier_index[b] += 40 * BLOCK_SPECTRA;
      tier_enable[b] = 3'b111;
      tier_flush[b] = b == TIER_RESTART_BLOCK + 1;
      tier_name[b] = "tier passes";
    end
    tier_enable[1] = 3'b101;
    tier_enable[7] = 3'b011;
    tier_enable[8] = 3'b101;

    // Background in the upper trials of every pass
    for (int b = 0; b < TIER_BLOCKS; b++) begin
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 6; i++) begin
          tier_put(b, p, draw(44, TIER_DMS - 1), draw(0, (BLOCK_SPECTRA >> p) - 1), draw(1500, 6000),
                   draw(0, 6));
        end
      end
    end

    // The same hits in the base and tier 1 make a record in each
    for (int p = 0; p < 2; p++) begin
      tier_put(0, p, TIER_MERGE_DM, TIER_MERGE_TIME, 4000, 2);
      tier_put(0, p, TIER_MERGE_DM + 1, TIER_MERGE_TIME + 1, 3000, 2);
    end

    // Clusters on each tier's pass end are carried: tier 1 into a block that reopens them, tier 2
    // over a block without its pass, tier 3 over a rise of the block enable
    tier_put(0, 1, 10, 126, 5000, 1);
    tier_put(0, 1, 11, 127, 4000, 1);
    tier_put(1, 1, 11, 1, 6000, 1);
    tier_put(1, 1, 12, 3, 2000, 1);
    tier_put(0, 2, 10, 62, 5000, 1);
    tier_put(2, 2, 10, 1, 3000, 1);
    tier_put(2, 3, 20, 30, 5000, 1);
    tier_put(3, 3, 20, 0, 3000, 1);

    // Carry a tier 1 cluster into the rise of the block enable, which drops it
    tier_put(2, 1, TIER_DROP_DM, 126, 5000, 1);
    tier_name[0] = "tier contexts carried out, the same hits in the base and tier 1";
    tier_name[1] = "tier 1 reopens its carried cluster, tier 2 disabled";
    tier_name[2] = "tier 2 context stamped for another block";
    tier_name[3] = "tier 3 context invalid after the enable rises";

    // A restart queues tier 1's carried cluster, and a flushed block the next one while its
    // short list absorbs
    tier_put(3, 1, 15, 125, 5000, 2);
    tier_put(TIER_RESTART_BLOCK, 1, 16, 126, 5000, 2);
    tier_put(TIER_RESTART_BLOCK, 1, 25, 120, 5000, 2);
    tier_put(TIER_RESTART_BLOCK + 1, 1, 16, 2, 3000, 2);
    tier_put(TIER_RESTART_BLOCK + 1, 1, 27, 10, 3000, 2);
    tier_put(TIER_RESTART_BLOCK, 3, 20, 30, 5000, 6);
    tier_put(TIER_RESTART_BLOCK + 2, 3, 24, 5, 3000, 6);
    tier_name[TIER_RESTART_BLOCK] = "restart with tier 1 carrying";
    tier_name[TIER_RESTART_BLOCK+1] = "flushed with tier 1 carrying";

    // Storm in tier 1, then span hits in its next passes
    tier_row(6, 1, 0, 4, 9);
    tier_row(6, 1, 10, 4, 9);
    tier_row(6, 1, 20, 4, 9);
    tier_put(7, 1, 10, 20, 4000, 0);
    tier_put(7, 1, 0, 50, 4000, 0);
    tier_put(8, 1, 30, 10, 4000, 0);
    tier_name[6] = "storm in tier 1";

    // Storm in the base, which sets every tier's span: the tier passes of its block absorb, also
    // that of tier 3, whose stream starts there, and the next ones by the boxcar and sweep. Tier
    // 2 starts its stream after the storm block, which leaves the base span as it is.
    for (int k = 0; k < 26; k++) tier_put(8, 0, 0, 5 + 9 * k, 2000, 0);
    for (int p = 1; p < 4; p++) begin
      tier_put(8, p, 2, 3, 4000, 0);
      tier_put(8, p, 12, (BLOCK_SPECTRA >> p) - 2, 4000, 3);
      tier_put(9, p, 10, 20, 4000, 0);
      tier_put(9, p, 0, 24, 4000, 0);
      tier_put(10, p, 30, 10, 4000, 0);
      tier_put(10, p, 2, 12, 4000, 0);
    end
    tier_put(10, 0, NUM_DMS - 1, 10, 4000, 6);
    tier_put(10, 0, NUM_DMS - 1, 200, 4000, 6);
    tier_name[7] = "span hits in tier 1's first absorbing pass, tier 3 disabled";
    tier_name[8] = "base storm, tier passes absorb, tier 2 disabled";
    tier_name[9] = "second absorbing pass of every tier";
    tier_name[10] = "trials with a short sweep past the absorbing passes";
    tier_name[11] = "quiet";
    build_tier_stream(TIER_BLOCKS);
  endfunction

  // Build the record stream of the first tier blocks, pass by pass
  function automatic void build_tier_stream(input int blocks);
    tier_stream.delete();
    for (int b = 0; b < blocks; b++) begin
      tier_first[b] = tier_stream.size();
      for (int p = 0; p < 4; p++) begin
        int trials = p == 0 ? NUM_DMS : TIER_DMS;
        int lead = p == 0 ? 0 : TIER_LEAD;
        if (p != 0 && !tier_enable[b][p-1]) continue;
        for (int d = 0; d < trials; d++) begin
          for (int t = 0; t < (BLOCK_SPECTRA >> p); t++) begin
            if (tier_grid[b][p][d][t]) begin
              tier_stream.push_back('{kind: HIT_HIT, tier: TIER_W'(p), dm: DM_W'(d),
                                    sweep: SWEEP_W'(tier_sweep(p, d)),
                                    time_offset: BLOCK_W'(t + lead), width_code: tier_code[b][p][d][t],
                                    snr: tier_snr[b][p][d][t], block_index: tier_index[b], fault: 1'b0,
                                    flush: tier_flush[b]});
            end
          end
          tier_stream.push_back('{kind: HIT_DM_END, tier: TIER_W'(p), dm: DM_W'(d), sweep: 0,
                                time_offset: 0, width_code: 0, snr: 0, block_index: tier_index[b],
                                fault: 1'b0, flush: tier_flush[b]});
        end
        tier_stream.push_back('{kind: HIT_BLOCK_END, tier: TIER_W'(p), dm: DM_W'(trials - 1),
                              sweep: 0, time_offset: 0, width_code: 0, snr: 0,
                              block_index: tier_index[b], fault: 1'b0, flush: tier_flush[b]});
      end
    end
    tier_first[blocks] = tier_stream.size();
    tier_passes[0] = 0;
    for (int b = 0; b < blocks; b++) begin
      tier_passes[b+1] = tier_passes[b] + 1 + $countones(tier_enable[b]);
    end
  endfunction

  // A base cluster carried over a tier 3 pass whose context was never written, into a base pass
  // that opens with the DM_END of trial 0. The marker must wait for the compare that follows the
  // swap and the reopen.
  function automatic void build_swap_stimulus();
    foreach (tier_grid[b, p, d, t]) tier_grid[b][p][d][t] = 0;
    for (int b = 0; b < SWAP_BLOCKS; b++) begin
      tier_index[b] = 64'h0000_00EF_0000_0000 + longint'(b) * BLOCK_SPECTRA;
      tier_enable[b] = 3'b100;
      tier_flush[b] = 1'b0;
      tier_name[b] = "base carries over a tier 3 pass";
    end
    tier_put(0, 0, SWAP_DM, BLOCK_SPECTRA - 2, 5000, 1);
    tier_put(0, 0, SWAP_DM + 1, BLOCK_SPECTRA - 1, 4000, 1);
    tier_put(1, 0, SWAP_DM + 1, 1, 3000, 1);
    tier_name[1] = "base reopens its cluster after the swap, trial 0 empty";
    build_tier_stream(SWAP_BLOCKS);
  endfunction

  // More narrow hits in one tier 1 trial than there are slots. With DELTA_T at 1 each hit opens
  // a cluster of its own, and the storm limit lies above the opened count, so the veto is for the
  // overflow alone. Then a base storm, vetoed for the storm and a full queue, in the block where
  // tier 2 starts its stream, so the tier 2 pass keeps the span and absorbs its hits.
  function automatic void build_tier_overflow_stimulus();
    foreach (tier_grid[b, p, d, t]) tier_grid[b][p][d][t] = 0;
    for (int b = 0; b < OVERFLOW_BLOCKS; b++) begin
      tier_index[b] = 64'h0000_00F1_0000_0000 + longint'(b) * BLOCK_SPECTRA;
      tier_enable[b] = 3'b001;
      tier_flush[b] = 1'b0;
    end
    for (int k = 0; k < OVERFLOW_HITS; k++) tier_put(0, 1, OVERFLOW_DM, 2 + 3 * k, 2000 + k, 0);
    tier_put(1, 1, OVERFLOW_DM, 40, 4000, 2);
    tier_put(1, 1, OVERFLOW_DM + 1, 41, 3000, 2);
    tier_enable[2] = 3'b010;
    for (int dm = 0; dm < 40; dm += 10) begin
      for (int k = 0; k < OVERFLOW_STORM_ROW; k++) tier_put(2, 0, dm, 2 + 3 * k, 2000 + k, 0);
    end
    tier_put(2, 2, 5, 10, 4000, 0);
    tier_put(2, 2, 30, 40, 4000, 0);
    tier_name[0] = "tier 1 overflow alone";
    tier_name[1] = "tier 1 record after the overflow";
    tier_name[2] = "base storm as tier 2 starts its stream";
    build_tier_stream(OVERFLOW_BLOCKS);
  endfunction

  task automatic drive_tier(input int first, input int blocks);
    for (int i = tier_first[first]; i < tier_first[first+blocks]; i++) begin
      for (int b = first; b < first + blocks; b++) begin
        if (i == tier_first[b]) begin
          $display("[%0d] tier block %0d at index 0x%0h, tiers %b: %s", cycle, b, tier_index[b],
                   tier_enable[b], tier_name[b]);
        end
      end
      while (draw(0, 99) < gap_pct) begin
        hit.valid <= 1'b0;
        @(posedge clk);
      end
      hit.valid <= 1'b1;
      hit.hit   <= tier_stream[i];
      @(negedge clk);
      while (!hit.ready) @(negedge clk);
      @(posedge clk);
    end
    hit.valid <= 1'b0;
  endtask

  // Expected output of the tier blocks, with the block enable rising before the given block
  task automatic run_tier_model(input int rise_block, input int blocks = TIER_BLOCKS);
    tier_model = new(cfg.clu_delta_dm, cfg.clu_delta_t, cfg.storm_limit);
    for (int b = 0; b < blocks; b++) begin
      if (b == rise_block) tier_model.enable_rise();
      for (int i = tier_first[b]; i < tier_first[b+1]; i++) tier_model.record(tier_stream[i]);
    end
    model = new();
    model.released = tier_model.released;
    model.release_storm = tier_model.release_storm;
    model.release_index = tier_model.release_index;
    model.absorbed = tier_model.absorbed[0];
    model.vetoes = tier_model.vetoes[0];
    model.span_hits = tier_model.span_hits;
    tier_release_tier = tier_model.release_tier;
    expected_cands = model.released.size();
    $display("Model: %0d tier blocks, %0d records, %0d, %0d, %0d and %0d by pass", blocks,
             expected_cands, tier_model.records[0], tier_model.records[1], tier_model.records[2],
             tier_model.records[3]);
    $display("Model: %0d tier clusters carried, %0d reopened, %0d queued at a restart, %0d at a flush",
             tier_model.tier_carried, tier_model.tier_reopened, tier_model.restart_queued,
             tier_model.flush_queued);
    $display("Model: %0d contexts dropped with parked clusters, %0d with a short list",
             tier_model.dropped_parked, tier_model.dropped_listed);
    $display("Model: %0d tier storms, %0d base storms setting tier spans, %0d tier span hits",
             tier_model.tier_storms, tier_model.base_span_set, tier_model.tier_span_hits);
  endtask

  // Tier 1 veto records of the model for an overflow without a storm
  function automatic int tier_overflow_vetoes();
    int count = 0;
    foreach (tier_model.released[i]) begin
      cand_t c = tier_model.released[i];
      if (c.flags[CAND_FLAG_VETO] && c.flags[CAND_FLAG_OVERFLOW] && !c.flags[CAND_FLAG_STORM] &&
          c.flags[6:5] == 2'd1)
        count++;
    end
    return count;
  endfunction

  // Expected candidates
  int releases = 0;
  int absorbed_events = 0;
  int veto_events = 0;
  int span_events = 0;
  bit checking = 1;

  // Drive the records of the first blocks
  bit abort_drive = 0;
  bit driving = 0;

  task automatic drive(input int first, input int blocks);
    int b = first;
    driving = 1;
    for (int i = stream_first[first]; i < stream_first[first+blocks]; i++) begin
      if (i == stream_first[b]) begin
        $display("[%0d] block %0d at index 0x%0h: %s", cycle, b, block_index[b], block_name[b]);
        b++;
      end
      while (!block_dense[b-1] && draw(
          0, 99
      ) < gap_pct) begin
        hit.valid <= 1'b0;
        @(posedge clk);
      end
      hit.valid <= 1'b1;
      hit.hit   <= stream[i];
      @(negedge clk);
      while (!hit.ready && !abort_drive) @(negedge clk);
      if (abort_drive) break;
      @(posedge clk);
    end
    hit.valid <= 1'b0;
    driving = 0;
  endtask

  // Expected output for the first blocks
  task automatic run_model(input int first, input int blocks);
    model = new();
    model.delta_dm = cfg.clu_delta_dm;
    model.delta_t = cfg.clu_delta_t;
    model.storm_limit = cfg.storm_limit;
    for (int i = stream_first[first]; i < stream_first[first+blocks]; i++) model.record(stream[i]);
    expected_cands = model.released.size();
    $display("Model: %0d blocks, %0d candidates, %0d carried, %0d absorbed, %0d vetoes", blocks,
             expected_cands, model.carried, model.absorbed, model.vetoes);
    $display("Model: %0d carried clusters queued and %0d hits absorbed at flushed blocks",
             model.flush_queued, model.flush_absorbed);
    $display("Model: longest carry %0d blocks, %0d unmoved carried clusters queued",
             model.longest_carry, model.unmoved_queued);
    $display("Model: %0d short-list entries kept, %0d kept again, %0d dropped", model.kept,
             model.kept_again, model.short_dropped);
    $display("Model: %0d span hits", model.span_hits);
  endtask

  // Check that the model gives the directed span hits and the blocks of the range the outcomes
  // they were laid for
  task automatic check_span_stimulus(input int first, input int blocks);
    foreach (directed[j]) begin
      directed_t case_hit = directed[j];
      longint time_abs;
      longint key;
      if (case_hit.block < first || case_hit.block >= first + blocks) continue;
      if (case_hit.fate == clu_model::FATE_ANY) continue;
      time_abs = block_index[case_hit.block] + case_hit.time_abs % BLOCK_SPECTRA;
      key = clu_model::fate_key(time_abs, case_hit.dm);
      check(model.fate.exists(key) && model.fate[key] == case_hit.fate, $sformatf(
            "stimulus: hit of block %0d in trial %0d at offset %0d is %s, laid as %s",
            case_hit.block,
            case_hit.dm,
            case_hit.time_abs % BLOCK_SPECTRA,
            model.fate.exists(
                key
            ) ? model.fate[key].name() : "missing",
            case_hit.fate.name()
            ));
    end
    for (int b = first; b < first + blocks; b++) begin
      veto_e seen = VETO_NONE;
      if (block_veto[b] == VETO_ANY) continue;
      foreach (model.released[i]) begin
        cand_t c = model.released[i];
        if (c.flags[CAND_FLAG_VETO] && c.peak_index == block_index[b]) begin
          if (c.flags[CAND_FLAG_STORM] && c.flags[CAND_FLAG_OVERFLOW]) seen = VETO_BOTH;
          else if (c.flags[CAND_FLAG_STORM]) seen = VETO_STORM;
          else seen = VETO_OVERFLOW;
        end
      end
      check(seen == block_veto[b], $sformatf(
            "stimulus: block %0d gives veto %s, laid for %s", b, seen.name(), block_veto[b].name()
            ));
    end
  endtask

  // Wait for the last release, then check the totals
  task automatic settle(input int blocks);
    wait (cand_index >= expected_cands && releases >= blocks);
    repeat (200) @(posedge clk);
    check(cand_index == expected_cands, $sformatf(
          "candidate count %0d, expected %0d", cand_index, expected_cands));
    check(releases == blocks, $sformatf("released blocks %0d", releases));
    check(absorbed_events == model.absorbed, $sformatf(
          "absorbed events %0d, expected %0d", absorbed_events, model.absorbed));
    check(veto_events == model.vetoes, $sformatf(
          "veto events %0d, expected %0d", veto_events, model.vetoes));
    check(span_events == model.span_hits, $sformatf(
          "span events %0d, expected %0d", span_events, model.span_hits));
  endtask

  task automatic clear_counts();
    cand_index = 0;
    releases = 0;
    absorbed_events = 0;
    veto_events = 0;
    span_events = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) cand.ready <= draw(0, 99) < ready_pct;
  end

  // Reset with nothing in flight
  task automatic reset_quietly();
    checking = 0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Pulses that the rule must release as candidates of their own
  longint after_storm_index;
  longint past_edge_index;
  int after_storm_found = 0;
  int past_edge_found = 0;
  int run_found = 0;
  int ahead_found = 0;
  int ahead_at_peak = 0;
  int past_span_found = 0;

  function automatic longint ahead_index();
    return block_index[32] + AHEAD_OFFSET;
  endfunction

  function automatic bit in_blocks(longint index, int first, int last);
    return index >= block_index[first] && index < block_index[last] + BLOCK_SPECTRA;
  endfunction

  // Compare the candidates
  always @(posedge clk) begin
    cand_t expected;
    if (rst_n && checking && cand.valid && cand.ready) begin
      if (!cand.cand.flags[CAND_FLAG_VETO] && cand.cand.peak_index == after_storm_index)
        after_storm_found++;
      if (!cand.cand.flags[CAND_FLAG_VETO] && cand.cand.peak_index == past_edge_index)
        past_edge_found++;
      if (!cand.cand.flags[CAND_FLAG_VETO] && in_blocks(
              cand.cand.peak_index, 30, 30
          ) && cand.cand.dm_low <= DM_W'(RUN_DM) && cand.cand.dm_high >= DM_W'(RUN_DM))
        run_found++;
      if (!cand.cand.flags[CAND_FLAG_VETO] && in_blocks(
              cand.cand.peak_index, 31, 32
          ) && cand.cand.dm_low <= DM_W'(AHEAD_HIGH) && cand.cand.dm_high >= DM_W'(AHEAD_LOW)) begin
        ahead_found++;
        if (cand.cand.peak_index == ahead_index() && cand.cand.dm == DM_W'(AHEAD_DM))
          ahead_at_peak++;
      end
      if (!cand.cand.flags[CAND_FLAG_VETO] && cand.cand.peak_index == block_index[PAST_SPAN_BLOCK] +
          PAST_SPAN_OFFSET && cand.cand.dm == DM_W'(PAST_SPAN_DM) && cand.cand.dm_low == DM_W'(PAST_SPAN_DM - 2) &&
          cand.cand.dm_high == DM_W'(PAST_SPAN_DM))
        past_span_found++;
      if (cand_index < model.released.size()) begin
        expected = model.released[cand_index];
        check(cand.cand == expected, $sformatf(
              "candidate %0d: got index 0x%0h dm %0d code %0d snr %0d flags 0x%0h hits %0d dm %0d..%0d t %0d..%0d, expected index 0x%0h dm %0d code %0d snr %0d flags 0x%0h hits %0d dm %0d..%0d t %0d..%0d",
              cand_index,
              cand.cand.peak_index,
              cand.cand.dm,
              cand.cand.width_code,
              cand.cand.snr,
              cand.cand.flags,
              cand.cand.hits,
              cand.cand.dm_low,
              cand.cand.dm_high,
              cand.cand.time_low,
              cand.cand.time_high,
              expected.peak_index,
              expected.dm,
              expected.width_code,
              expected.snr,
              expected.flags,
              expected.hits,
              expected.dm_low,
              expected.dm_high,
              expected.time_low,
              expected.time_high
              ));
      end else begin
        check(0, "candidate beyond the expected stream");
      end
      cand_index++;
    end
    if (rst_n && checking && release_block && tier_phase != 0) begin
      if (releases < tier_release_tier.size()) begin
        check(int'(release_tier) == tier_release_tier[releases], $sformatf(
              "release %0d: tier %0d, expected %0d", releases, release_tier,
              tier_release_tier[releases]));
      end
    end
    if (rst_n && checking && cand.valid && cand.ready && tier_phase != 0 &&
        !cand.cand.flags[CAND_FLAG_VETO] && cand.cand.dm == DM_W'(TIER_MERGE_DM) &&
        (cand.cand.peak_index == tier_index[0] + TIER_MERGE_TIME ||
         cand.cand.peak_index == (tier_index[0] >> 1) + TIER_MERGE_TIME)) begin
      merge_found[cand.cand.flags[6:5]]++;
    end
    if (rst_n && checking) begin
      for (int k = 0; k < NUM_TIERS; k++) begin
        if (events[int'(EV_TIER1_ABSORBED)+TIER_EVENTS*k]) tier_absorbed_events[k+1]++;
        if (events[int'(EV_TIER1_VETO)+TIER_EVENTS*k]) tier_veto_events[k+1]++;
        if (events[int'(EV_TIER1_CANDIDATES)+TIER_EVENTS*k]) tier_record_events[k+1]++;
      end
    end
    if (rst_n && checking && release_block) begin
      if (releases < model.release_index.size()) begin
        check(
            release_storm == model.release_storm[releases] &&
                release_index == model.release_index[releases],
            $sformatf(
            "release %0d: storm %0d index 0x%0h, expected storm %0d index 0x%0h",
            releases,
            release_storm,
            release_index,
            model.release_storm[releases],
            model.release_index[releases]
            ));
      end else begin
        check(0, "release beyond the expected blocks");
      end
      releases++;
    end
    if (rst_n && checking && events[EV_ABSORBED]) absorbed_events++;
    if (rst_n && checking && events[EV_VETO]) veto_events++;
    if (rst_n && checking && events[EV_SPAN]) span_events++;
  end

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    repeat (4) void'(next_random());
    gap_pct   = draw(0, 40);
    ready_pct = draw(20, 100);
    $display("Clustering test, seed %0d, %0d blocks, %0d%% input gaps, %0d%% output ready", seed,
             NUM_BLOCKS, gap_pct, ready_pct);

    cfg = '0;
    cfg.clu_delta_dm = 8'd4;
    cfg.clu_delta_t = 8'd5;
    cfg.storm_limit = 16'(STORM_LIMIT);
    hit.valid = 1'b0;
    hit.hit = '0;
    cand.ready = 1'b0;

    build_stimulus();
    after_storm_index = block_index[29] + 14;
    past_edge_index   = block_index[24] + window_edge(24, 2, 200, 3, 9, 0, 1) + 1;
    run_model(0, FIRST_BLOCKS);

    // Check the stimulus reaches the cases it is meant to
    check(model.carried > 2, "stimulus carries clusters");
    check(model.absorbed > 0, "stimulus absorbs hits in the short list");
    check(model.vetoes >= 3, "stimulus vetoes blocks");
    check(model.flush_queued > 0, "stimulus carries a cluster into a flushed block");
    check(model.flush_absorbed > 0, "stimulus absorbs hits in the short list of a flushed block");
    check(model.longest_carry >= 3, "stimulus carries a cluster over three blocks");
    check(model.unmoved_queued > 0, "stimulus queues a carried cluster whose peak stayed");
    check(model.kept_again > 0, "stimulus keeps a short-list entry over two block ends");
    check(model.short_dropped > 0, "stimulus drops entries past the end of the short list");
    check(model.vetoed_parked > 0, "stimulus vetoes a block with a cluster to carry");
    check(model.faulted_vetoes > 0, "stimulus vetoes a block with a fault");
    check(model.overflow_alone > 0, "stimulus vetoes a block for overflow alone");
    check(model.swept_before > 0, "stimulus joins a hit before the peak by the sweep difference");
    check(model.swept_after > 0, "stimulus joins a hit after the peak by the sweep difference");
    for (int side = 0; side < 2; side++) begin
      for (int bound = 0; bound < 2; bound++) begin
        check(model.edge_inside[side][bound] > 0 && model.edge_outside[side][bound] > 0, $sformatf(
              "stimulus puts hits on and past the %s window edge with a %s sweep",
              bound ? "high" : "low",
              side ? "longer" : "shorter"
              ));
      end
    end
    check(model.kept_by_sweep > 0,
          "stimulus keeps a short-list entry by the sweep of its top trial");
    check(model.absorbed_vetoed > 0, "stimulus absorbs hits in an entry of a vetoed block");
    check(model.vetoed_expired > 0,
          "stimulus drops an entry of a vetoed block that its reach would keep");
    check(model.near_only > 0, "stimulus joins a hit by the time range outside the sweep window");
    check(model.near_only_short > 0,
          "stimulus absorbs a hit by an entry's time range outside its sweep window");
    check_span_stimulus(0, FIRST_BLOCKS);
    check(model.block_events[block_index[35]] == STORM_LIMIT + 1, $sformatf(
          "stimulus: %0d events in the storm block after the span's narrow hit, expected %0d",
          model.block_events[block_index[35]],
          STORM_LIMIT + 1
          ));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive(0, FIRST_BLOCKS);
    $display("[%0d] all records sent", cycle);
    settle(FIRST_BLOCKS);
    check(after_storm_found == 1, $sformatf(
          "%0d candidates for the pulse inside the window of a vetoed block's entry, expected one",
          after_storm_found
          ));
    check(past_edge_found == 1, $sformatf(
          "%0d candidates for the hit past the window edge of a kept entry, expected one",
          past_edge_found
          ));
    check(run_found == 1, $sformatf(
          "%0d candidates for the trial whose hits run past the peak's window, expected one",
          run_found
          ));
    check(ahead_found == 1 && ahead_at_peak == 1, $sformatf(
          "%0d candidates for the pulse with its sweep ahead, %0d at the pulse, expected one",
          ahead_found,
          ahead_at_peak
          ));
    check(past_span_found == 1, $sformatf(
          "%0d candidates for the pulse just past the span with its peak in trial %0d, expected one",
          past_span_found,
          PAST_SPAN_DM
          ));

    // Reset in the middle of traffic, then start again
    checking = 0;
    fork
      drive(0, FIRST_BLOCKS);
    join_none
    repeat (draw(200, 3000)) @(posedge clk);
    $display("[%0d] reset during traffic", cycle);
    abort_drive = 1;
    rst_n <= 1'b0;
    wait (!driving);
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      check(!cand.valid && !hit.ready && !release_block, "quiet in reset");
    end
    abort_drive = 0;
    run_model(0, 6);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    drive(0, 6);
    $display("[%0d] all records sent after reset", cycle);
    settle(6);

    // A storm, then reset: the next block index is the first block after the reset and lies
    // outside any span
    reset_quietly();
    run_model(RESET_BLOCK, 1);
    check_span_stimulus(RESET_BLOCK, 1);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    drive(RESET_BLOCK, 1);
    settle(1);
    reset_quietly();
    cfg.storm_limit = 16'(SPAN_STORM_LIMIT);
    run_model(AFTER_RESET, NUM_BLOCKS - AFTER_RESET);
    check_span_stimulus(AFTER_RESET, NUM_BLOCKS - AFTER_RESET);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    drive(AFTER_RESET, NUM_BLOCKS - AFTER_RESET);
    $display("[%0d] all records sent after the storm and reset", cycle);
    settle(NUM_BLOCKS - AFTER_RESET);

    // A context swap before a base pass that reopens a cluster, run while the context rows are
    // still unwritten
    reset_quietly();
    cfg.enable = 1'b1;
    build_swap_stimulus();
    run_tier_model(-1, SWAP_BLOCKS);
    check(tier_model.records[0] == 1, $sformatf(
          "swap stimulus gives %0d base records, expected one", tier_model.records[0]));
    check(tier_model.pass[0].carried == 1, "swap stimulus carries the base cluster over the swap");
    clear_counts();
    tier_phase = 1;
    checking = 1;
    rst_n <= 1'b1;
    drive_tier(0, SWAP_BLOCKS);
    $display("[%0d] all swap records sent", cycle);
    settle(tier_passes[SWAP_BLOCKS]);

    // Tier passes, with the block enable rising before tier block 3
    reset_quietly();
    cfg.storm_limit = 16'(STORM_LIMIT);
    cfg.enable = 1'b1;
    build_tier_stimulus();
    run_tier_model(3);
    check(tier_model.tier_carried > 3, "tier stimulus carries clusters in tier passes");
    check(tier_model.tier_reopened > 0, "tier stimulus reopens a carried tier cluster");
    check(tier_model.dropped_parked >= 3,
          "tier stimulus drops three contexts with parked clusters");
    check(tier_model.restart_queued > 0, "tier stimulus queues a carried tier cluster at a restart");
    check(tier_model.flush_queued > 0, "tier stimulus queues a carried tier cluster at a flush");
    check(tier_model.tier_storms > 0, "tier stimulus vetoes a tier pass for a storm");
    check(tier_model.base_span_set > 0, "tier stimulus sets the tier spans by a base storm");
    check(tier_model.tier_span_hits > 8, "tier stimulus raises span hits in tier passes");
    check(tier_model.span_kept_at_start > 0,
          "tier stimulus keeps a base storm's span over a tier stream start in its block");
    check(tier_model.span_cleared_at_start > 0,
          "tier stimulus clears a tier's span at its stream start after the storm block");
    check(tier_model.pass[3].absorbed > 0,
          "tier stimulus absorbs a hit in the entry of a cluster queued at a flushed tier pass");
    check(tier_model.absorbed[1] > 0, "tier stimulus absorbs hits in a tier short list");
    check(tier_model.pass[1].flush_absorbed > 0,
          "tier stimulus absorbs a hit in the kept short list of a flushed tier pass");
    clear_counts();
    foreach (tier_absorbed_events[p]) begin
      tier_absorbed_events[p] = 0;
      tier_veto_events[p] = 0;
      tier_record_events[p] = 0;
      merge_found[p] = 0;
    end
    tier_phase = 1;
    checking = 1;
    rst_n <= 1'b1;
    drive_tier(0, 3);
    wait (releases >= tier_passes[3]);
    repeat (4) @(posedge clk);
    cfg.enable <= 1'b0;
    repeat (4) @(posedge clk);
    cfg.enable <= 1'b1;
    repeat (4) @(posedge clk);
    drive_tier(3, TIER_BLOCKS - 3);
    $display("[%0d] all tier records sent", cycle);
    settle(tier_passes[TIER_BLOCKS]);
    for (int p = 1; p < 4; p++) begin
      check(tier_absorbed_events[p] == tier_model.absorbed[p], $sformatf(
            "tier %0d absorbed events %0d, expected %0d", p, tier_absorbed_events[p],
            tier_model.absorbed[p]));
      check(tier_veto_events[p] == tier_model.vetoes[p], $sformatf(
            "tier %0d veto events %0d, expected %0d", p, tier_veto_events[p],
            tier_model.vetoes[p]));
      check(tier_record_events[p] == tier_model.records[p], $sformatf(
            "tier %0d record events %0d, expected %0d", p, tier_record_events[p],
            tier_model.records[p]));
    end
    check(merge_found[0] == 1 && merge_found[1] == 1, $sformatf(
          "%0d base and %0d tier 1 records for the same hits, expected one each", merge_found[0],
          merge_found[1]));

    // Overflow veto of a tier pass, and span hits of tier 2
    reset_quietly();
    cfg.clu_delta_t = 8'(OVERFLOW_DELTA_T);
    cfg.storm_limit = 16'(OVERFLOW_STORM_LIMIT);
    cfg.enable = 1'b1;
    build_tier_overflow_stimulus();
    run_tier_model(-1, OVERFLOW_BLOCKS);
    check(tier_overflow_vetoes() == 1, $sformatf(
          "overflow stimulus gives %0d tier 1 vetoes for overflow alone, expected one",
          tier_overflow_vetoes()));
    check(tier_model.records[1] == 2, $sformatf(
          "overflow stimulus gives %0d tier 1 records with the veto, expected two",
          tier_model.records[1]));
    check(tier_model.base_span_set == 1, $sformatf(
          "overflow stimulus gives %0d base storm vetoes, expected one", tier_model.base_span_set));
    check(tier_model.pass[2].span_hits == 2, $sformatf(
          "overflow stimulus gives %0d tier 2 span hits, expected two",
          tier_model.pass[2].span_hits));
    clear_counts();
    foreach (tier_veto_events[p]) begin
      tier_veto_events[p]   = 0;
      tier_record_events[p] = 0;
    end
    tier_phase = 1;
    checking = 1;
    rst_n <= 1'b1;
    drive_tier(0, OVERFLOW_BLOCKS);
    $display("[%0d] all overflow records sent", cycle);
    settle(tier_passes[OVERFLOW_BLOCKS]);
    check(tier_veto_events[1] == tier_model.vetoes[1] && tier_record_events[1] == tier_model.records[1],
          $sformatf("tier 1 overflow run: %0d veto and %0d record events, expected %0d and %0d",
                    tier_veto_events[1], tier_record_events[1], tier_model.vetoes[1],
                    tier_model.records[1]));

    // Short-list entries whose reach ends on the block end and one sample before it
    reset_quietly();
    cfg.clu_delta_t = 8'd5;
    cfg.storm_limit = 16'(STORM_LIMIT);
    cfg.enable = 1'b0;
    tier_phase = 0;
    build_reach_stimulus();
    run_model(REACH_FIRST, REACH_BLOCKS);
    check_span_stimulus(REACH_FIRST, REACH_BLOCKS);
    check(model.kept == 1, $sformatf(
          "reach stimulus keeps %0d short-list entries, expected one", model.kept));
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    drive(REACH_FIRST, REACH_BLOCKS);
    $display("[%0d] all reach records sent", cycle);
    settle(REACH_BLOCKS);
    finish();
  end

endmodule

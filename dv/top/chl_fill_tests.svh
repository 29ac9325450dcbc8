// Fills that cost live packets

localparam int FILL_START_LOW = 200;
localparam int FILL_START_HIGH = 255;
localparam int FILL_CUT_LOW = 12;
localparam int FILL_CUT_HIGH = 19;
localparam int FILL_LIVE_SPECTRA = 40;
localparam int FILL_AFTER_SPECTRA = 120;
localparam int FILL_QUIET_CYCLES = 20_000;
localparam int FILL_JUMP_LOW = 976;
localparam int FILL_JUMP_HIGH = 1003;
localparam int FILL_TIER_JUMP_LOW = 600;
localparam int FILL_TIER_JUMP_HIGH = 974;
localparam int FILL_LEAD_TILES = 32;
localparam int FILL_RAISED_LIMIT = 4221;
localparam int FILL_WINDOW_LAG = 7;
localparam int FILL_JUMP_SPREAD = 8;
localparam int FILL_LIMIT_MARGIN = 6;
localparam int FILL_BOUND_SPARE = 250;
localparam int FILL_BOUND_HELD_BLOCKS = 4;
localparam longint FILL_WATCHDOG_SPARE = 1_000_000;

// Stage-1 time of one block without tiers at the full rate. The Reorder window of the specification gives 264,200
// cycles at full size. The reduced figure was taken from the stage-1 reads and writes of restart_fill (8,570 to
// 8,830 cycles per block) and is scaled with the stage-1 work for other sizes.
localparam longint FILL_STAGE1_FULL_CYCLES = 264_200;
localparam longint FILL_STAGE1_REDUCED_CYCLES = 8_900;
localparam int FILL_REDUCED_CHANNELS = 256;
localparam int FILL_REDUCED_COARSE = 8;
localparam longint FILL_STAGE1_CYCLES = NUM_CHANNELS == MAX_CHANNELS ? FILL_STAGE1_FULL_CYCLES :
    FILL_STAGE1_REDUCED_CYCLES * NUM_CHANNELS * NUM_COARSE / (FILL_REDUCED_CHANNELS * FILL_REDUCED_COARSE);

chl_rng fill_rng;
bit fill_counting;

function automatic longint unsigned fill_block_end(longint unsigned index);
  return (index + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA * BLOCK_SPECTRA;
endfunction

// Stage-1 time of a block in spectrum periods of the source
function automatic int fill_stage1_periods();
  return int'((FILL_STAGE1_CYCLES + source.period - 1) / source.period);
endfunction

// Longest jump whose fills fit in the time-major ring's lead over stage 1
function automatic int fill_jump_bound(int tm_tiles);
  return BLOCK_SPECTRA * (tm_tiles / TILES_PER_BLOCK - FILL_BOUND_HELD_BLOCKS) + FILL_BOUND_SPARE -
      fill_stage1_periods();
endfunction

task automatic fill_hold(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// Single-packet spectra at the full rate, the default tables of the size and memory as in the stream tests
task automatic fill_prepare(bit tiers);
  string path = NUM_CHANNELS == MAX_CHANNELS ? TARGET_TABLES : TARGET_REDUCED_TABLES;
  string tier_path = NUM_CHANNELS == MAX_CHANNELS ? TARGET_TIER_TABLES : TARGET_REDUCED_TIER_TABLES;

  prepare(254);
  if (!$test$plusargs("tables=")) begin
    check(tables.load(path), $sformatf("cannot read the table file %s", path));
    $display("tb: tables from %s", path);
  end
  source.packet_channels = NUM_CHANNELS;
  fill_rng = new(longint'(seed) * 23 + 8);
  fill_counting = !tiers && $test$plusargs("count_overflow");
  check(source.period > 0, "the fill tests need a spectrum period");
  if (source.period <= 0) source.period = FULL_RATE_PERIOD * NUM_CHANNELS / MAX_CHANNELS;

  if (tiers) begin
    void'($value$plusargs("tier_tables=%s", tier_path));
    check(target_tier_load(tier_path), $sformatf("cannot read the tier tables of every tier from %s", tier_path));
    $display("tb: tier tables from %s", tier_path);
  end
endtask

// Rings and limits of the run, other registers at their reset values, every tier on when asked
task automatic fill_configure(int tm_tiles, int resync_limit, bit tiers);
  settings.tm_tiles = tm_tiles;
  settings.resync_limit = resync_limit;
  settings.place_rings(NUM_CHANNELS, NUM_COARSE);
  apply_reset(8);
  if (tiers) target_tier_configure();
  else configure();
  $display(
      "tb: one packet every %0d cycles, TM_TILES %0d, RESYNC_LIMIT %0d, SPECTRUM_PERIOD %0d, memory after %0d to %0d cycles",
      source.period, settings.tm_tiles, settings.resync_limit, settings.spectrum_period, u_mem.latency_min,
      u_mem.latency_max);
endtask

// Watchdog from the spectra that the run spans, unless given
function automatic void fill_watchdog(longint unsigned first, longint unsigned run_end);
  if ($test$plusargs("max_cycles=")) return;
  max_cycles = cycle + (run_end - first) * longint'(source.period) * 3 / 2 + FILL_WATCHDOG_SPARE;
  $display("tb: watchdog at cycle %0d", max_cycles);
endfunction

task automatic fill_start(bit tiers);
  if (tiers) begin
    target_tier_start();
    return;
  end
  if (!fill_counting) begin
    start_stream();
    return;
  end

  // Count overflows without the reference model, which admits every packet
  host.stop = 0;
  fork
    host.run_service();
  join_none
  host.set_enable(1);
  $display("[%0d] tb: stream enabled without the reference model, overflows counted", cycle);
endtask

// Ingest counters of the run, then the model's results
task automatic fill_finish(int fills, int restarts, bit tiers);
  bit [31:0] overflows;
  bit [31:0] admitted;
  bit [31:0] missing;
  bit [31:0] resyncs;

  host.read_counter(EV_OVERFLOW, overflows);
  host.read_counter(EV_PACKETS, admitted);
  host.read_counter(EV_MISSING, missing);
  host.read_counter(EV_RESYNC, resyncs);
  $display("[%0d] tb: OVERFLOW %0d, PACKETS %0d of %0d delivered, MISSING %0d for %0d fills, RESYNC %0d", cycle,
           overflows, admitted, source.delivered.num(), missing, fills, resyncs);

  if (fill_counting) begin
    // Take each overflowed spectrum as one more fill, because its only packet was dropped
    check(admitted + overflows == source.delivered.num(), $sformatf(
          "PACKETS %0d and OVERFLOW %0d for %0d packets delivered", admitted, overflows, source.delivered.num()));
    check(missing == fills + overflows, $sformatf(
          "MISSING %0d, expected %0d fills and %0d overflows", missing, fills, overflows));
    expect_counter(EV_RESYNC, restarts);
    expect_counter(EV_INCOMPLETE, 0);
    expect_counter(EV_STALE, 0);
    expect_counter(EV_DUPLICATE, 0);
    check(dd_seen > 0, "no dedispersed sample in the run");
    return;
  end

  fault_check_fills(fills, restarts);
  if (!tiers) begin
    detach_model(1);
    return;
  end
`ifndef CHL_NO_MODEL
  check(fill_empty_tier_tiles() > 0, "no empty tier tile in the run");
`endif
  target_tier_check_passes();
endtask

`ifndef CHL_NO_MODEL
// Tier tiles of the run that the model found empty, over every tier
function automatic longint unsigned fill_empty_tier_tiles();
  longint unsigned total = 0;
  if (case_checker == null) return 0;
  foreach (case_checker.tiers[k]) begin
    chl_tier_model   tier_model = case_checker.tiers[k];
    longint unsigned tiles = tier_model.count.exists("EMPTY_TIER_TILES") ? tier_model.count["EMPTY_TIER_TILES"] : 0;
    $display("[%0d] tb: %0d empty tier %0d tiles in the model", cycle, tiles, k + 1);
    total += tiles;
  end
  return total;
endfunction
`endif

// Start near a block end, restart far ahead near a block end, then an outage ended by a jump below RESYNC_LIMIT
task automatic fill_restart_and_jump(bit tiers, int jump_low, int jump_high);
  chl_settings reset_values = new();
  int start_offset;
  int cut;
  int restart_offset;
  int jump;
  int fills;
  longint unsigned first;
  longint unsigned last;
  longint unsigned restart;
  longint unsigned resume;
  longint unsigned run_end;

  fill_prepare(tiers);
  start_offset = fill_rng.range(FILL_START_LOW, FILL_START_HIGH);
  cut = fill_rng.range(FILL_CUT_LOW, FILL_CUT_HIGH);
  restart_offset = fill_rng.range(FILL_START_LOW, FILL_START_HIGH);
  jump = fill_rng.range(jump_low, jump_high);
  fill_configure(reset_values.tm_tiles, reset_values.resync_limit, tiers);

  // Place the restart a block past RESYNC_LIMIT + 256, and end the run at a block end
  first = BLOCK_SPECTRA + start_offset;
  last = 2 * BLOCK_SPECTRA + cut - 1;
  restart = ((last + settings.resync_limit + BLOCK_SPECTRA) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA + restart_offset;
  resume = restart + FILL_LIVE_SPECTRA - 1 + jump;
  run_end = fill_block_end(resume + FILL_AFTER_SPECTRA);
  check(jump + FILL_WINDOW_LAG < settings.resync_limit, $sformatf("a jump of %0d spectra restarts the stream", jump));

  // Count the fills of the start, the cut block, the restarted block and the jump
  fills = start_offset + (BLOCK_SPECTRA - cut) + restart_offset + (jump - 1);
  $display(
      "tb: start at offset %0d, cut %0d spectra into block 2, restart at offset %0d, jump of %0d spectra, %0d fills",
      start_offset, cut, restart_offset, jump, fills);

  fill_watchdog(first, run_end);
  fill_start(tiers);
  source.run(first, int'(last - first + 1));
  fill_hold(source.period);
  $display("[%0d] tb: restart from spectrum %0d to %0d", cycle, last, restart);
  source.run(restart, FILL_LIVE_SPECTRA);
  fill_hold(FILL_QUIET_CYCLES);
  $display("[%0d] tb: input silent for %0d cycles, resuming at %0d, %0d spectra past %0d", cycle, FILL_QUIET_CYCLES,
           resume, jump, resume - jump);
  source.run(resume, int'(run_end - resume));
  stop_stream();

  fill_finish(fills, 1, tiers);
endtask

// Send from a block start, then an outage ended by a jump below RESYNC_LIMIT
task automatic fill_outage_jump(int tm_tiles, int resync_limit);
  int bound = fill_jump_bound(tm_tiles);
  int jump;
  longint unsigned first = BLOCK_SPECTRA;
  longint unsigned resume;
  longint unsigned run_end;

  // Take the jump just below the limit, also when its distance is taken from newest - 7
  jump = fill_rng.range(resync_limit - FILL_WINDOW_LAG - FILL_JUMP_SPREAD, resync_limit - FILL_WINDOW_LAG - 1);
  void'($value$plusargs("jump=%d", jump));
  $display(
      "tb: TM_TILES %0d, RESYNC_LIMIT %0d, stage 1 takes %0d spectrum periods, bound %0d, jump of %0d spectra %s it",
      tm_tiles, resync_limit, fill_stage1_periods(), bound, jump, jump <= bound ? "within" : "beyond");
  check(jump + FILL_WINDOW_LAG < resync_limit, $sformatf("a jump of %0d spectra restarts the stream", jump));
  fill_configure(tm_tiles, resync_limit, 0);

  resume  = first + FILL_LIVE_SPECTRA - 1 + jump;
  run_end = fill_block_end(resume + FILL_AFTER_SPECTRA);
  fill_watchdog(first, run_end);
  fill_start(0);
  source.run(first, FILL_LIVE_SPECTRA);
  fill_hold(FILL_QUIET_CYCLES);
  $display("[%0d] tb: input silent for %0d cycles, resuming at %0d, %0d spectra past %0d", cycle, FILL_QUIET_CYCLES,
           resume, jump, resume - jump);
  source.run(resume, int'(run_end - resume));
  stop_stream();

  fill_finish(jump - 1, 0, 0);
endtask

task automatic test_fill_jump();
  fill_restart_and_jump(0, FILL_JUMP_LOW, FILL_JUMP_HIGH);
endtask

task automatic test_tier_fill_jump();
  fill_restart_and_jump(1, FILL_TIER_JUMP_LOW, FILL_TIER_JUMP_HIGH);
endtask

// Start near a block end with every tier on, and send to the end of the next block
task automatic test_tier_fill_start();
  chl_settings reset_values = new();
  int start_offset;
  longint unsigned first;
  longint unsigned run_end = 3 * BLOCK_SPECTRA;

  fill_prepare(1);
  start_offset = fill_rng.range(FILL_START_LOW, FILL_START_HIGH);
  first = BLOCK_SPECTRA + start_offset;
  $display("tb: start at offset %0d of block 1, every tier on, to the end of block 2", start_offset);
  fill_configure(reset_values.tm_tiles, reset_values.resync_limit, 1);

  fill_watchdog(first, run_end);
  fill_start(1);
  source.run(first, int'(run_end - first));
  stop_stream();

  fill_finish(start_offset, 0, 1);
endtask

// The smallest ring that sustains the full rate, with RESYNC_LIMIT lowered to keep every jump within the bound
task automatic test_lead_jump();
  int tm_tiles = FILL_LEAD_TILES;
  int limit;

  fill_prepare(0);
  void'($value$plusargs("tm_tiles=%d", tm_tiles));
  limit = fill_jump_bound(tm_tiles) - FILL_LIMIT_MARGIN;
  void'($value$plusargs("resync_limit=%d", limit));
  fill_outage_jump(tm_tiles, limit);
endtask

// A raised RESYNC_LIMIT, with the smallest ring from the reset size on whose bound keeps every jump
task automatic test_resync_jump();
  chl_settings reset_values = new();
  int tm_tiles = reset_values.tm_tiles;
  int limit = FILL_RAISED_LIMIT;

  fill_prepare(0);
  void'($value$plusargs("resync_limit=%d", limit));
  while (limit + FILL_LIMIT_MARGIN > fill_jump_bound(tm_tiles)) tm_tiles += TILES_PER_BLOCK;
  void'($value$plusargs("tm_tiles=%d", tm_tiles));
  fill_outage_jump(tm_tiles, limit);
endtask

task automatic run_fill_test(string name, output bit known);
  known = 1;
  case (name)
    "fill_jump": test_fill_jump();
    "tier_fill_start": test_tier_fill_start();
    "tier_fill_jump": test_tier_fill_jump();
    "lead_jump": test_lead_jump();
    "resync_jump": test_resync_jump();
    default: known = 0;
  endcase
endtask

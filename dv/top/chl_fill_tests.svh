// Fills that cost live packets

localparam int FILL_START_LOW = 200;
localparam int FILL_START_HIGH = 255;
localparam int FILL_CUT_LOW = 12;
localparam int FILL_CUT_HIGH = 19;
localparam int FILL_LIVE_SPECTRA = 40;
localparam int FILL_AFTER_SPECTRA = 120;
// With 128 tile slots the descriptors lose the first packet more than 120 spectra after the resume, so the place runs
// go on for 600
localparam int FILL_PLACE_AFTER_SPECTRA = 600;
localparam int FILL_QUIET_CYCLES = 20_000;
localparam int FILL_JUMP_LOW = 976;
localparam int FILL_JUMP_HIGH = 1003;
localparam int FILL_TIER_JUMP_LOW = 600;
localparam int FILL_TIER_JUMP_HIGH = 974;
localparam int FILL_WINDOW_LAG = 7;
localparam int FILL_HISTORY_BLOCKS = 2;
localparam longint FILL_WATCHDOG_SPARE = 1_000_000;

// Longest jumps over an outage that cost no packet at any outage place with SPECTRUM_PERIOD 0, per TM_TILES with every
// tier off and for TM_TILES 64 with every tier on, as the Reorder window of the specification gives them, and the
// place of least margin: spectra sent before the outage and the block offset of its first missing spectrum
localparam int FILL_BOUND_RINGS = 4;
localparam int FILL_BOUND_TM_TILES[FILL_BOUND_RINGS] = '{32, 48, 64, 128};
localparam int FILL_LONGEST_JUMP_FULL[FILL_BOUND_RINGS] = '{177, 689, 1201, 1586};
localparam int FILL_LONGEST_JUMP_REDUCED[FILL_BOUND_RINGS] = '{286, 798, 1310, 1756};
localparam int FILL_WORST_LIVE_FULL[FILL_BOUND_RINGS] = '{1200, 1200, 1200, 1200};
localparam int FILL_WORST_OFFSET_FULL[FILL_BOUND_RINGS] = '{255, 255, 255, 255};
localparam int FILL_WORST_LIVE_REDUCED[FILL_BOUND_RINGS] = '{1200, 1200, 1200, 1200};
localparam int FILL_WORST_OFFSET_REDUCED[FILL_BOUND_RINGS] = '{255, 255, 255, 255};
localparam int FILL_TIER_BOUND_TM_TILES = 64;
localparam int FILL_LONGEST_TIER_JUMP_FULL = 1071;
localparam int FILL_LONGEST_TIER_JUMP_REDUCED = 1271;
localparam int FILL_WORST_TIER_LIVE_FULL = 2092;
localparam int FILL_WORST_TIER_OFFSET_FULL = 255;
localparam int FILL_WORST_TIER_LIVE_REDUCED = 2092;
localparam int FILL_WORST_TIER_OFFSET_REDUCED = 255;
localparam int FILL_LEAD_TILES = 32;
localparam int FILL_RAISED_TILES = 128;

// Places drawn at random for the runs at a stated figure
localparam int FILL_PLACE_LIVE_LOW = 300;
localparam int FILL_PLACE_LIVE_HIGH = 1200;

// Fewest tile slots for which a restart near a block end costs no packet, and the restart offsets tried near a block
// end
localparam int FILL_RESTART_TILES = 48;
localparam int FILL_RESTART_OFFSET_LOW = 224;

chl_rng fill_rng;
bit fill_counting;
bit [31:0] fill_overflows;

function automatic longint unsigned fill_block_end(longint unsigned index);
  return (index + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA * BLOCK_SPECTRA;
endfunction

// Longest jump of the specification for a ring and the place of its least margin, a jump of 0 for a ring that it
// does not give
function automatic void fill_longest_jump(int tm_tiles, bit tiers, output int jump, output int live, output int offset);
  bit full = NUM_CHANNELS == MAX_CHANNELS;
  jump   = 0;
  live   = FILL_PLACE_LIVE_LOW;
  offset = 0;
  if (tiers) begin
    if (tm_tiles != FILL_TIER_BOUND_TM_TILES) return;
    jump   = full ? FILL_LONGEST_TIER_JUMP_FULL : FILL_LONGEST_TIER_JUMP_REDUCED;
    live   = full ? FILL_WORST_TIER_LIVE_FULL : FILL_WORST_TIER_LIVE_REDUCED;
    offset = full ? FILL_WORST_TIER_OFFSET_FULL : FILL_WORST_TIER_OFFSET_REDUCED;
    return;
  end
  foreach (FILL_BOUND_TM_TILES[i])
  if (FILL_BOUND_TM_TILES[i] == tm_tiles) begin
    jump   = full ? FILL_LONGEST_JUMP_FULL[i] : FILL_LONGEST_JUMP_REDUCED[i];
    live   = full ? FILL_WORST_LIVE_FULL[i] : FILL_WORST_LIVE_REDUCED[i];
    offset = full ? FILL_WORST_OFFSET_FULL[i] : FILL_WORST_OFFSET_REDUCED[i];
  end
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
  fill_counting = $test$plusargs("count_overflow");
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
  if (!fill_counting) begin
    if (tiers) target_tier_start();
    else start_stream();
    return;
  end

  // Count overflows without the reference model, which admits every packet. The tiers stay enabled from their
  // configuration.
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
  fill_overflows = overflows;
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

// Stimulus of one outage or restart, optionally followed by a second outage
typedef struct {
  int tm_tiles;
  bit tiers;
  int limit;
  int live;
  int start_offset;
  int silence;
  int jump;
  bit restart;
  int restart_offset;
  int second_live;
  int second_jump;
  int second_silence;
  int after;
} fill_place_t;

function automatic fill_place_t fill_place_default();
  chl_settings reset_values = new();
  fill_place_t place;
  place.tm_tiles = reset_values.tm_tiles;
  place.tiers = 0;
  place.limit = reset_values.resync_limit;
  place.live = FILL_LIVE_SPECTRA + FILL_HISTORY_BLOCKS * BLOCK_SPECTRA;
  place.start_offset = 0;
  place.silence = FILL_QUIET_CYCLES;
  place.jump = 0;
  place.restart = 0;
  place.restart_offset = 0;
  place.second_live = 0;
  place.second_jump = 0;
  place.second_silence = FILL_QUIET_CYCLES;
  place.after = FILL_PLACE_AFTER_SPECTRA;
  return place;
endfunction

// Start offset in block 1 that puts the first missing spectrum at a block offset after live spectra
function automatic int fill_start_for(int live, int outage_offset);
  return ((outage_offset - live) % BLOCK_SPECTRA + BLOCK_SPECTRA) % BLOCK_SPECTRA;
endfunction

// Send live spectra from an offset of block 1, stay silent, then resume with a jump or a restart, and optionally stop
// and jump once more
//
// A jump is the resumed index minus the last one sent, and the last one sent is complete and released by the end of
// the silence, so a jump may equal RESYNC_LIMIT. A restart resumes at an offset of a block more than RESYNC_LIMIT
// ahead, and its fills are the rest of the block in progress and the new block's spectra before the restart packet.
task automatic fill_place_run(fill_place_t place);
  int fills = place.start_offset;
  int restarts = 0;
  longint unsigned first;
  longint unsigned last;
  longint unsigned resume;
  longint unsigned run_end;

  check(place.live > 0 && place.start_offset >= 0 && place.start_offset < BLOCK_SPECTRA, $sformatf(
        "live %0d and start offset %0d do not make a stream", place.live, place.start_offset));
  check(place.restart || place.jump > 0, "no jump and no restart");
  check(place.restart_offset >= 0 && place.restart_offset < BLOCK_SPECTRA, $sformatf(
        "restart offset %0d", place.restart_offset));
  check(place.jump <= place.limit && place.second_jump <= place.limit, $sformatf(
        "jumps of %0d and %0d spectra restart the stream with RESYNC_LIMIT %0d",
        place.jump,
        place.second_jump,
        place.limit
        ));
  check(place.second_jump == 0 || place.second_live > 0, "a second jump needs spectra before it");

  first = BLOCK_SPECTRA + place.start_offset;
  last  = first + place.live - 1;
  if (place.restart) begin
    resume = ((last + place.limit + BLOCK_SPECTRA) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA + place.restart_offset;
    fills += int'((BLOCK_SPECTRA - (last + 1) % BLOCK_SPECTRA) % BLOCK_SPECTRA) + place.restart_offset;
    restarts = 1;
  end else begin
    resume = last + place.jump;
    fills += place.jump - 1;
  end
  $display("tb: TM_TILES %0d, every tier %s, RESYNC_LIMIT %0d, %0d spectra from offset %0d, outage at offset %0d",
           place.tm_tiles, place.tiers ? "on" : "off", place.limit, place.live, place.start_offset,
           (last + 1) % BLOCK_SPECTRA);
  $display("tb: silence of %0d cycles, then %s %0d", place.silence,
           place.restart ? "a restart at offset" : "a jump of", place.restart ? place.restart_offset : place.jump);
  fill_configure(place.tm_tiles, place.limit, place.tiers);

  run_end = fill_block_end(resume + (place.second_jump > 0 ? place.second_live + place.second_jump : 0) + place.after);
  fill_watchdog(first, run_end + (longint'(place.silence) + place.second_silence) / source.period);
  fill_start(place.tiers);
  source.run(first, place.live);
  fill_hold(place.silence);
  $display("[%0d] tb: input silent for %0d cycles, resuming at %0d, %0d spectra past %0d", cycle, place.silence,
           resume, resume - last, last);

  // Second outage
  if (place.second_jump > 0) begin
    source.run(resume, place.second_live);
    last   = resume + place.second_live - 1;
    resume = last + place.second_jump;
    fills += place.second_jump - 1;
    fill_hold(place.second_silence);
    $display("[%0d] tb: input silent for %0d cycles, resuming at %0d, %0d spectra past %0d", cycle,
             place.second_silence, resume, place.second_jump, last);
  end

  // Leave without draining when only the overflows count
  source.run(resume, int'(run_end - resume));
  if (fill_counting) fill_hold(4 * source.period);
  else stop_stream();

  fill_finish(fills, restarts, place.tiers);
endtask

// Random place across a block after 300 to 1,200 spectra
function automatic void fill_random_place(ref fill_place_t place);
  int outage_offset = fill_rng.range(0, BLOCK_SPECTRA - 1);
  place.live = fill_rng.range(FILL_PLACE_LIVE_LOW, FILL_PLACE_LIVE_HIGH);
  place.start_offset = fill_start_for(place.live, outage_offset);
endfunction

// Jump at the longest jump of the ring, at the place of its least margin or at a random place, or beyond it by
// +beyond=N to see packets lost, or by +margin=N without that check
//
// +tm_tiles, +tiers, +jump, +resync_limit, +live and +start_offset set the run, RESYNC_LIMIT by default equal to the
// jump.
task automatic fill_bound_run(int tm_tiles, bit random_place);
  fill_place_t place = fill_place_default();
  int longest;
  int beyond = 0;
  int margin = 0;
  int outage_offset;
  bit given;

  place.tiers = $test$plusargs("tiers");
  fill_prepare(place.tiers);
  void'($value$plusargs("tm_tiles=%d", tm_tiles));
  void'($value$plusargs("beyond=%d", beyond));
  place.tm_tiles = tm_tiles;
  fill_longest_jump(tm_tiles, place.tiers, longest, place.live, outage_offset);
  place.start_offset = fill_start_for(place.live, outage_offset);
  if (random_place || $test$plusargs("random_place")) fill_random_place(place);
  void'($value$plusargs("margin=%d", margin));
  place.jump = longest + beyond + margin;
  given = $value$plusargs("jump=%d", place.jump);
  $display("tb: longest jump %0d for TM_TILES %0d with every tier %s", longest, tm_tiles, place.tiers ? "on" : "off");
  check(given || longest > 0, $sformatf(
        "no longest jump for TM_TILES %0d at %0d channels, give +jump", tm_tiles, NUM_CHANNELS));
  check(beyond == 0 || fill_counting, "a jump beyond the longest needs +count_overflow");
  if (!given && longest <= 0) return;
  place.limit = place.jump;
  void'($value$plusargs("resync_limit=%d", place.limit));
  void'($value$plusargs("live=%d", place.live));
  void'($value$plusargs("start_offset=%d", place.start_offset));
  fill_place_run(place);

  // Beyond the longest jump the bound must show
  if (beyond > 0) check(fill_overflows > 0, $sformatf("no packet lost %0d spectra beyond the longest jump", beyond));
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

// The smallest ring that sustains the full rate, with RESYNC_LIMIT and the jump at its longest jump, at the place of
// its least margin
task automatic test_lead_jump();
  fill_bound_run(FILL_LEAD_TILES, 0);
endtask

// RESYNC_LIMIT raised to the longest jump of a large ring, and a jump at it at the place of its least margin
task automatic test_resync_jump();
  fill_bound_run(FILL_RAISED_TILES, 0);
endtask

// The reset ring with RESYNC_LIMIT and the jump at its longest jump, at a random place
task automatic test_jump_place();
  chl_settings reset_values = new();
  fill_bound_run(reset_values.tm_tiles, 1);
endtask

// Longest jump of a ring given by +tm_tiles and +tiers, at the place of its least margin or at the place given by
// +live and +start_offset, for the runs over outage places (fill_places.py --stated)
task automatic test_jump_bound();
  chl_settings reset_values = new();
  fill_bound_run(reset_values.tm_tiles, 0);
endtask

// A restart near a block end with the fewest tile slots that the specification gives for restarts, at a random place
task automatic test_restart_ring();
  fill_place_t place = fill_place_default();

  fill_prepare(0);
  place.tm_tiles = FILL_RESTART_TILES;
  place.restart = 1;
  place.restart_offset = fill_rng.range(FILL_RESTART_OFFSET_LOW, BLOCK_SPECTRA - 1);
  fill_random_place(place);
  fill_place_run(place);
endtask

// Two jumps at the reset values, the second as soon after the first as the specification allows
task automatic test_jump_pair();
  fill_place_t place = fill_place_default();
  int longest;
  int live;
  int outage_offset;

  fill_prepare(0);
  fill_longest_jump(place.tm_tiles, 0, longest, live, outage_offset);
  if (longest > place.limit) longest = place.limit;
  fill_random_place(place);
  place.jump = fill_rng.range(longest / 2, longest);
  place.second_jump = longest;
  place.second_live = place.jump;
  fill_place_run(place);
endtask

// One outage or restart at a chosen place, optionally followed by a second outage, for the runs over outage places
// (fill_places.py)
//
// +live=N spectra are sent from block offset +start_offset=S of block 1. The source is then silent for
// +silence=C cycles and resumes +jump=J spectra past the last one sent, or, with +restart_offset=R, restarts at
// offset R of a block more than RESYNC_LIMIT ahead. With +second_jump=J2, +second_live=N2 spectra follow the
// resume, then a silence of +second_silence=C2 cycles and a resume J2 past the last one sent. +after=A spectra
// follow the last resume, up to a block end. +resync_limit sets RESYNC_LIMIT, by default the reset value for a
// restart and the larger jump otherwise. With +count_overflow the run counts overflows without the reference
// model and leaves without draining; without it every packet must be admitted and the model must agree.
task automatic test_fill_place();
  fill_place_t place = fill_place_default();

  place.tiers = $test$plusargs("tiers");
  fill_prepare(place.tiers);
  void'($value$plusargs("tm_tiles=%d", place.tm_tiles));
  void'($value$plusargs("live=%d", place.live));
  void'($value$plusargs("start_offset=%d", place.start_offset));
  void'($value$plusargs("silence=%d", place.silence));
  void'($value$plusargs("jump=%d", place.jump));
  place.restart = $value$plusargs("restart_offset=%d", place.restart_offset);
  void'($value$plusargs("second_live=%d", place.second_live));
  void'($value$plusargs("second_jump=%d", place.second_jump));
  void'($value$plusargs("second_silence=%d", place.second_silence));
  void'($value$plusargs("after=%d", place.after));
  if (!place.restart) place.limit = place.jump > place.second_jump ? place.jump : place.second_jump;
  void'($value$plusargs("resync_limit=%d", place.limit));
  fill_place_run(place);
endtask

task automatic run_fill_test(string name, output bit known);
  known = 1;
  case (name)
    "fill_jump": test_fill_jump();
    "tier_fill_start": test_tier_fill_start();
    "tier_fill_jump": test_tier_fill_jump();
    "lead_jump": test_lead_jump();
    "resync_jump": test_resync_jump();
    "jump_place": test_jump_place();
    "jump_bound": test_jump_bound();
    "restart_ring": test_restart_ring();
    "jump_pair": test_jump_pair();
    "fill_place": test_fill_place();
    default: known = 0;
  endcase
endtask

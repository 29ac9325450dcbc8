// Veto span after a storm veto

localparam int SPAN_PULSE_OFFSET = 16;
localparam int SPAN_PULSE_WIDTH = 8;
localparam real SPAN_PULSE_SNR = 25.0;
localparam int SPAN_OVERFLOW_WIDTH = 8;
localparam real SPAN_OVERFLOW_SNR = 20.0;
localparam int SPAN_OVERFLOW_DM_FRACTION = 4;
localparam int SPAN_OVERFLOW_OFFSET = 100;
localparam int SPAN_UNLIMITED_STORMS = 'hFFFF;

// Place a pulse early in the block after a stormy one, in a DM trial whose sweep reaches back into the stormy block
//
// Every boxcar that holds part of the pulse in its own trial then starts inside the stormy block.
function automatic longint unsigned span_pulse_index(longint unsigned storm_index);
  return storm_index + BLOCK_SPECTRA + SPAN_PULSE_OFFSET;
endfunction

function automatic int span_pulse_dm();
  return NUM_DMS * 3 / 4;
endfunction

// Set up a storm run as the storm tests do, with the stormy block two blocks after the first searched one
task automatic span_prepare(output longint unsigned storm_index, output longint unsigned quiet_first);
  prepare(254);
  settings.alpha_shift = STORM_SLOW_ALPHA;
  settings.clip_sq = STORM_OPEN_CLIP_SQ;
  apply_reset(8);
  storm_take_default_limit();
  configure();
  quiet_first = search_start;
  storm_index = quiet_first + STORM_QUIET_BLOCKS * BLOCK_SPECTRA;
  $display("tb: ALPHA_SHIFT %0d, CLIP_SQ 0x%02h, quiet blocks from %0d, storm at %0d", settings.alpha_shift,
           settings.clip_sq, quiet_first, storm_index);
endtask

// Place the check pulse three blocks after the last stormy block, where the storm tests place theirs
task automatic span_add_check_pulse(longint unsigned last_storm);
  add_pulse(last_storm + STORM_CHECK_BLOCKS * BLOCK_SPECTRA + STORM_CHECK_OFFSET, NUM_DMS / STORM_CHECK_DM_FRACTION,
            STORM_CHECK_WIDTH, STORM_CHECK_SNR, 1);
endtask

// Count the records with a peak in the given range
function automatic int span_records_in(longint unsigned first, longint unsigned last, int first_record);
  int count = 0;
  for (int r = first_record; r < records_seen.size(); r++) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.peak_index >= first && seen.peak_index < last) count++;
  end
  return count;
endfunction

// Require exactly one candidate for pulse p, by the matching rule of the stream tests
task automatic span_expect_found(int p);
  cand_record_t record;
  bit found;

  corner_expect_one(p, record, found);
  if (found)
    $display("[%0d] tb: pulse at %0d, DM trial %0d: candidate at %0d, DM trial %0d, width %0d, S/N %0.2f", cycle,
             expected_index[p], expected_dm[p], record.peak_index, record.dm, record.width, real'(record.snr) / 256.0);
endtask

// Require no record in the quiet blocks before the storm
task automatic span_check_quiet(longint unsigned quiet_first, longint unsigned storm_index);
  int quiet = span_records_in(quiet_first, storm_index, 0);
  check(quiet == 0, $sformatf("%0d records in the quiet blocks before the storm", quiet));
endtask

// Check that a storm of two consecutive blocks vetoes both and no block after them
//
// The first block carries the noise step of storm_sigma and the second the impulse train of storm_impulse. The
// second is an absorbing block of the first. Its impulses raise hits outside the span in the low DM trials, so it is
// vetoed as well, and its veto moves the span to its own end. The impulses come second because a block of them
// leaves the statistics of most trials without a valid bit, so a stormy block after them would raise no hit.
task automatic test_span_double();
  longint unsigned storm_index;
  longint unsigned quiet_first;
  longint unsigned last_storm;

  span_prepare(storm_index, quiet_first);
  last_storm = storm_index + BLOCK_SPECTRA;
  span_add_check_pulse(last_storm);
  storm_set_watchdog(last_storm + (STORM_AFTER_BLOCKS + 1) * BLOCK_SPECTRA);

  storm_run_to(storm_index);
  foreach (source.sigma[c]) source.sigma[c] = STORM_NOISE_FACTOR * source.sigma[c];
  $display("[%0d] tb: noise raised by %0.1f for the block at %0d", cycle, STORM_NOISE_FACTOR, storm_index);
  source.run(storm_index, BLOCK_SPECTRA);
  foreach (source.sigma[c]) source.sigma[c] = source.sigma[c] / STORM_NOISE_FACTOR;
  storm_add_impulses(last_storm);
  source.run(last_storm, BLOCK_SPECTRA);
  storm_remove_impulses();
  storm_run_after(last_storm);

  check_delivery(0);
  check_detections();
  span_check_quiet(quiet_first, storm_index);
  storm_expect_vetoes(0, '{storm_index, last_storm});
  span_expect_found(0);
  storm_check_false(0);
  storm_check_span('{0}, '{0});
  storm_expect_outputs(-1, 2);
  detach_model(1);
endtask

// Check that a pulse whose boxcars hold spectra of a stormy block is absorbed in the block after it
//
// The storm is the noise step of storm_sigma. An impulse train leaves the statistics of the block after it without
// a valid bit in most trials at the reduced size, so that block raises no hit to absorb. The pulse is bright enough
// to raise hits against the statistics of the noisy block. Each of them is a span hit, so the absorbing blocks give
// no record and no veto, and SPAN counts them with the other span hits.
task automatic test_span_pulse();
  longint unsigned storm_index;
  longint unsigned quiet_first;
  longint unsigned pulse_index;
  bit vetoed[longint unsigned];
  int dm = span_pulse_dm();
  int tolerance;
  int pulse_hits = 0;
  int pulse_span_hits = 0;
  real best_snr = 0.0;
  int absorbing_records;

  span_prepare(storm_index, quiet_first);
  span_add_check_pulse(storm_index);
  pulse_index = span_pulse_index(storm_index);
  add_pulse(pulse_index, dm, SPAN_PULSE_WIDTH, SPAN_PULSE_SNR, 0);
  storm_set_watchdog(storm_index + (STORM_AFTER_BLOCKS + 1) * BLOCK_SPECTRA);

  storm_run_to(storm_index);
  foreach (source.sigma[c]) source.sigma[c] = STORM_NOISE_FACTOR * source.sigma[c];
  $display("[%0d] tb: noise raised by %0.1f for the block at %0d", cycle, STORM_NOISE_FACTOR, storm_index);
  source.run(storm_index, BLOCK_SPECTRA);
  foreach (source.sigma[c]) source.sigma[c] = source.sigma[c] / STORM_NOISE_FACTOR;
  storm_run_after(storm_index);

  check_delivery(0);
  check_detections();
  span_check_quiet(quiet_first, storm_index);
  storm_expect_vetoes(0, '{storm_index});

  // Find the pulse's hits around its own trial and check each is a span hit
  storm_vetoed_blocks(0, records_seen.size(), vetoed);
  tolerance = corner_dm_tolerance(SPAN_PULSE_WIDTH);
  foreach (corner_hits[h]) begin
    longint hit_time = longint'(corner_hits[h].block_index) + corner_hits[h].time_offset;
    if (corner_hits[h].kind != HIT_HIT || corner_dm_distance(int'(corner_hits[h].dm), dm) > tolerance) continue;
    if (hit_time < longint'(pulse_index) || hit_time > longint'(pulse_index) + 2 * SPAN_PULSE_WIDTH) continue;
    pulse_hits++;
    if (storm_span_hit(corner_hits[h], vetoed)) pulse_span_hits++;
    if (real'(corner_hits[h].snr) / 256.0 > best_snr) best_snr = real'(corner_hits[h].snr) / 256.0;
  end
  $display("[%0d] tb: %0d hits near the pulse at %0d, %0d of them span hits, best S/N %0.2f", cycle, pulse_hits,
           pulse_index, pulse_span_hits, best_snr);
  check(pulse_hits > 0, $sformatf("the pulse at %0d raised no hit", pulse_index));
  check(pulse_span_hits == pulse_hits, $sformatf(
        "%0d of the %0d hits near the pulse at %0d are not span hits", pulse_hits - pulse_span_hits, pulse_hits,
        pulse_index));

  // Require the absorbing blocks to give no record at all
  absorbing_records = span_records_in(storm_index + BLOCK_SPECTRA,
                                      storm_index + (STORM_ABSORBING_BLOCKS + 1) * BLOCK_SPECTRA, 0);
  check(absorbing_records == 0, $sformatf("%0d records with a peak in the absorbing blocks", absorbing_records));

  span_expect_found(0);
  storm_check_false(0);
  storm_check_span('{0}, '{0});
  storm_expect_outputs(-1, 1);
  detach_model(1);
endtask

// Check that an overflow veto alone sets no span
//
// With DELTA_DM and DELTA_T at 0 each DM trial of a pulse closes a cluster of its own, so a pulse that raises hits in
// more than 32 trials overflows the candidate queue. The storm limit is lifted, so the veto has the overflow cause
// alone. A pulse in the next block, placed where a span would absorb it, must be clustered and found. The first pulse
// lies in the low trials, so that its sweep leaves the statistics of the second pulse's trials alone.
task automatic test_span_overflow();
  longint unsigned overflow_index;
  longint unsigned pulse_index;
  int vetoes = 0;
  cand_record_t record;

  prepare(254);
  settings.delta_dm = 0;
  settings.delta_t = 0;
  settings.storm_limit = SPAN_UNLIMITED_STORMS;
  apply_reset(8);
  configure();

  overflow_index = search_start;
  pulse_index = span_pulse_index(overflow_index);
  add_pulse(overflow_index + SPAN_OVERFLOW_OFFSET, NUM_DMS / SPAN_OVERFLOW_DM_FRACTION, SPAN_OVERFLOW_WIDTH,
            SPAN_OVERFLOW_SNR, 0);
  add_pulse(pulse_index, span_pulse_dm(), STORM_CHECK_WIDTH, STORM_CHECK_SNR, 1);
  storm_set_watchdog(overflow_index + (STORM_AFTER_BLOCKS + 1) * BLOCK_SPECTRA);

  start_stream();
  source.run(0, int'(overflow_index) + (STORM_AFTER_BLOCKS + 1) * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  check_detections();

  // Require one veto, for the overflowing block, with the overflow flag alone
  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    if (!record.flags[CAND_FLAG_VETO]) continue;
    vetoes++;
    $display("[%0d] tb: veto record %0d for block %0d, flags 0x%02h", cycle, record.sequence_number,
             record.peak_index, record.flags);
    check(record.peak_index == overflow_index && record.flags[CAND_FLAG_OVERFLOW] && !record.flags[CAND_FLAG_STORM],
          $sformatf("veto of block %0d with flags 0x%02h, expected block %0d with the overflow flag alone",
                    record.peak_index, record.flags, overflow_index));
  end
  check(vetoes == 1, $sformatf("%0d veto records, expected one", vetoes));
  expect_counter(EV_VETO, 1);
  storm_check_span('{0}, '{0});
  expect_counter(EV_SPAN, 0);
  detach_model(1);
endtask

// Stop the stream after a stormy block, then start a stream that reaches the block after it again
//
// The new stream starts far enough back for its statistics to be valid at the block after the stormy one. A span kept
// from the stream before would absorb the pulse placed there.
task automatic span_storm_then_stop(output longint unsigned storm_index, output longint unsigned restart_first);
  longint unsigned quiet_first;

  span_prepare(storm_index, quiet_first);
  restart_first = storm_index + BLOCK_SPECTRA - search_start;
  storm_set_watchdog(storm_index + BLOCK_SPECTRA + (storm_index + STORM_CHECK_BLOCKS * BLOCK_SPECTRA - restart_first));

  storm_run_to(storm_index);
  storm_add_impulses(storm_index);
  source.run(storm_index, BLOCK_SPECTRA);
  storm_remove_impulses();
  stop_stream();

  span_check_quiet(quiet_first, storm_index);
  storm_expect_vetoes(0, '{storm_index});
  storm_check_span('{0}, '{0});
endtask

// Run the new stream with the pulse in the span region of the old storm, and check it is found
task automatic span_run_again(longint unsigned storm_index, longint unsigned restart_first, int hit_marks[$],
                              int record_marks[$]);
  int vetoes;

  add_pulse(span_pulse_index(storm_index), span_pulse_dm(), STORM_CHECK_WIDTH, STORM_CHECK_SNR, 1);
  $display("[%0d] tb: new stream from spectrum %0d", cycle, restart_first);
  source.run(restart_first, int'(storm_index + STORM_CHECK_BLOCKS * BLOCK_SPECTRA - restart_first));
  stop_stream();

  compare_ingest_counters();
  check_detections();
  span_expect_found(0);
  vetoes = 0;
  for (int r = record_marks[record_marks.size()-1]; r < records_seen.size(); r++) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.flags[CAND_FLAG_VETO]) vetoes++;
  end
  check(vetoes == 0, $sformatf("%0d veto records in the new stream", vetoes));
  storm_check_span(hit_marks, record_marks);
endtask

// Check that a stream start after a storm veto clears the span
task automatic test_span_restart();
  longint unsigned storm_index;
  longint unsigned restart_first;
  int hit_marks[$];
  int record_marks[$];

  span_storm_then_stop(storm_index, restart_first);
  hit_marks = '{0, corner_hits.size()};
  record_marks = '{0, records_seen.size()};
  host.set_enable(1);
  span_run_again(storm_index, restart_first, hit_marks, record_marks);
  detach_model(1);
endtask

// Check that a reset after a storm veto clears the span
task automatic test_span_reset();
  longint unsigned storm_index;
  longint unsigned restart_first;
  int hit_marks[$];
  int record_marks[$];

  span_storm_then_stop(storm_index, restart_first);
  host.stop = 1;
  while (host.busy) @(posedge clk);
  detach_model(1);
  apply_reset(8);
  @(posedge clk);
  while (!rst_n) @(posedge clk);
  $display("[%0d] tb: reset after the storm veto", cycle);
  expect_counter(EV_SPAN, 0);
  expect_counter(EV_VETO, 0);

  hit_marks = '{corner_hits.size()};
  record_marks = '{records_seen.size()};
  configure();
  start_stream();
  span_run_again(storm_index, restart_first, hit_marks, record_marks);
  detach_model(1);
endtask

// Run a veto span test by name, or report that the name is not one
task automatic run_span_test(string name, output bit known);
  string names[$] = '{"span_double", "span_pulse", "span_overflow", "span_restart", "span_reset"};

  known = 1'b0;
  foreach (names[i]) if (names[i] == name) known = 1'b1;
  if (!known) return;

  corner_hits.delete();
  corner_triggers.delete();
  corner_record_cycles.delete();
  fork
    corner_watch_outputs();
  join_none

  case (name)
    "span_double": test_span_double();
    "span_pulse": test_span_pulse();
    "span_overflow": test_span_overflow();
    "span_restart": test_span_restart();
    default: test_span_reset();
  endcase
endtask

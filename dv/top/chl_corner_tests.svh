// Corner cases of the stream

localparam int CORNER_WRAP_PERIOD = 140;
localparam int CORNER_WRAP_BLOCKS = S1_MIN_RING_BLOCKS + 2;
localparam int CORNER_OUTAGE_SPECTRA = 1200;
localparam int CORNER_LATENCY_LIMIT = 1280;
localparam int CORNER_STEP_RECORDS = 4;
localparam real CORNER_NOISE_STEP = 3.0;
localparam int CORNER_SLOW_ALPHA = 12;
localparam int CORNER_AHEAD_OFFSET = 16;

typedef struct {
  longint unsigned cycle;
  longint unsigned next_spectrum;
  logic [63:0] peak_index;
  logic [63:0] fields;
} corner_trigger_t;

hit_t corner_hits[$];
corner_trigger_t corner_triggers[$];
longint unsigned corner_record_cycles[$];
longint unsigned corner_outage_first;
longint unsigned corner_outage_begin;
longint unsigned corner_outage_end;

// Keep hits, triggers and record arrival times
task automatic corner_watch_outputs();
  logic [63:0] first_beat = '0;

  forever begin
    @(posedge clk);
    if (rst_n && u_dut.hit.valid && u_dut.hit.ready && u_dut.hit.hit.kind == HIT_HIT)
      corner_hits.push_back(u_dut.hit.hit);
    if (rst_n && trigger_bus.tvalid && trigger_bus.tready) begin
      if (!trigger_bus.tlast) first_beat = trigger_bus.tdata;
      else begin
        corner_trigger_t entry;
        entry.cycle = cycle;
        entry.next_spectrum = source.next_index;
        entry.peak_index = first_beat;
        entry.fields = trigger_bus.tdata;
        corner_triggers.push_back(entry);
      end
    end
    while (corner_record_cycles.size() < records_seen.size()) corner_record_cycles.push_back(cycle);

    // Time the input outage by the source's progress and the next valid beat
    if (corner_outage_first != 0 && corner_outage_begin == 0 && source.next_index >= corner_outage_first)
      corner_outage_begin = cycle;
    if (corner_outage_begin != 0 && corner_outage_end == 0 && cycle > corner_outage_begin + 4 && source_bus.tvalid)
      corner_outage_end = cycle;
  end
endtask

// Add a pulse whose S/N is set against a given noise level
task automatic corner_add_pulse(longint unsigned index, int dm, int width, real snr, real noise);
  real amplitude = snr * noise / $sqrt(real'(NUM_CHANNELS * width));

  source.add_pulse(index, dm, width, amplitude);
  $display("tb: pulse at %0d, DM trial %0d, width %0d, S/N %0.1f against sigma %0.1f, %0.2f per sample", index, dm,
           width, snr, noise, amplitude);
  expected_index.push_back(index);
  expected_dm.push_back(dm);
  expected_width.push_back(width);
endtask

function automatic int corner_dm_tolerance(int width);
  return 2 + width * (NUM_DMS - 1) / (2 * tables.max_delay(NUM_DMS - 1));
endfunction

function automatic int corner_dm_distance(int a, int b);
  return a > b ? a - b : b - a;
endfunction

// Count the candidates that match pulse p and those within the clustering distances of it
function automatic void corner_match_pulse(int p, output int matched, output int nearby, output cand_record_t record);
  int tolerance = corner_dm_tolerance(expected_width[p]);
  longint low = longint'(expected_index[p]) - expected_width[p];
  longint high = longint'(expected_index[p]) + 2 * expected_width[p];

  matched = 0;
  nearby  = 0;
  record  = '0;
  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    longint peak = longint'(seen.peak_index);
    int offset = corner_dm_distance(int'(seen.dm), expected_dm[p]);

    if (seen.flags[CAND_FLAG_VETO]) continue;
    if (offset <= tolerance && peak >= low && peak <= high) begin
      matched++;
      record = seen;
    end
    if (offset <= tolerance + settings.delta_dm && peak >= low - settings.delta_t && peak <= high + settings.delta_t)
      nearby++;
  end
endfunction

// Require exactly one candidate for pulse p and return it
task automatic corner_expect_one(int p, output cand_record_t record, output bit found);
  int matched;
  int nearby;

  corner_match_pulse(p, matched, nearby, record);
  found = matched == 1;
  check(matched == 1 && nearby == 1, $sformatf(
        "pulse at %0d, DM trial %0d, width %0d: %0d matching and %0d nearby candidates, expected one",
        expected_index[p],
        expected_dm[p],
        expected_width[p],
        matched,
        nearby
        ));
endtask

task automatic corner_expect_only_record();
  int vetoes = 0;

  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.flags[CAND_FLAG_VETO]) vetoes++;
  end
  check(records_seen.size() == 1, $sformatf(
        "the run gave %0d records (%0d vetoes), expected the pulse's candidate only", records_seen.size(), vetoes));
endtask

// Find the trigger record that carries a host record
function automatic int corner_trigger_of(cand_record_t record);
  foreach (corner_triggers[i]) begin
    if (corner_triggers[i].peak_index == record.peak_index &&
        corner_triggers[i].fields[63:48] == record.sequence_number[15:0])
      return i;
  end
  return -1;
endfunction

function automatic int corner_record_position(cand_record_t record);
  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.sequence_number == record.sequence_number) return r;
  end
  return -1;
endfunction

task automatic test_topdm();
  int top_reached = 0;

  prepare(254);
  apply_reset(8);
  configure();

  // Place two pulses per block in the top 16 trials, clear of the block ends
  add_pulse(search_start + 60, NUM_DMS - 1, 4, 12.0, 1);
  add_pulse(search_start + 170, NUM_DMS - 10, 16, 12.0, 1);
  add_pulse(search_start + 256 + 50, NUM_DMS - 16, 2, 12.0, 1);
  add_pulse(search_start + 256 + 130, NUM_DMS - 4, 32, 12.0, 1);
  add_pulse(search_start + 512 + 80, NUM_DMS - 7, 8, 12.0, 1);
  add_pulse(search_start + 512 + 190, NUM_DMS - 2, 1, 12.0, 1);

  start_stream();
  run_lead_in_fast(0, int'(search_start) + 3 * BLOCK_SPECTRA, search_start);
  stop_stream();

  check_delivery(0);
  check_detections();

  // Check one candidate per pulse and that a cluster reached the top trial
  foreach (expected_index[p]) begin
    cand_record_t record;
    bit found;
    corner_expect_one(p, record, found);
    if (found && record.dm_high == NUM_DMS - 1) top_reached++;
  end
  $display("[%0d] tb: %0d of %0d candidates have clusters that reach DM trial %0d", cycle, top_reached,
           expected_index.size(), NUM_DMS - 1);
  check(top_reached > 0, "no candidate cluster reached the top DM trial");
  detach_model(1);
endtask

// Check a pulse that straddles a block boundary against the hits of the block before
task automatic corner_check_straddle(int p);
  cand_record_t record;
  bit found;
  int first_best = 0;
  int first_hits = 0;
  int cluster_best = 0;
  longint earliest;
  longint latest;
  longint unsigned boundary = expected_index[p] + expected_width[p] / 2;

  corner_expect_one(p, record, found);
  if (!found) return;

  // Take the best partial hit of the first block and the best hit of the whole cluster range
  earliest = longint'(record.peak_index) + longint'($signed(record.time_low));
  latest   = longint'(record.peak_index) + longint'($signed(record.time_high));
  foreach (corner_hits[h]) begin
    longint hit_time = longint'(corner_hits[h].block_index) + corner_hits[h].time_offset;
    bit in_range = corner_hits[h].dm >= record.dm_low && corner_hits[h].dm <= record.dm_high &&
        hit_time >= earliest && hit_time <= latest;
    if (in_range && int'(corner_hits[h].snr) > cluster_best) cluster_best = corner_hits[h].snr;
    if (in_range && corner_hits[h].block_index + BLOCK_SPECTRA == boundary) begin
      first_hits++;
      if (int'(corner_hits[h].snr) > first_best) first_best = corner_hits[h].snr;
    end
  end
  $display(
      "[%0d] tb: boundary %0d: %0d partial hits up to S/N %0.2f, candidate peak %0d width %0d S/N %0.2f flags 0x%02h",
      cycle, boundary, first_hits, real'(first_best) / 256.0, record.peak_index, record.width,
      real'(record.snr) / 256.0, record.flags);

  check(first_hits > 0, $sformatf("boundary %0d: no hit of the pulse in the block before it", boundary));
  check(record.peak_index >= boundary, $sformatf(
        "boundary %0d: candidate peak %0d lies in the first block", boundary, record.peak_index));
  check(int'(record.width) == expected_width[p], $sformatf(
        "boundary %0d: candidate width %0d, pulse width %0d", boundary, record.width, expected_width[p]));
  check(int'(record.snr) > first_best, $sformatf(
        "boundary %0d: candidate S/N %0.2f not above the partial %0.2f",
        boundary,
        real'(record.snr) / 256.0,
        real'(first_best) / 256.0
        ));
  check(int'(record.snr) == cluster_best, $sformatf(
        "boundary %0d: candidate S/N %0.2f, best hit of its cluster %0.2f",
        boundary,
        real'(record.snr) / 256.0,
        real'(cluster_best) / 256.0
        ));
  check(record.flags[CAND_FLAG_CARRIED], $sformatf("boundary %0d: candidate not marked as carried", boundary));
endtask

task automatic test_straddle();
  int widths[3] = '{16, 8, 4};
  int dms[3] = '{40, 90, 20};

  prepare(254);
  apply_reset(8);
  configure();

  // Put half of each pulse on either side of a block boundary
  //
  // Widths stay at 16 or below, because the normalizer's running mean takes up part of a longer pulse, so that its
  // first half at a lower DM trial can outscore the whole pulse.
  for (int b = 0; b < 3; b++)
    add_pulse(search_start + (b + 1) * BLOCK_SPECTRA - widths[b] / 2, dms[b], widths[b], 16.0, 1);

  start_stream();
  run_lead_in_fast(0, int'(search_start) + 4 * BLOCK_SPECTRA, search_start);
  stop_stream();

  check_delivery(0);
  check_detections();
  foreach (expected_index[p]) corner_check_straddle(p);
  detach_model(1);
endtask

task automatic test_wrap();
  longint unsigned wrap_boundary = longint'(S1_MIN_RING_BLOCKS) * BLOCK_SPECTRA;
  bit [31:0] blocks;

  prepare(254);
  settings.s1_blocks = S1_MIN_RING_BLOCKS;
  settings.place_rings(NUM_CHANNELS, NUM_COARSE);

  // Run faster than real time, which the normalizer still keeps up with at this size
  if (!$test$plusargs("period=")) source.period = CORNER_WRAP_PERIOD;
  apply_reset(8);
  configure();
  $display("tb: stage-1 ring of %0d blocks, %0d blocks at %0d cycles per spectrum", settings.s1_blocks,
           CORNER_WRAP_BLOCKS, source.period);

  // Straddle the block boundary where slot 0 of every stage-1 stream is written again
  add_pulse(search_start + 3 * BLOCK_SPECTRA + 120, 30, 8, 12.0, 1);
  add_pulse(wrap_boundary - 8, 64, 16, 16.0, 1);

  start_stream();
  source.run(0, CORNER_WRAP_BLOCKS * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  check_detections();
  host.read_counter(EV_BLOCKS, blocks);
  $display("[%0d] tb: %0d blocks searched", cycle, blocks);
  check(blocks == CORNER_WRAP_BLOCKS, $sformatf("%0d blocks searched, expected %0d", blocks, CORNER_WRAP_BLOCKS));
  corner_check_straddle(1);
  begin
    cand_record_t record;
    bit found;
    corner_expect_one(0, record, found);
  end
  detach_model(1);
endtask

// Send one 64-sample pulse at S/N 100 in the middle DM trial, at the slow time constant when asked
task automatic corner_run_bright(bit slow_alpha, output longint unsigned index, output longint unsigned pulse_end);
  prepare(254);
  if (slow_alpha) settings.alpha_shift = CORNER_SLOW_ALPHA;

  // Raise the storm limit, because this pulse raises hits over most of the DM-time plane of two blocks
  settings.storm_limit = 16'hFFFF;
  apply_reset(8);
  configure();

  index = search_start + BLOCK_SPECTRA + 96;
  pulse_end = index + MAX_WIDTH - 1;
  add_pulse(index, NUM_DMS / 2, MAX_WIDTH, 100.0, 1);
  $display("tb: ALPHA_SHIFT %0d, pulse in the block at %0d", settings.alpha_shift, index & ~64'(BLOCK_SPECTRA - 1));

  // Keep the source running past the latency limit so that the trigger is timed in spectra
  start_stream();
  run_lead_in_fast(0, int'(((pulse_end + CORNER_LATENCY_LIMIT) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA), search_start);
  stop_stream();
endtask

// Require one record in the run, for the pulse, with its trigger within the latency limit
task automatic corner_check_single(longint unsigned pulse_end);
  cand_record_t record;
  bit found;
  int trigger;
  longint latency;

  check_delivery(0);
  check_detections();
  corner_expect_one(0, record, found);
  corner_expect_only_record();
  if (found) begin
    $display("[%0d] tb: candidate peak %0d, DM trial %0d (%0d to %0d), width %0d, S/N %0.2f, %0d hits, flags 0x%02h",
             cycle, record.peak_index, record.dm, record.dm_low, record.dm_high, record.width,
             real'(record.snr) / 256.0, record.hits, record.flags);
    trigger = corner_trigger_of(record);
    check(trigger >= 0, "no trigger record for the candidate");
    if (trigger >= 0) begin
      latency = longint'(corner_triggers[trigger].next_spectrum) - 1 - longint'(pulse_end);
      $display("[%0d] tb: trigger at cycle %0d, latency %0d spectra after the pulse's lowest-frequency end", cycle,
               corner_triggers[trigger].cycle, latency);
      check(latency >= 0 && latency <= CORNER_LATENCY_LIMIT, $sformatf(
            "trigger latency %0d spectra, limit %0d", latency, CORNER_LATENCY_LIMIT));
      check(corner_triggers[trigger].next_spectrum < source.next_index,
            "trigger arrived after the source stopped, so its latency is not measured");
    end
  end
endtask

task automatic corner_check_bright(bit slow_alpha);
  longint unsigned index;
  longint unsigned pulse_end;

  corner_run_bright(slow_alpha, index, pulse_end);
  corner_check_single(pulse_end);
  detach_model(1);
endtask

task automatic test_bright();
  corner_check_bright(0);
endtask

// Check the bright pulse at ALPHA_SHIFT 12, where the running mean gives the pulse back over 16 blocks
task automatic test_bright_alpha12();
  corner_check_bright(1);
endtask

task automatic test_noise_step();
  longint unsigned step_index;
  longint unsigned run_end;
  int before_step = 0;
  int in_step = 0;
  int after_step = 0;
  cand_record_t record;
  bit found;

  prepare(254);
  apply_reset(8);
  configure();

  step_index = search_start + BLOCK_SPECTRA;
  run_end = step_index + 3 * BLOCK_SPECTRA;
  corner_add_pulse(step_index + 2 * BLOCK_SPECTRA + 100, 70, 8, 12.0, CORNER_NOISE_STEP * source.sigma[0]);

  // Step the noise of every channel at a block start
  start_stream();
  run_lead_in_fast(0, int'(step_index), search_start);
  foreach (source.sigma[c]) source.sigma[c] = CORNER_NOISE_STEP * source.sigma[c];
  $display("[%0d] tb: noise stepped up by %0.1f at spectrum %0d", cycle, CORNER_NOISE_STEP, step_index);
  source.run(step_index, int'(run_end - step_index));
  stop_stream();

  check_delivery(0);
  check_detections();

  // Sort the records by the block of their peak
  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.peak_index < step_index) before_step++;
    else if (seen.peak_index < step_index + BLOCK_SPECTRA) in_step++;
    else after_step++;
  end
  $display("[%0d] tb: %0d records before the step, %0d in its block, %0d after", cycle, before_step, in_step,
           after_step);
  check(before_step == 0, $sformatf("%0d records before the noise step", before_step));
  check(in_step <= CORNER_STEP_RECORDS, $sformatf(
        "%0d records in the block of the noise step, at most %0d allowed", in_step, CORNER_STEP_RECORDS));
  corner_expect_one(0, record, found);
  check(after_step == 1, $sformatf(
        "%0d records after the block of the noise step, expected the pulse's only", after_step));
  detach_model(1);
endtask

task automatic test_outage();
  longint unsigned index;
  longint unsigned run_end;
  cand_record_t record;
  bit found;
  int trigger;
  int position;

  prepare(254);
  settings.spectrum_period = source_period + source_period / 16;
  apply_reset(8);
  configure();

  // Stop the input right after the pulse's last spectrum and resume at the live index
  index = search_start + 100;
  add_pulse(index, 60, 8, 12.0, 1);
  corner_outage_first = index + 8;
  source.add_gap(corner_outage_first, CORNER_OUTAGE_SPECTRA);
  run_end = ((corner_outage_first + CORNER_OUTAGE_SPECTRA) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;
  $display("tb: input outage of %0d spectra from %0d, pacing every %0d cycles, source every %0d",
           CORNER_OUTAGE_SPECTRA, corner_outage_first, settings.spectrum_period, source.period);

  start_stream();
  source.run(0, int'(run_end));
  stop_stream();

  $display("[%0d] tb: outage from cycle %0d to %0d", cycle, corner_outage_begin, corner_outage_end);
  check(corner_outage_begin != 0 && corner_outage_end > corner_outage_begin, "the input outage was not seen");
  check_delivery(CORNER_OUTAGE_SPECTRA);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_DUPLICATE, 0);
  check_detections();
  corner_expect_one(0, record, found);

  // Check that the record and its trigger left while no packet arrived
  if (found) begin
    position = corner_record_position(record);
    trigger  = corner_trigger_of(record);
    check(trigger >= 0, "no trigger record for the candidate");
    if (position >= 0 && trigger >= 0) begin
      $display("[%0d] tb: record read at cycle %0d, trigger at cycle %0d", cycle, corner_record_cycles[position],
               corner_triggers[trigger].cycle);
      check(corner_record_cycles[position] > corner_outage_begin && corner_record_cycles[position] < corner_outage_end,
            $sformatf("record read at cycle %0d, outside the outage", corner_record_cycles[position]));
      check(corner_triggers[trigger].cycle > corner_outage_begin && corner_triggers[trigger].cycle < corner_outage_end,
            $sformatf("trigger at cycle %0d, outside the outage", corner_triggers[trigger].cycle));
    end
  end
  detach_model(1);
endtask

// Send an S/N 100 pulse in a high DM trial just after a block start, so that its sweep ahead of it in
// the lower trials lies in the block before
//
// The slow ALPHA_SHIFT keeps the normalizer's dip out of the next blocks, as in bright_alpha12, and the
// storm limit is raised as in bright.
task automatic test_sweep_ahead();
  int dm = NUM_DMS - FINE_PER_COARSE / 2;
  longint unsigned block_index;
  longint unsigned index;
  longint unsigned pulse_end;
  int ahead = 0;
  int lowest = dm;

  prepare(254);
  settings.alpha_shift = CORNER_SLOW_ALPHA;
  settings.storm_limit = 16'hFFFF;
  apply_reset(8);
  configure();

  block_index = search_start + BLOCK_SPECTRA;
  index = block_index + CORNER_AHEAD_OFFSET;
  pulse_end = index + MAX_WIDTH - 1;
  add_pulse(index, dm, MAX_WIDTH, 100.0, 1);
  $display("tb: sweep of DM trial %0d is %0d samples, pulse %0d samples into its block", dm, tables.max_delay(dm),
           CORNER_AHEAD_OFFSET);

  start_stream();
  run_lead_in_fast(0, int'(((pulse_end + CORNER_LATENCY_LIMIT) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA), search_start);
  stop_stream();

  // Check the sweep ahead raised hits in lower trials of the block before
  foreach (corner_hits[h]) begin
    if (corner_hits[h].block_index + BLOCK_SPECTRA == block_index && int'(corner_hits[h].dm) < dm) begin
      ahead++;
      if (int'(corner_hits[h].dm) < lowest) lowest = int'(corner_hits[h].dm);
    end
  end
  $display("[%0d] tb: %0d hits in the block before the pulse, DM trials %0d to %0d", cycle, ahead, lowest, dm - 1);
  check(ahead > 0, "the sweep ahead of the pulse raised no hit in the block before");

  corner_check_single(pulse_end);
  detach_model(1);
endtask

// Run a corner case by name, or report that the name is not one
task automatic run_corner_test(string name, output bit known);
  string names[$] = '{"topdm", "straddle", "wrap", "bright", "bright_alpha12", "noise_step", "outage",
                        "sweep_ahead"};

  known = 1'b0;
  foreach (names[i]) if (names[i] == name) known = 1'b1;
  if (!known) return;

  corner_hits.delete();
  corner_triggers.delete();
  corner_record_cycles.delete();
  corner_outage_first = 0;
  corner_outage_begin = 0;
  corner_outage_end   = 0;
  fork
    corner_watch_outputs();
  join_none

  case (name)
    "topdm": test_topdm();
    "straddle": test_straddle();
    "wrap": test_wrap();
    "bright": test_bright();
    "bright_alpha12": test_bright_alpha12();
    "noise_step": test_noise_step();
    "sweep_ahead": test_sweep_ahead();
    default: test_outage();
  endcase
endtask

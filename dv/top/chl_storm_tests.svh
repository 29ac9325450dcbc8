// Bright pulses and storm vetoes

localparam int STORM_DEFAULT_LIMIT = 16;
localparam int STORM_BRIGHT_OFFSET = 96;
localparam real STORM_BRIGHT_SNR = 100.0;
localparam int STORM_IMPULSES = 200;
localparam real STORM_IMPULSE_LEVEL = 3.0;
localparam real STORM_NOISE_FACTOR = 3.0;
localparam real STORM_SIGMA_RATIO = 2.0;
localparam int STORM_GROUPS = 4;
localparam int STORM_SLOW_ALPHA = 12;
localparam int STORM_OPEN_CLIP_SQ = 'hFF;
localparam int STORM_QUIET_BLOCKS = 2;
localparam int STORM_AFTER_BLOCKS = 4;
localparam int STORM_CHECK_BLOCKS = 3;
localparam int STORM_AFTER_RECORDS = 4;
localparam int STORM_CHECK_DM_FRACTION = 3;
localparam int STORM_CHECK_OFFSET = 100;
localparam int STORM_CHECK_WIDTH = 8;
localparam real STORM_CHECK_SNR = 12.0;
localparam real STORM_FALSE_SNR = 8.0;
localparam int STORM_ABSORBING_BLOCKS = 2;
localparam int STORM_SPAN_SWEEP = 2560;

bit [31:0] storm_vetoes_before;

// Dedispersed noise of the stormy block and the block before, by group of DM trials
longint unsigned storm_measured_index;
int storm_measured_dms;
real storm_sum[longint unsigned];
real storm_square_sum[longint unsigned];
real storm_count[longint unsigned];

always @(posedge clk) begin
  if (rst_n && storm_measured_dms > 0 && u_dut.dd.valid && u_dut.dd.ready && !u_dut.dd.sample.flag &&
      int'(u_dut.dd.sample.dm) < storm_measured_dms &&
      (u_dut.dd.sample.block_index == storm_measured_index ||
       u_dut.dd.sample.block_index + BLOCK_SPECTRA == storm_measured_index)) begin
    longint unsigned key;
    real value;
    key = longint'(u_dut.dd.sample.block_index) * STORM_GROUPS +
        longint'(u_dut.dd.sample.dm) * STORM_GROUPS / storm_measured_dms;
    value = real'(u_dut.dd.sample.value);
    if (!storm_count.exists(key)) begin
      storm_sum[key] = 0.0;
      storm_square_sum[key] = 0.0;
      storm_count[key] = 0.0;
    end
    storm_sum[key] = storm_sum[key] + value;
    storm_square_sum[key] = storm_square_sum[key] + value * value;
    storm_count[key] = storm_count[key] + 1.0;
  end
end

function automatic real storm_deviation(longint unsigned key);
  real mean;
  if (!storm_count.exists(key) || storm_count[key] < 2.0) return 0.0;
  mean = storm_sum[key] / storm_count[key];
  return $sqrt(storm_square_sum[key] / storm_count[key] - mean * mean);
endfunction

// Read the storm limit after reset and run with it
task automatic storm_take_default_limit();
  bit [31:0] value;

  host.read_ok(REG_CLU_CTRL, value);
  $display("[%0d] tb: CLU_CTRL 0x%08h after reset, storm limit %0d", cycle, value, value[31:16]);
  check(int'(value[31:16]) == STORM_DEFAULT_LIMIT, $sformatf(
        "STORM_LIMIT %0d after reset, specified %0d", value[31:16], STORM_DEFAULT_LIMIT));
  settings.storm_limit = STORM_DEFAULT_LIMIT;
endtask

// Give the watchdog half as much again as the run needs at the source's pace, unless it was set
task automatic storm_set_watchdog(longint unsigned spectra);
  longint unsigned cycles_needed = spectra * longint'(source_period);
  if (!$test$plusargs("max_cycles=") && max_cycles < cycles_needed + cycles_needed / 2)
    max_cycles = cycles_needed + cycles_needed / 2;
  $display("tb: %0d spectra at %0d cycles each, watchdog %0d cycles", spectra, source_period, max_cycles);
endtask

// Count the trigger records that carry a host record
function automatic int storm_trigger_count(cand_record_t record);
  int count = 0;
  foreach (corner_triggers[i]) begin
    if (corner_triggers[i].peak_index == record.peak_index &&
        corner_triggers[i].fields[63:48] == record.sequence_number[15:0])
      count++;
  end
  return count;
endfunction

function automatic void storm_count_records(longint unsigned first, longint unsigned last, output int candidates,
                                            output int vetoes);
  candidates = 0;
  vetoes = 0;
  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.peak_index < first || seen.peak_index >= last) continue;
    if (seen.flags[CAND_FLAG_VETO]) vetoes++;
    else candidates++;
  end
endfunction

// Check the record and trigger counts that every run of this file shares, the record count unless it is negative
task automatic storm_expect_outputs(int records, int vetoes);
  int seen_vetoes = 0;
  bit [31:0] released;

  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.flags[CAND_FLAG_VETO]) seen_vetoes++;
    check(storm_trigger_count(seen) == 1, $sformatf(
          "record %0d at %0d has %0d trigger records, expected one",
          seen.sequence_number,
          seen.peak_index,
          storm_trigger_count(
              seen
          )
          ));
  end
  $display("[%0d] tb: %0d records with %0d vetoes, %0d triggers", cycle, records_seen.size(), seen_vetoes,
           triggers_seen);
  if (records >= 0)
    check(records_seen.size() == records, $sformatf("%0d records, expected %0d", records_seen.size(), records));
  check(seen_vetoes == vetoes, $sformatf("%0d veto records, expected %0d", seen_vetoes, vetoes));
  check(triggers_seen == records_seen.size(), $sformatf(
        "%0d triggers for %0d records", triggers_seen, records_seen.size()));
  expect_counter(EV_VETO, vetoes);
  host.read_counter(EV_CANDIDATES, released);
  check(released == records_seen.size(), $sformatf("CANDIDATES %0d for %0d records read", released, records_seen.size()
        ));
  expect_counter(EV_RING_FULL, 0);
  expect_counter(EV_TRIGGER_DROP, 0);
  check(host.irq_seen[IRQ_VETO] == (vetoes > 0), $sformatf(
        "IRQ_STATUS.VETO seen %0d, with %0d vetoes", host.irq_seen[IRQ_VETO], vetoes));
endtask

task automatic test_bright_dm();
  int dms[3];
  int spacing;
  longint unsigned last_end = 0;
  longint unsigned run_end;

  prepare(254);
  apply_reset(8);
  storm_take_default_limit();
  configure();

  // Space the pulses by the longest sweep and two blocks, because each raises hits over most of the DM range
  spacing = 2 + (tables.max_delay(NUM_DMS - 1) + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;
  dms = '{2, NUM_DMS / 2, NUM_DMS - 1};
  foreach (dms[p]) begin
    longint unsigned index = search_start + (spacing * p + 1) * BLOCK_SPECTRA + STORM_BRIGHT_OFFSET;
    add_pulse(index, dms[p], MAX_WIDTH, STORM_BRIGHT_SNR, 1);
    last_end = index + MAX_WIDTH;
  end
  run_end = ((last_end + CORNER_LATENCY_LIMIT) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;
  storm_set_watchdog(run_end);

  // Run on past the latency limit after the last pulse
  start_stream();
  source.run(0, int'(run_end));
  stop_stream();

  check_delivery(0);
  check_detections();
  foreach (expected_index[p]) begin
    cand_record_t record;
    bit found;
    corner_expect_one(p, record, found);
    if (found)
      $display(
          "[%0d] tb: DM trial %0d: candidate at %0d, DM trial %0d (%0d to %0d), width %0d, S/N %0.2f, %0d hits",
          cycle,
          expected_dm[p],
          record.peak_index,
          record.dm,
          record.dm_low,
          record.dm_high,
          record.width,
          real'(record.snr) / 256.0,
          record.hits
      );
  end
  storm_expect_outputs(expected_index.size(), 0);
  detach_model(1);
endtask

// Set up a storm run with the normalizer's gain held and its clip opened
//
// Both storms must reach the search for a whole block. With the reset value of ALPHA_SHIFT the variance follows a noise
// step or an impulse train within about 64 spectra, so the gain takes the storm out, and the slowest setting is used.
task automatic storm_prepare(output longint unsigned storm_index, output longint unsigned quiet_first);
  prepare(254);
  settings.alpha_shift = STORM_SLOW_ALPHA;
  settings.clip_sq = STORM_OPEN_CLIP_SQ;
  apply_reset(8);
  storm_take_default_limit();
  configure();
  quiet_first = search_start;
  storm_index = quiet_first + STORM_QUIET_BLOCKS * BLOCK_SPECTRA;

  storm_set_watchdog(storm_index + (STORM_AFTER_BLOCKS + 1) * BLOCK_SPECTRA);
  $display("tb: ALPHA_SHIFT %0d, CLIP_SQ 0x%02h, quiet blocks from %0d, storm at %0d", settings.alpha_shift,
           settings.clip_sq, quiet_first, storm_index);

  // Place the check pulse where the statistics no longer hold any of the storm
  add_pulse(storm_index + STORM_CHECK_BLOCKS * BLOCK_SPECTRA + STORM_CHECK_OFFSET, NUM_DMS / STORM_CHECK_DM_FRACTION,
            STORM_CHECK_WIDTH, STORM_CHECK_SNR, 1);
endtask

task automatic storm_run_to(longint unsigned storm_index);
  start_stream();
  source.run(0, int'(storm_index));
  host.read_counter(EV_VETO, storm_vetoes_before);
endtask

task automatic storm_run_after(longint unsigned storm_index);
  source.run(storm_index + BLOCK_SPECTRA, STORM_AFTER_BLOCKS * BLOCK_SPECTRA);
  source.first_index = 0;
  stop_stream();
endtask

// Check the stormy block, with or without its veto, and the quiet blocks around it
//
// Blocks before the quiet ones are searched with part of their trials flagged, so their records are left to the
// model.
task automatic storm_check_block(longint unsigned storm_index, longint unsigned quiet_first, bit vetoed);
  int early_candidates;
  int early_vetoes;
  int quiet_candidates;
  int quiet_vetoes;
  int after_candidates;
  int after_vetoes;
  int storm_hits = 0;
  longint unsigned next_end = storm_index + 2 * BLOCK_SPECTRA;
  bit [31:0] vetoes_after;
  bit found_veto = 0;
  cand_record_t veto;
  cand_record_t record;
  bit found;

  foreach (hits_by_block[index])
    if (index >= quiet_first) $display("[%0d] tb: block %0d: %0d hits", cycle, index, hits_by_block[index]);
  if (hits_by_block.exists(storm_index)) storm_hits = hits_by_block[storm_index];
  check(storm_hits > 0, $sformatf("no hit in the stormy block at %0d", storm_index));

  storm_count_records(0, quiet_first, early_candidates, early_vetoes);
  storm_count_records(quiet_first, storm_index, quiet_candidates, quiet_vetoes);
  $display("[%0d] tb: %0d records before the quiet blocks, %0d in them", cycle, early_candidates + early_vetoes,
           quiet_candidates + quiet_vetoes);
  check(quiet_candidates + quiet_vetoes == 0, $sformatf(
        "%0d records in the quiet blocks before the storm", quiet_candidates + quiet_vetoes));

  // Find the veto record of the stormy block
  foreach (records_seen[r]) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.flags[CAND_FLAG_VETO] && seen.peak_index == storm_index) begin
      veto = seen;
      found_veto = 1;
    end
  end
  if (found_veto)
    $display(
        "[%0d] tb: veto record %0d for block %0d, flags 0x%02h, %0d hits",
        cycle,
        veto.sequence_number,
        veto.peak_index,
        veto.flags,
        veto.hits
    );
  check(found_veto == vetoed, $sformatf(
        "stormy block at %0d: veto record found %0d, expected %0d", storm_index, found_veto, vetoed));
  if (found_veto && vetoed)
    check(veto.flags[CAND_FLAG_STORM] && !veto.flags[CAND_FLAG_OVERFLOW], $sformatf(
          "veto of block %0d with flags 0x%02h, expected the storm flag alone", storm_index, veto.flags));
  host.read_counter(EV_VETO, vetoes_after);
  check(vetoes_after == storm_vetoes_before + vetoed, $sformatf(
        "VETO went from %0d to %0d over the storm, expected %0d more", storm_vetoes_before, vetoes_after, vetoed));

  // Bound the candidates with a peak in the stormy block or the next, carried clusters included
  storm_count_records(storm_index, next_end, after_candidates, after_vetoes);
  $display("[%0d] tb: %0d candidates from the stormy block and the next", cycle, after_candidates);
  check(after_candidates <= STORM_AFTER_RECORDS, $sformatf(
        "%0d candidates from the stormy block and the next, at most %0d allowed", after_candidates, STORM_AFTER_RECORDS
        ));
  if (!vetoed)
    check(after_candidates > 0, $sformatf("no candidate from the stormy block at %0d or the next", storm_index));
  check(after_vetoes == int'(vetoed), $sformatf(
        "%0d veto records from the stormy block and the next, expected %0d", after_vetoes, vetoed));

  corner_expect_one(0, record, found);
  storm_expect_outputs(-1, early_vetoes + vetoed);
endtask

// Spread the impulses evenly over one block, each in every channel at once
task automatic storm_add_impulses(longint unsigned block_index);
  for (int k = 0; k < STORM_IMPULSES; k++) begin
    chl_pulse impulse = new();
    impulse.index_lowest = block_index + k * BLOCK_SPECTRA / STORM_IMPULSES;
    impulse.dm = 0;
    impulse.width = 1;
    impulse.amplitude = STORM_IMPULSE_LEVEL * source.sigma[0];
    impulse.delays = new[NUM_CHANNELS];
    source.pulses.push_back(impulse);
  end
  $display("[%0d] tb: %0d broadband impulses of %0.1f sigma per channel in the block at %0d", cycle, STORM_IMPULSES,
           STORM_IMPULSE_LEVEL, block_index);
endtask

function automatic void storm_remove_impulses();
  for (int i = source.pulses.size() - 1; i >= 0; i--) if (source.pulses[i].width == 1) source.pulses.delete(i);
endfunction

// Collect the blocks of the storm veto records from one record up to the next mark
function automatic void storm_vetoed_blocks(int first, int last, ref bit vetoed[longint unsigned]);
  vetoed.delete();
  for (int r = first; r < last && r < records_seen.size(); r++) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    if (seen.flags[CAND_FLAG_VETO] && seen.flags[CAND_FLAG_STORM]) vetoed[seen.peak_index] = 1'b1;
  end
endfunction

// Tell whether a hit's boxcar holds a spectrum of the last storm-vetoed block where the span absorbs
//
// The span absorbs in the two blocks after the veto, and in every later block of the stream in a trial whose sweep is
// shorter than STORM_SPAN_SWEEP. A storm veto of a later block moves the span end to its own last index, so the
// nearest vetoed block decides.
function automatic bit storm_span_hit(hit_t hit, bit vetoed[longint unsigned]);
  longint block = longint'(hit.block_index);
  longint span_end = -1;
  int distance = 0;
  longint boxcar_first;

  for (int k = 1; longint'(k) * BLOCK_SPECTRA <= block && span_end < 0; k++) begin
    longint vetoed_first = block - longint'(k) * BLOCK_SPECTRA;
    longint unsigned vetoed_key = vetoed_first;
    if (vetoed.exists(vetoed_key)) begin
      span_end = vetoed_first + BLOCK_SPECTRA - 1;
      distance = k;
    end
  end
  if (span_end < 0) return 0;
  if (distance > STORM_ABSORBING_BLOCKS && int'(hit.sweep) >= STORM_SPAN_SWEEP) return 0;
  boxcar_first = block + longint'(hit.time_offset) - longint'(hit.sweep) - (longint'(1) << hit.width_code) + 1;
  return boxcar_first <= span_end;
endfunction

// Count the span hits of every stream since reset
//
// Each stream is given by the first hit and the first record it holds. A stream start clears the span, so only the
// vetoes of a stream count for its own hits.
function automatic int storm_span_count(int hit_marks[$], int record_marks[$]);
  int count = 0;

  foreach (hit_marks[s]) begin
    bit vetoed[longint unsigned];
    int hit_last = s + 1 < hit_marks.size() ? hit_marks[s+1] : corner_hits.size();
    int record_last = s + 1 < record_marks.size() ? record_marks[s+1] : records_seen.size();

    storm_vetoed_blocks(record_marks[s], record_last, vetoed);
    for (int h = hit_marks[s]; h < hit_last; h++)
      if (corner_hits[h].kind == HIT_HIT && storm_span_hit(corner_hits[h], vetoed)) count++;
  end
  return count;
endfunction

// Check SPAN against the span hits on the hit stream and the reference model's count
task automatic storm_check_span(int hit_marks[$], int record_marks[$]);
  int expected = storm_span_count(hit_marks, record_marks);
  bit [31:0] value;

  host.read_counter(EV_SPAN, value);
  $display("[%0d] tb: SPAN %0d, %0d span hits on the hit stream", cycle, value, expected);
  check(value == expected, $sformatf("SPAN %0d, the hit stream holds %0d span hits", value, expected));
`ifndef CHL_NO_MODEL
  if (model != null)
    check(model.counter("SPAN") == value, $sformatf(
          "SPAN %0d, the reference model counts %0d", value, model.counter("SPAN")));
`endif
endtask

// Require veto records for exactly the given blocks among the records from one on, each with the storm flag
task automatic storm_expect_vetoes(int first_record, longint unsigned blocks[$]);
  int seen_vetoes = 0;

  for (int r = first_record; r < records_seen.size(); r++) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    bit listed = 0;
    if (!seen.flags[CAND_FLAG_VETO]) continue;
    seen_vetoes++;
    foreach (blocks[b]) if (blocks[b] == seen.peak_index) listed = 1;
    $display("[%0d] tb: veto record %0d for block %0d, flags 0x%02h", cycle, seen.sequence_number, seen.peak_index,
             seen.flags);
    check(listed, $sformatf("veto record %0d for block %0d, which no storm was placed in", seen.sequence_number,
                            seen.peak_index));
    if (listed)
      check(seen.flags[CAND_FLAG_STORM], $sformatf(
            "veto of block %0d with flags 0x%02h, expected the storm flag", seen.peak_index, seen.flags));
  end
  check(seen_vetoes == blocks.size(), $sformatf(
        "%0d veto records, expected one for each of the %0d stormy blocks", seen_vetoes, blocks.size()));
endtask

// Tell whether pulse p would join a record's cluster as a hit, by its window or time range
function automatic bit storm_associated(cand_record_t record, int p);
  longint reference = longint'(expected_index[p]) + expected_width[p] - 1;
  longint peak = longint'(record.peak_index);
  longint peak_sweep = tables.max_delay(int'(record.dm));
  longint pulse_sweep = tables.max_delay(expected_dm[p]);
  longint width = record.width > expected_width[p] ? record.width : expected_width[p];
  longint low = peak - (peak_sweep > pulse_sweep ? peak_sweep - pulse_sweep : 0) - settings.delta_t - width;
  longint high = peak + (pulse_sweep > peak_sweep ? pulse_sweep - peak_sweep : 0) + settings.delta_t + width;
  longint time_low = peak + longint'(signed'(record.time_low)) - settings.delta_t;
  longint time_high = peak + longint'(signed'(record.time_high)) + settings.delta_t;
  bit in_dm = expected_dm[p] + settings.delta_dm >= int'(record.dm_low) &&
      expected_dm[p] <= int'(record.dm_high) + settings.delta_dm;

  return in_dm && ((reference >= low && reference <= high) || (reference >= time_low && reference <= time_high));
endfunction

// Require every candidate above the false-alarm S/N among the records from one on to belong to an expected pulse
task automatic storm_check_false(int first_record);
  int unmatched = 0;

  for (int r = first_record; r < records_seen.size(); r++) begin
    cand_record_t seen = cand_record_t'(records_seen[r]);
    bit matched = 0;
    if (seen.flags[CAND_FLAG_VETO] || real'(seen.snr) / 256.0 <= STORM_FALSE_SNR) continue;
    foreach (expected_index[p]) if (storm_associated(seen, p)) matched = 1;
    if (!matched) begin
      unmatched++;
      $display("[%0d] tb: unmatched record %0d: peak %0d, DM trial %0d, width %0d, S/N %0.2f", cycle,
               seen.sequence_number, seen.peak_index, seen.dm, seen.width, real'(seen.snr) / 256.0);
    end
  end
  check(unmatched == 0, $sformatf("%0d candidates above S/N %0.1f belong to no pulse", unmatched, STORM_FALSE_SNR));
endtask

// Require pulse p's candidate within one DM trial and one width of the pulse's last sample
task automatic storm_check_pulse(int p);
  cand_record_t record;
  int matched;
  int nearby;
  longint reference = longint'(expected_index[p]) + expected_width[p] - 1;
  longint offset;

  corner_match_pulse(p, matched, nearby, record);
  offset = longint'(record.peak_index) - reference;
  if (matched > 0)
    $display("[%0d] tb: pulse at %0d, DM trial %0d: candidate at %0d, DM trial %0d, width %0d, S/N %0.2f", cycle,
             expected_index[p], expected_dm[p], record.peak_index, record.dm, record.width, real'(record.snr) / 256.0);
  check(matched > 0 && corner_dm_distance(int'(record.dm), expected_dm[p]) <= 1 &&
            offset >= -expected_width[p] && offset <= expected_width[p], $sformatf(
        "pulse at %0d, DM trial %0d, width %0d: no candidate within one DM trial and one width", expected_index[p],
        expected_dm[p], expected_width[p]));
endtask

// Check that a train of impulses is vetoed as a storm
//
// The impulses are not excised: the zero-DM and kurtosis tests keep their reset value 0 and the clip is opened. Their
// hits in each DM trial last the whole block, and the run span splits them into events. The veto span absorbs the
// hits of the following blocks whose boxcars still hold the impulses, so no later block is vetoed.
task automatic test_storm_impulse();
  longint unsigned storm_index;
  longint unsigned quiet_first;

  storm_prepare(storm_index, quiet_first);
  storm_run_to(storm_index);
  storm_add_impulses(storm_index);
  source.run(storm_index, BLOCK_SPECTRA);
  storm_remove_impulses();
  storm_run_after(storm_index);

  check_delivery(0);
  expect_counter(EV_ZERO_DM, 0);
  expect_counter(EV_KURTOSIS, 0);
  check_detections();
  storm_check_block(storm_index, quiet_first, 1);
  storm_expect_vetoes(0, '{storm_index});
  storm_check_pulse(0);
  storm_check_false(0);
  storm_check_span('{0}, '{0});
  detach_model(1);
endtask

// Check that a block with twice the noise of its statistics is vetoed as a storm
//
// Stage 2 spreads the noisy spectra over the sweep, so the input noise is raised threefold to give the stormy block
// at least twice the noise of the block before in the dedispersed series.
task automatic test_storm_sigma();
  longint unsigned storm_index;
  longint unsigned quiet_first;

  storm_prepare(storm_index, quiet_first);

  // Measure the trials whose sweep fits in one block, because a longer sweep spreads the noisy block over the next
  storm_measured_index = storm_index;
  storm_measured_dms   = 0;
  while (storm_measured_dms < NUM_DMS && tables.max_delay(storm_measured_dms) < BLOCK_SPECTRA) storm_measured_dms++;
  storm_run_to(storm_index);

  foreach (source.sigma[c]) source.sigma[c] = STORM_NOISE_FACTOR * source.sigma[c];
  $display("[%0d] tb: noise raised by %0.1f for the block at %0d", cycle, STORM_NOISE_FACTOR, storm_index);
  source.run(storm_index, BLOCK_SPECTRA);
  foreach (source.sigma[c]) source.sigma[c] = source.sigma[c] / STORM_NOISE_FACTOR;
  storm_run_after(storm_index);

  // Require the noise of the stormy block to be at least twice that of the block before, in every group
  for (int g = 0; g < STORM_GROUPS; g++) begin
    real quiet_noise = storm_deviation((storm_index - BLOCK_SPECTRA) * STORM_GROUPS + g);
    real storm_noise = storm_deviation(storm_index * STORM_GROUPS + g);
    real ratio = quiet_noise > 0.0 ? storm_noise / quiet_noise : 0.0;
    $display("[%0d] tb: DM trials %0d to %0d: noise %0.1f before the storm and %0.1f in it, %0.2f times", cycle,
             g * storm_measured_dms / STORM_GROUPS, (g + 1) * storm_measured_dms / STORM_GROUPS - 1, quiet_noise,
             storm_noise, ratio);
    check(ratio >= STORM_SIGMA_RATIO, $sformatf(
          "DM trial group %0d: noise %0.2f times that of the block before, at least %0.1f needed",
          g,
          ratio,
          STORM_SIGMA_RATIO
          ));
  end

  check_delivery(0);
  check_detections();
  storm_check_block(storm_index, quiet_first, 1);
  detach_model(1);
endtask

// Run a bright-pulse or storm test by name, or report that the name is not one
task automatic run_storm_test(string name, output bit known);
  string names[$] = '{"bright_dm", "storm_impulse", "storm_sigma"};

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
    "bright_dm": test_bright_dm();
    "storm_impulse": test_storm_impulse();
    default: test_storm_sigma();
  endcase
endtask

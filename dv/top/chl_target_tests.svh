// Target measurements

localparam string TARGET_TABLES = "dv/tests/cases/tables_full.txt";
localparam int TARGET_FULL_COARSE = 64;
localparam int TARGET_FAST_PERIOD = 1100;
localparam int TARGET_RATE_SPECTRA = 2048;
localparam int TARGET_DETECT_BLOCKS = 64;
localparam int TARGET_DETECT_PULSES = 100;
localparam int TARGET_LATENCY_LIMIT = 1280;
localparam int TARGET_FEED_LEAD = 16;

// Pulses of a target run, kept apart from the expected lists of the stream tests
longint unsigned target_index[$];
int target_dm[$];
int target_width[$];
real target_snr[$];
longint target_sweep_start[$];

// Output times, as the newest spectrum sent when each record came out
logic [127:0] target_triggers[$];
longint target_trigger_newest[$];
longint target_record_newest[$];
bit target_source_done;

chl_rng target_rng;

// First block whose own samples and statistics are valid for a DM trial
//
// A sample at T is unflagged from T = H + max_s delta2 + 511 on, and the
// statistics in use come from the previous block, which must be unflagged
// throughout.
function automatic int target_first_block(int dm);
  int reach = 0;
  for (int s = 0; s < NUM_SUBBANDS; s++) if (tables.delta2(s, dm) > reach) reach = tables.delta2(s, dm);
  return (reach + DELAY1_MAX + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 1;
endfunction

function automatic void target_plan(longint unsigned index, int dm, int width, real snr);
  target_index.push_back(index);
  target_dm.push_back(dm);
  target_width.push_back(width);
  target_snr.push_back(snr);
  target_sweep_start.push_back(longint'(index) - longint'(tables.max_delay(dm)));
  $display("tb: planned pulse %0d at %0d (block %0d + %0d), DM trial %0d, width %0d, S/N %0.1f",
           target_index.size() - 1, index, index / BLOCK_SPECTRA, index % BLOCK_SPECTRA, dm, width, snr);
endfunction

// Common set-up of every target run
task automatic target_prepare(output bit ready);
  ready = NUM_CHANNELS == MAX_CHANNELS && NUM_COARSE == TARGET_FULL_COARSE;
  check(ready, $sformatf("targets are measured at full size, not %0d channels and %0d coarse DMs", NUM_CHANNELS,
                         NUM_COARSE));
  if (!ready) return;
  prepare(254);
  if (!$test$plusargs("tables=")) begin
    check(tables.load(TARGET_TABLES), $sformatf("cannot read the table file %s", TARGET_TABLES));
    $display("tb: tables from %s", TARGET_TABLES);
  end
  void'($value$plusargs("storm_limit=%d", settings.storm_limit));
  target_rng = new(longint'(seed) * 17 + 6);
  target_source_done = 0;
endtask

// Fraction of a pulse left after the running mean of the normalizer has followed it
//
// Pulse amplitudes are divided by this, so that the planned S/N is the one
// that the search and the float model see. A 64-sample pulse keeps about 63%.
function automatic real target_normalizer_gain(int width);
  real keep = 1.0 - 1.0 / real'(1 << settings.alpha_shift);
  real sum = 0.0;
  real factor = 1.0;
  for (int t = 0; t < width; t++) begin
    sum += factor;
    factor *= keep;
  end
  return sum / real'(width);
endfunction

// Hand each pulse to the source just before its sweep starts
//
// The source adds every listed pulse to every sample it draws, so pulses are
// listed only while they cross the band, to keep a 64-block run fast.
task automatic target_feed_pulses();
  int order[$];
  int next = 0;
  longint unsigned last_index = 0;

  // Sort by sweep start
  for (int p = 0; p < target_index.size(); p++) begin
    int position = 0;
    while (position < order.size() && target_sweep_start[order[position]] <= target_sweep_start[p]) position++;
    order.insert(position, p);
  end

  forever begin
    while (next < order.size() &&
           longint'(source.next_index) + TARGET_FEED_LEAD >= target_sweep_start[order[next]]) begin
      int p = order[next];
      add_pulse(target_index[p], target_dm[p], target_width[p],
                target_snr[p] / target_normalizer_gain(target_width[p]), 0);
      next++;
    end

    // Drop pulses that have left the lowest channel
    if (source.next_index != last_index) begin
      last_index = source.next_index;
      for (int i = source.pulses.size() - 1; i >= 0; i--)
        if (source.pulses[i].index_lowest + source.pulses[i].width + TARGET_FEED_LEAD < source.next_index)
          source.pulses.delete(i);
    end
    @(posedge clk);
  end
endtask

// Note the newest spectrum sent when each trigger and host record comes out
task automatic target_watch_outputs();
  logic [63:0] first_beat;
  int records_before = 0;
  longint newest;

  forever begin
    @(trigger_bus.cb);
    newest = target_source_done ? -1 : longint'(source.next_index) - 1;
    if (trigger_bus.cb.rst_n && trigger_bus.cb.tvalid && trigger_bus.cb.tready) begin
      if (trigger_bus.cb.tlast) begin
        target_triggers.push_back({trigger_bus.cb.tdata, first_beat});
        target_trigger_newest.push_back(newest);
      end else first_beat = trigger_bus.cb.tdata;
    end
    while (records_before < records_seen.size()) begin
      target_record_newest.push_back(newest);
      records_before++;
    end
  end
endtask

// Source runs and the source's own record of what it delivered
task automatic target_send(int fast_spectra, int total_spectra);
  if (fast_spectra > 0) begin
    source.period = TARGET_FAST_PERIOD;
    source.run(0, fast_spectra);
    $display("[%0d] tb: warm-up done at %0d cycles per spectrum, %0d spectra", cycle, TARGET_FAST_PERIOD,
             fast_spectra);
  end
  source.period = source_period;
  source.run(fast_spectra, total_spectra - fast_spectra);
  source.first_index = 0;
  target_source_done = 1;
endtask

// Trials whose extra sweep stays within half the pulse width, plus two
function automatic int target_dm_tolerance(int width);
  return 2 + width * (NUM_DMS - 1) / (2 * tables.max_delay(NUM_DMS - 1));
endfunction

function automatic bit target_near(int p, longint unsigned peak, int dm);
  int tolerance = target_dm_tolerance(target_width[p]);
  return dm >= target_dm[p] - tolerance && dm <= target_dm[p] + tolerance &&
         peak + target_width[p] >= target_index[p] && peak <= target_index[p] + 2 * target_width[p];
endfunction

// A record belongs to a pulse when its widened ranges hold the pulse's last sample
function automatic bit target_associated(int p, cand_record_t record);
  shortint time_low = record.time_low;
  shortint time_high = record.time_high;
  longint reference = longint'(target_index[p]) + target_width[p] - 1;
  longint low = longint'(record.peak_index) + longint'(time_low) - settings.delta_t - target_width[p];
  longint high = longint'(record.peak_index) + longint'(time_high) + settings.delta_t + target_width[p];
  return int'(record.dm_low) - settings.delta_dm <= target_dm[p] &&
         target_dm[p] <= int'(record.dm_high) + settings.delta_dm && reference >= low && reference <= high;
endfunction

// Tell whether a record's peak lies where pulse p's sweep reaches in the record's DM trial
//
// Trial D sees channel c of the pulse at its index plus delay(c, D) - delay(c, P). The span of that difference is
// widened by the pulse, the longest boxcar and DELTA_T.
function automatic bit target_in_sweep(int p, cand_record_t record);
  int dm = int'(record.dm);
  int shift_low = 0;
  int shift_high = 0;
  longint low;
  longint high;

  if (dm >= NUM_DMS) return 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int shift = tables.delay(c, dm) - tables.delay(c, target_dm[p]);
    if (c == 0 || shift < shift_low) shift_low = shift;
    if (c == 0 || shift > shift_high) shift_high = shift;
  end
  low = longint'(target_index[p]) + shift_low - settings.delta_t;
  high = longint'(target_index[p]) + target_width[p] - 1 + shift_high + MAX_WIDTH - 1 + settings.delta_t;
  return longint'(record.peak_index) >= low && longint'(record.peak_index) <= high;
endfunction

// Tell whether a record belongs to a planned pulse other than p
function automatic bit target_other_pulse(int p, cand_record_t record);
  foreach (target_index[q]) if (q != p && target_associated(q, record)) return 1;
  return 0;
endfunction

// Full rate with all three tiers enabled on the default tier tables
task automatic target_rate();
  bit ready;

  target_tier_prepare(ready);
  if (!ready) return;
  apply_reset(8);
  target_tier_configure();
  $display("[%0d] tb: rate run with every tier, %0d spectra at %0d cycles each, TM_TILES %0d, read latency %0d to %0d cycles",
           cycle, TARGET_RATE_SPECTRA, source_period, settings.tm_tiles, u_mem.latency_min, u_mem.latency_max);

  target_tier_start();
  target_send(0, TARGET_RATE_SPECTRA);
  stop_stream();

  check_delivery(0);
  expect_counter(EV_MISSING, 0);
  expect_counter(EV_INCOMPLETE, 0);
  expect_counter(EV_DUPLICATE, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_TIMEOUT, 0);
  target_tier_check_passes();
  detach_model(1);
endtask

// Full rate with every tier disabled, as after reset
task automatic target_rate_base();
  bit ready;

  target_prepare(ready);
  if (!ready) return;
  apply_reset(8);
  configure();
  $display("[%0d] tb: rate run without tiers, %0d spectra at %0d cycles each, TM_TILES %0d, read latency %0d to %0d cycles",
           cycle, TARGET_RATE_SPECTRA, source_period, settings.tm_tiles, u_mem.latency_min, u_mem.latency_max);

  start_stream();
  target_send(0, TARGET_RATE_SPECTRA);
  stop_stream();

  check_delivery(0);
  expect_counter(EV_MISSING, 0);
  expect_counter(EV_INCOMPLETE, 0);
  expect_counter(EV_DUPLICATE, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_TIMEOUT, 0);
  detach_model(1);
endtask

task automatic target_detect();
  int last_block = TARGET_DETECT_BLOCKS - 2;
  int min_snr_x10 = 130;
  int max_snr_x10 = 200;
  bit [31:0] duplicates;
  bit [31:0] stale;
  int attempts = 0;
  bit ready;

  target_prepare(ready);
  if (!ready) return;
  if (!$value$plusargs("period=%d", source_period)) source_period = TARGET_FAST_PERIOD;

  // Impair the stream as the false-candidate target asks
  source.packet_channels = 128;
  source.reorder_depth = 4;
  source.duplicate_rate = 0.005;
  source.loss_rate = 0.01;
  source.impulse_rate = 0.01;
  for (int c = 7; c < NUM_CHANNELS; c += 20) source.rfi_channels.push_back(c);
  $display("tb: detection run, %0d blocks at %0d cycles per spectrum, tones in %0d channels", TARGET_DETECT_BLOCKS,
           source_period, source.rfi_channels.size());

  // Place pulses where their own block and the one before are unflagged
  //
  // Pulses closer than two blocks in time must be 64 trials apart, so that
  // no two of them share a cluster.
  while (target_index.size() < TARGET_DETECT_PULSES && attempts < 100_000) begin
    int dm = target_rng.range(0, NUM_DMS - 1);
    int first_block = target_first_block(dm);
    int width = 1 << target_rng.range(0, NUM_WIDTHS - 1);
    longint unsigned index;
    bit clear = 1;

    attempts++;
    if (first_block > last_block) continue;
    index = longint'(target_rng.range(first_block, last_block)) * BLOCK_SPECTRA +
            target_rng.range(0, BLOCK_SPECTRA - 1);
    foreach (target_index[p]) begin
      longint distance = longint'(index) - longint'(target_index[p]);
      if ((distance < 2 * BLOCK_SPECTRA && distance > -2 * BLOCK_SPECTRA) && (dm - target_dm[p] < 64) &&
          (target_dm[p] - dm < 64))
        clear = 0;
    end
    if (clear) target_plan(index, dm, width, real'(target_rng.range(min_snr_x10, max_snr_x10)) / 10.0);
  end
  check(target_index.size() == TARGET_DETECT_PULSES, $sformatf("only %0d pulses placed", target_index.size()));

  apply_reset(8);
  configure();
  fork
    target_feed_pulses();
  join_none

  start_stream();
  target_send(0, TARGET_DETECT_BLOCKS * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  host.read_counter(EV_DUPLICATE, duplicates);
  host.read_counter(EV_STALE, stale);
  check(duplicates + stale == source.duplicates_sent, $sformatf(
        "%0d repeated packets sent, DUPLICATE %0d and STALE %0d", source.duplicates_sent, duplicates, stale));
  $display("[%0d] tb: %0d records, %0d triggers, detection is judged by the float model", cycle,
           records_seen.size(), triggers_seen);
  detach_model(1);
endtask

task automatic target_latency();
  int big_dm = NUM_DMS / 2;
  int big_block;
  int big;
  int warm_blocks = 4;
  int total_blocks;
  int worst = 0;
  int candidates = 0;
  int vetoes = 0;
  int in_sweep = 0;
  cand_record_t record;
  bit ready;

  // Smaller pulses at the block start, across block boundaries and at the block end
  int dms[7] = '{40, 120, 80, 150, 20, 160, 250};
  int widths[7] = '{8, 16, 32, 4, 1, 64, 2};
  int blocks[7] = '{8, 9, 10, 10, 11, 12, 13};
  int offsets[7] = '{2, -8, -16, 250, 128, -32, 64};

  target_prepare(ready);
  if (!ready) return;
  foreach (dms[i]) begin
    int block = blocks[i];
    if (block < target_first_block(dms[i]) + (offsets[i] < 0 ? 1 : 0)) block = target_first_block(dms[i]) + 1;
    target_plan(longint'(block) * BLOCK_SPECTRA + offsets[i], dms[i], widths[i], 15.0);
  end

  // Keep the wide pulse five blocks clear of the others, because its hits spread over many trials and blocks
  big_block = target_first_block(big_dm);
  if (big_block < blocks[6] + 6) big_block = blocks[6] + 6;
  big = target_index.size();
  target_plan(longint'(big_block) * BLOCK_SPECTRA + 96, big_dm, 64, 100.0);
  total_blocks = big_block + (TARGET_LATENCY_LIMIT + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 2;
  $display("tb: latency run, %0d blocks, the first %0d at %0d cycles per spectrum and the rest at %0d", total_blocks,
           warm_blocks, TARGET_FAST_PERIOD, source_period);

  apply_reset(8);
  configure();
  fork
    target_feed_pulses();
    target_watch_outputs();
  join_none

  start_stream();
  target_send(warm_blocks * BLOCK_SPECTRA, total_blocks * BLOCK_SPECTRA);
  $display("[%0d] tb: source done at spectrum %0d", cycle, source.next_index - 1);
  stop_stream();
  check_delivery(0);

  // Latency of the first trigger and the first host record near each pulse
  foreach (target_index[p]) begin
    longint trigger_latency = -1;
    longint record_latency = -1;

    foreach (target_triggers[t]) begin
      logic [63:0] peak = target_triggers[t][63:0];
      logic [63:0] fields = target_triggers[t][127:64];
      if (trigger_latency < 0 && !fields[24+CAND_FLAG_VETO] && target_near(p, peak, int'(fields[15:0])))
        trigger_latency = target_trigger_newest[t] < 0 ? longint'(TARGET_LATENCY_LIMIT) + 1 :
                          target_trigger_newest[t] - longint'(target_index[p]);
    end
    foreach (records_seen[r]) begin
      record = cand_record_t'(records_seen[r]);
      if (record_latency < 0 && !record.flags[CAND_FLAG_VETO] && target_near(p, record.peak_index, int'(record.dm)))
        record_latency = r >= target_record_newest.size() || target_record_newest[r] < 0 ?
                         longint'(TARGET_LATENCY_LIMIT) + 1 : target_record_newest[r] - longint'(target_index[p]);
    end
    $display("tb: pulse %0d at %0d, DM trial %0d, width %0d: trigger after %0d spectra, record after %0d spectra", p,
             target_index[p], target_dm[p], target_width[p], trigger_latency, record_latency);
    check(trigger_latency >= 0, $sformatf("no trigger for pulse %0d at %0d", p, target_index[p]));
    check(record_latency >= 0, $sformatf("no record for pulse %0d at %0d", p, target_index[p]));
    check(trigger_latency <= TARGET_LATENCY_LIMIT && record_latency <= TARGET_LATENCY_LIMIT, $sformatf(
          "pulse %0d: latency over %0d spectra", p, TARGET_LATENCY_LIMIT));
    if (trigger_latency > worst) worst = int'(trigger_latency);
    if (record_latency > worst) worst = int'(record_latency);
  end

  // Exactly one candidate for the wide pulse
  foreach (records_seen[r]) begin
    shortint time_low;
    shortint time_high;

    record = cand_record_t'(records_seen[r]);
    time_low = record.time_low;
    time_high = record.time_high;
    $display("tb: record %0d: peak %0d (%0d to %0d), DM trial %0d (%0d to %0d), width %0d, flags 0x%02h, %s",
             record.sequence_number, record.peak_index, time_low, time_high, record.dm,
             record.dm_low, record.dm_high, record.width, record.flags,
             $sformatf("S/N %0.2f, %0d hits", real'(record.snr) / 256.0, record.hits));
    if (record.flags[CAND_FLAG_VETO]) vetoes++;
    if (!record.flags[CAND_FLAG_VETO] && target_associated(big, record)) candidates++;
    else if (target_in_sweep(big, record) && !target_other_pulse(big, record)) begin
      in_sweep++;
      $display("tb: record %0d lies in the sweep of the S/N 100 pulse", record.sequence_number);
    end
  end
  check(candidates == 1, $sformatf("%0d candidates for the S/N 100 pulse, one expected", candidates));
  check(in_sweep == 0, $sformatf("%0d other records in the sweep of the S/N 100 pulse, none expected", in_sweep));
  check(vetoes == 0, $sformatf("%0d veto records", vetoes));
  check(triggers_seen == records_seen.size(), $sformatf("%0d triggers for %0d records", triggers_seen,
                                                       records_seen.size()));
  $display("[%0d] tb: worst latency %0d spectra, limit %0d", cycle, worst, TARGET_LATENCY_LIMIT);
  detach_model(1);
endtask

// Run a target measurement by name, or report that the name is not one
task automatic run_target_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "target_rate": target_rate();
    "target_rate_base": target_rate_base();
    "target_detect": target_detect();
    "target_latency": target_latency();
    default: known = 1'b0;
  endcase
endtask

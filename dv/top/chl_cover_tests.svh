// Top-level tests for cover points the other tests miss

localparam int COVER_STORM_LIMIT = 8;
localparam int COVER_LOW_THRESHOLD = 832;
localparam int COVER_FLOOD_THRESHOLD = 512;

// Markers and hits on the hit stream, counted by block
int memfault_markers[longint unsigned];
int memfault_fault_markers[longint unsigned];
int memfault_hits[longint unsigned][int];

task automatic memfault_watch_hits();
  hit_t hit;

  forever begin
    @(posedge clk);
    if (rst_n && u_dut.hit.valid && u_dut.hit.ready) begin
      hit = u_dut.hit.hit;
      if (hit.kind == HIT_HIT) begin
        if (!memfault_hits.exists(hit.block_index) || !memfault_hits[hit.block_index].exists(int'(hit.dm)))
          memfault_hits[hit.block_index][int'(hit.dm)] = 0;
        memfault_hits[hit.block_index][int'(hit.dm)]++;
      end else begin
        if (!memfault_markers.exists(hit.block_index)) begin
          memfault_markers[hit.block_index] = 0;
          memfault_fault_markers[hit.block_index] = 0;
        end
        memfault_markers[hit.block_index]++;
        if (hit.fault) memfault_fault_markers[hit.block_index]++;
      end
    end
  end
endtask

// DM trials around a pulse that may hold its candidate, as in check_detections
function automatic int detection_tolerance(int width);
  return 2 + width * (NUM_DMS - 1) / (2 * tables.max_delay(NUM_DMS - 1));
endfunction

// Records near a pulse, vetoes left out, with the matching rule of check_detections
function automatic int candidates_near(longint unsigned index, int dm, int width, output int faulted);
  cand_record_t record;
  int tolerance = detection_tolerance(width);
  int count = 0;

  faulted = 0;
  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    if (!record.flags[CAND_FLAG_VETO] && int'(record.dm) >= dm - tolerance && int'(record.dm) <= dm + tolerance &&
        record.peak_index + width >= index && record.peak_index <= index + 2 * width) begin
      count++;
      faulted += record.flags[CAND_FLAG_FAULT];
    end
  end
  return count;
endfunction

`ifndef CHL_NO_MODEL
// Tell whether a coarse group's window of a block reads a poisoned stage-1 slot
//
// Only the slots of the block and of earlier blocks count, because a later slot is written after the
// block has passed stage 2.
function automatic bit group_poisoned(chl_block by_index[longint], longint block_index, int d);
  if (!by_index.exists(block_index)) return 0;
  for (int s = 0; s < NUM_SUBBANDS; s++) begin
    longint first = block_index - by_index[block_index].tables.delta2(s, d * FINE_PER_COARSE + FINE_PER_COARSE - 1);
    longint last = first + S2_WINDOW_SAMPLES - 1;
    for (longint slot = first - first % BLOCK_SPECTRA; slot <= last && slot <= block_index; slot += BLOCK_SPECTRA)
      if (by_index.exists(slot) && model.slot_poisoned(by_index[slot], d * NUM_SUBBANDS + s)) return 1;
  end
  return 0;
endfunction
`endif

// Tell whether poisoned stage-1 slots leave no DM trial that may hold a pulse's candidate
//
// A poisoned slot flags all 16 trials of a coarse group in every block whose window of that group reads
// it. A block with every sample of a trial flagged also leaves the trial's statistics for the next block
// invalid, so that block raises no hit either. The model follows the memory port's timeouts and
// quarantined IDs, so it knows which stage-1 writes and time-major reads of each block failed.
function automatic bit stage1_lost(longint unsigned index, int dm, int width, output string reason);
  int tolerance = detection_tolerance(width);
  int first_group = (dm - tolerance < 0 ? 0 : dm - tolerance) / FINE_PER_COARSE;
  int last_group = (dm + tolerance > NUM_DMS - 1 ? NUM_DMS - 1 : dm + tolerance) / FINE_PER_COARSE;
  longint block_index = longint'(index - index % BLOCK_SPECTRA);
  int flagged = 0;
  int unsettled = 0;

  reason = "no reference model";
`ifndef CHL_NO_MODEL
  if (model != null) begin
    chl_block by_index[longint];

    foreach (model.blocks[n]) by_index[longint'(model.blocks[n].index)] = model.blocks[n];
    if (!by_index.exists(block_index) || !by_index.exists(block_index - BLOCK_SPECTRA)) begin
      reason = $sformatf("block %0d or the one before is not held by the reference model", block_index);
      return 0;
    end

    // Count the groups around the pulse that are flagged in its block or left without statistics
    for (int d = first_group; d <= last_group; d++) begin
      if (group_poisoned(by_index, block_index, d)) flagged++;
      else if (group_poisoned(by_index, block_index - BLOCK_SPECTRA, d)) unsettled++;
    end
    reason = $sformatf(
        "block %0d: %0d time-major reads failed, coarse groups %0d to %0d: %0d poisoned, %0d without statistics",
        block_index, by_index[block_index].tm_read_failed.num(), first_group, last_group, flagged, unsettled);
  end
`endif
  return flagged + unsettled > 0 && flagged + unsettled == last_group - first_group + 1;
endfunction

// Markers of a block that carry the fault bit, from its descriptor fault, the failed reads of its windows and
// the poisoned slots they read
//
// A DM_END marker carries the fault of its trial, and the BLOCK_END marker that of the last trial.
function automatic bit fault_markers_expected(longint unsigned block_index, output int count, output bit descriptor);
  count = 0;
  descriptor = 0;
`ifndef CHL_NO_MODEL
  if (model == null) return 0;
  foreach (model.blocks[n]) begin
    chl_block block = model.blocks[n];
    if (block.index != block_index) continue;
    descriptor = model.descriptor_fault(block);
    for (int dm = 0; dm < NUM_DMS; dm++)
      if (model.trial_fault(block, dm)) count += dm == NUM_DMS - 1 ? 2 : 1;
    return 1;
  end
`endif
  return 0;
endfunction

// Fail write bursts on the time-major and stage-1 rings, then hold back enough responses to quarantine
// every ID while stage 1 works on the block of the second pulse.
//
// The IDs are quarantined while that block's stage-1 sums are written and its time-major tiles are read,
// so those requests fail at once. The poisoned slots flag every dedispersed sample of the block, which
// must then raise no hit, release no candidate for the pulse and carry the fault on every marker. A pulse
// at the end of the block before is released by the faulted block with the fault flag, and a pulse after
// the quarantine must be found.
task automatic test_memfault();
  chl_error_range ranges[2];
  longint unsigned block_cycles;
  longint unsigned start;
  bit [31:0] faults;
  longint unsigned pulse_index[4];
  int pulse_dm[4];
  int pulse_width[4];
  bit pulse_lost[4];
  bit lost_expected[4] = '{0, 1, 0, 0};
  bit released_by_fault[4] = '{0, 0, 0, 1};
  string reason;
  cand_record_t record;

  prepare(254);
  settings.mem_timeout = 3000;
  apply_reset(8);
  configure();

  // One failed write in block 2 on the time-major ring and in block 3 on the stage-1 ring
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  start = u_mem.cycle;
  foreach (ranges[i]) begin
    ranges[i] = new();
    ranges[i].writes = 1;
    ranges[i].remaining = 1;
  end
  ranges[0].low = settings.tm_base;
  ranges[0].high = settings.tm_end(NUM_CHANNELS) - 1;
  ranges[0].after = start + 2 * block_cycles;
  ranges[1].low = settings.s1_base;
  ranges[1].high = settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1;
  ranges[1].after = start + 3 * block_cycles;
  foreach (ranges[i]) u_mem.error_ranges.push_back(ranges[i]);

  // Hold back 16 reads and 8 writes past the timeout while the second pulse's block passes stage 1
  u_mem.drop_reads = RD_SLOTS;
  u_mem.drop_writes = WR_SLOTS;
  u_mem.drop_after = start + (search_start / BLOCK_SPECTRA + 2) * block_cycles;
  u_mem.late_cycles = 8000;

  // Place a pulse before the faults, one in the faulted block and one after the quarantine
  //
  // The third pulse goes three blocks after the faulted one. The time-major reads that fail at once
  // poison the faulted block's slots of every subband, so the windows of the next block read them too and
  // the block after that has no statistics for those groups. The fourth pulse ends within DELTA_T of the
  // end of the block before the faulted one. Its cluster is carried into the faulted block, which raises
  // no hit, so that block releases it with the fault flag.
  pulse_index = '{search_start + 100, search_start + 256 + 110, search_start + 1024 + 120, search_start + 246};
  pulse_dm = '{20, 90, 60, 40};
  pulse_width = '{4, 16, 8, 4};
  foreach (pulse_index[p]) add_pulse(pulse_index[p], pulse_dm[p], pulse_width[p], 12.0, 0);

  memfault_markers.delete();
  memfault_fault_markers.delete();
  memfault_hits.delete();
  fork
    memfault_watch_hits();
  join_none
  start_stream();
  source.run(0, int'(search_start) + 6 * BLOCK_SPECTRA);
  stop_stream();

  // Check every planned fault took place and was counted
  $display("[%0d] tb: %0d failed write bursts, %0d reads and %0d writes held back", cycle,
           u_mem.write_error_bursts, u_mem.dropped_reads, u_mem.dropped_writes);
  foreach (ranges[i]) check(ranges[i].remaining == 0, $sformatf("write error range %0d was never written", i));
  check(u_mem.dropped_reads == RD_SLOTS, $sformatf("%0d reads held back", u_mem.dropped_reads));
  check(u_mem.dropped_writes == WR_SLOTS, $sformatf("%0d writes held back", u_mem.dropped_writes));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_BRESP] && faults[FAULT_TIMEOUT] && faults[FAULT_QUARANTINE],
        $sformatf("FAULTS 0x%08h, expected BRESP, TIMEOUT and QUARANTINE", faults));
  expect_counter(EV_BRESP_ERROR, u_mem.write_error_bursts);
  expect_counter(EV_TIMEOUT, RD_SLOTS + WR_SLOTS);

  // Decide each pulse's detection from the stage-1 faults of its block
  foreach (pulse_index[p]) begin
    pulse_lost[p] = stage1_lost(pulse_index[p], pulse_dm[p], pulse_width[p], reason);
    $display("tb: pulse at %0d, %s, %0s candidate expected", pulse_index[p], reason, pulse_lost[p] ? "no" : "a");
    check(pulse_lost[p] == lost_expected[p],
          $sformatf("the pulse at %0d is %s, the faults were placed for the opposite", pulse_index[p],
                    pulse_lost[p] ? "lost" : "not lost"));
    if (!pulse_lost[p]) begin
      expected_index.push_back(pulse_index[p]);
      expected_dm.push_back(pulse_dm[p]);
      expected_width.push_back(pulse_width[p]);
    end
  end
  check_detections();

  // Check a lost pulse left no hit and no candidate, and each block's fault reached its markers and records
  foreach (pulse_index[p]) begin
    longint unsigned block_index = pulse_index[p] - pulse_index[p] % BLOCK_SPECTRA;
    int tolerance = detection_tolerance(pulse_width[p]);
    int hits = 0;
    int markers = memfault_markers.exists(block_index) ? memfault_markers[block_index] : 0;
    int fault_markers = memfault_fault_markers.exists(block_index) ? memfault_fault_markers[block_index] : 0;
    int fault_markers_model;
    bit descriptor_fault;
    int trial_hits[int];
    int candidates;
    int faulted;

    if (memfault_hits.exists(block_index)) trial_hits = memfault_hits[block_index];
    foreach (trial_hits[dm]) if (dm >= pulse_dm[p] - tolerance && dm <= pulse_dm[p] + tolerance) hits += trial_hits[dm];
    check(fault_markers_expected(block_index, fault_markers_model, descriptor_fault),
          $sformatf("the reference model holds no block %0d", block_index));
    $display("tb: block %0d: %0d hits near DM trial %0d, %0d of %0d markers with the fault bit, %0d expected",
             block_index, hits, pulse_dm[p], fault_markers, markers, fault_markers_model);
    check(markers == NUM_DMS + 1, $sformatf("block %0d gave %0d markers, expected %0d", block_index, markers,
                                           NUM_DMS + 1));
    check(fault_markers == fault_markers_model, $sformatf("%0d markers of block %0d carry the fault bit, expected %0d",
                                                          fault_markers, block_index, fault_markers_model));
    check(descriptor_fault == lost_expected[p], $sformatf("the descriptor of block %0d %s a memory fault",
                                                          block_index, descriptor_fault ? "carries" : "lacks"));
    if (descriptor_fault) begin
      foreach (records_seen[r]) begin
        record = cand_record_t'(records_seen[r]);
        if (record.peak_index >= block_index && record.peak_index < block_index + BLOCK_SPECTRA)
          check(record.flags[CAND_FLAG_FAULT], $sformatf("record %0d of block %0d lacks the memory fault flag",
                                                         record.sequence_number, block_index));
      end
    end
    candidates = candidates_near(pulse_index[p], pulse_dm[p], pulse_width[p], faulted);
    if (pulse_lost[p]) begin
      check(hits == 0, $sformatf("%0d hits near the lost pulse at %0d", hits, pulse_index[p]));
      check(candidates == 0, $sformatf("%0d candidates released for the lost pulse at %0d", candidates,
                                       pulse_index[p]));
    end else begin
      check(faulted == (released_by_fault[p] ? candidates : 0),
            $sformatf("%0d of %0d candidates for the pulse at %0d carry the memory fault flag, expected %s", faulted,
                      candidates, pulse_index[p], released_by_fault[p] ? "all" : "none"));
    end
  end
  detach_model(1);
endtask

// Quarantine every ID with held-back responses, fail one stage-1 write and one time-major read,
// and send a few packets with a wrong tlast. The faults come after the pulses have been searched,
// and the responses are held back a block after the errors, because a late response is discarded
// with its error.
task automatic test_quarantine();
  chl_error_range write_range = new();
  chl_error_range read_range = new();
  longint unsigned block_cycles;
  longint unsigned fault_start;
  bit [31:0] faults;

  prepare(254);
  settings.mem_timeout = 3000;
  apply_reset(8);
  configure();
  source.length_error_rate = 0.002;

  // Fail the bursts three blocks after the first searched one
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  fault_start = u_mem.cycle + (search_start / BLOCK_SPECTRA + 3) * block_cycles;
  write_range.low = settings.s1_base;
  write_range.high = settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1;
  write_range.writes = 1;
  write_range.remaining = 1;
  write_range.after = fault_start;
  read_range.low = settings.tm_base;
  read_range.high = settings.tm_end(NUM_CHANNELS) - 1;
  read_range.reads = 1;
  read_range.remaining = 1;
  read_range.after = fault_start;
  u_mem.error_ranges.push_back(write_range);
  u_mem.error_ranges.push_back(read_range);
  u_mem.drop_reads = RD_SLOTS;
  u_mem.drop_writes = WR_SLOTS;
  u_mem.drop_after = fault_start + block_cycles;
  u_mem.late_cycles = 8000;

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 5 * BLOCK_SPECTRA);
  stop_stream();

  // Check every planned fault took place and was counted
  $display("[%0d] tb: %0d failed write bursts, %0d error read beats, %0d reads and %0d writes held back, %0d bad packets",
           cycle, u_mem.write_error_bursts, u_mem.read_error_beats, u_mem.dropped_reads, u_mem.dropped_writes,
           source.bad_packets);
  check(write_range.remaining == 0, "the stage-1 write error range was never written");
  check(read_range.remaining == 0, "the time-major read error range was never read");
  check(u_mem.dropped_reads == RD_SLOTS, $sformatf("%0d reads held back", u_mem.dropped_reads));
  check(u_mem.dropped_writes == WR_SLOTS, $sformatf("%0d writes held back", u_mem.dropped_writes));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_RRESP] && faults[FAULT_BRESP] && faults[FAULT_TIMEOUT] && faults[FAULT_QUARANTINE],
        $sformatf("FAULTS 0x%08h, expected RRESP, BRESP, TIMEOUT and QUARANTINE", faults));
  expect_counter(EV_BRESP_ERROR, u_mem.write_error_bursts);
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
  expect_counter(EV_TIMEOUT, RD_SLOTS + WR_SLOTS);
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Quarantine every read ID with held-back responses. Writes are left alone, because a write that
// times out fails like an error response.
task automatic test_timeouts();
  longint unsigned block_cycles;
  bit [31:0] faults;

  prepare(254);
  settings.mem_timeout = 3000;
  apply_reset(8);
  configure();
  source.length_error_rate = 0.002;

  // Hold back 16 reads three blocks after the first searched one
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  u_mem.drop_reads = RD_SLOTS;
  u_mem.drop_after = u_mem.cycle + (search_start / BLOCK_SPECTRA + 3) * block_cycles;
  u_mem.late_cycles = 8000;

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 5 * BLOCK_SPECTRA);
  stop_stream();

  $display("[%0d] tb: %0d reads held back, %0d bad packets", cycle, u_mem.dropped_reads, source.bad_packets);
  check(u_mem.dropped_reads == RD_SLOTS, $sformatf("%0d reads held back", u_mem.dropped_reads));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_TIMEOUT] && faults[FAULT_QUARANTINE] && !faults[FAULT_BRESP],
        $sformatf("FAULTS 0x%08h, expected TIMEOUT and QUARANTINE", faults));
  expect_counter(EV_TIMEOUT, RD_SLOTS);
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Request a threshold swap once the source has sent the given spectrum
task automatic swap_thresholds_at(longint unsigned index, int threshold);
  chl_tables next = tables.copy();
  bit reached;

  foreach (next.thresh[w]) next.thresh[w] = threshold;
  host.wait_status(STATUS_SWAP_BUSY, 1'b0, 100_000, reached);
  check(reached, "SWAP_BUSY still set before a threshold swap");
  host.load_table(next, TBL_THRESH);
  while (source.next_index <= index) @(posedge clk);
  host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_SWAP);
  $display("[%0d] tb: thresholds %0d requested after spectrum %0d", cycle, threshold, index);
endtask

// Storm and overflow vetoes, coalesced interrupts and a slow trigger sink
task automatic test_vetoes();
  int storm_vetoes;
  int overflow_vetoes;
  bit [31:0] vetoes;
  cand_record_t record;

  prepare(254);
  settings.storm_limit = COVER_STORM_LIMIT;
  settings.irq_count = 3;
  settings.irq_time = 20000;
  settings.irq_enable = 1 << IRQ_CAND;
  settings.cand_records = 4;
  settings.delta_t = 2;
  vbc.ready_rate = 0.05;
  apply_reset(8);
  configure_both_banks();

  // A bright pulse, then lower thresholds from the last spectrum of one block and the first
  // spectrum of a later one. The low thresholds open more than eight clusters in a block, a storm
  // veto. The ring of four records drops most records, so no pulse is required to be found.
  add_pulse(search_start + 60, 40, 64, 100.0, 0);
  add_pulse(search_start + 256 + 100, 90, 8, 12.0, 0);

  start_stream();
  fork
    begin
      swap_thresholds_at(search_start + 2 * BLOCK_SPECTRA - 1, COVER_LOW_THRESHOLD);
      swap_thresholds_at(search_start + 4 * BLOCK_SPECTRA, COVER_FLOOD_THRESHOLD);
    end
  join_none
  source.run(0, int'(search_start) + 6 * BLOCK_SPECTRA);
  stop_stream();

  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    if (record.flags[CAND_FLAG_VETO] && record.flags[CAND_FLAG_STORM]) storm_vetoes++;
    if (record.flags[CAND_FLAG_VETO] && record.flags[CAND_FLAG_OVERFLOW]) overflow_vetoes++;
  end
  $display("[%0d] tb: %0d records read, %0d storm and %0d overflow vetoes among them", cycle, records_seen.size(),
           storm_vetoes, overflow_vetoes);
  host.read_counter(EV_VETO, vetoes);
  check(vetoes > 0, "no block was vetoed");
  check(storm_vetoes > 0, "no storm veto was read from the ring");
  check_detections();
  detach_model(1);
endtask

// Answer the time-major read that builds the stage-1 sums of a pulse with SLVERR
//
// The error range is the beat of one channel in the middle subband, in the tile slot that holds the
// pulse there. It opens once stage 1 has finished the block before, so the read that fails is the one
// of the block whose sums carry the pulse. A pulse four blocks later in the same coarse group must be
// found.
task automatic test_s1_read_error();
  chl_error_range range = new();
  int dm = NUM_DMS / 2 + FINE_PER_COARSE / 2;
  int width = 8;
  int subband = NUM_SUBBANDS / 2;
  int channel = subband * SUBBAND_CHANNELS + SUBBAND_CHANNELS / 2;
  int tolerance;
  longint unsigned read_block;
  longint unsigned pulse_index;
  longint unsigned later_index;
  longint unsigned arrival;
  int slot;
  int candidates;
  int faulted;
  int unflagged = 0;
  int checked_records = 0;
  bit [31:0] faults;
  bit known;
  bit read_seen = 0;

  prepare(254);
  apply_reset(8);
  configure();
  tolerance = detection_tolerance(width);

  // Place the pulse's sums in that subband in the middle of a stage-1 block
  read_block = search_start + BLOCK_SPECTRA;
  pulse_index = read_block + BLOCK_SPECTRA / 2 + tables.delta2(subband, dm);
  arrival = pulse_index - tables.delay(channel, dm);
  slot = int'((arrival / TILE_SPECTRA) % settings.tm_tiles);
  later_index = read_block + 4 * BLOCK_SPECTRA + 100;
  range.low = settings.tm_base + longint'(BEAT_BYTES) * (longint'(slot) * NUM_CHANNELS + channel);
  range.high = range.low + BEAT_BYTES - 1;
  range.reads = 1;
  range.remaining = 1;

  // Keep the range shut until the source reaches the block
  range.after = 64'hFFFF_FFFF_FFFF_FFFF;
  u_mem.error_ranges.push_back(range);
  $display("tb: channel %0d of the pulse reaches spectrum %0d, tile slot %0d, read by stage-1 block %0d", channel,
           arrival, slot, read_block);
  add_pulse(pulse_index, dm, width, 20.0, 0);
  add_pulse(later_index, dm + 2, width, 12.0, 1);

  start_stream();
`ifndef CHL_NO_MODEL
  if (model != null) model.keep_flags = 1;
`endif

  // Open the range 64 spectra into the block. Stage 1 has then finished the block before, and the next
  // read of the slot is the one for this block, because the tile it held before lies outside every later
  // window.
  fork
    begin
      while (source.next_index < read_block + 64) @(posedge clk);
      range.after = u_mem.cycle;
      $display("[%0d] tb: time-major read error range open", cycle);
    end
  join_none
  source.run(0, int'((later_index / BLOCK_SPECTRA + 2) * BLOCK_SPECTRA));
  stop_stream();

  // Check the error was taken by the planned read and counted
  $display("[%0d] tb: %0d read beats answered with SLVERR", cycle, u_mem.read_error_beats);
  check(range.remaining == 0, "the time-major read error range was never read");
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_RRESP] && !faults[FAULT_BRESP] && !faults[FAULT_TIMEOUT] && !faults[FAULT_QUARANTINE],
        $sformatf("FAULTS 0x%08h, expected RRESP alone", faults));
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
`ifndef CHL_NO_MODEL
  if (model != null) begin
    foreach (model.blocks[n])
      if (model.blocks[n].index == read_block &&
          model.blocks[n].tm_read_failed.exists((arrival / TILE_SPECTRA) * NUM_CHANNELS + channel))
        read_seen = 1;

    // Check the model flagged the pulse in every DM trial that could hold its candidate
    for (int d = dm - tolerance; d <= dm + tolerance; d++) begin
      for (longint unsigned t = pulse_index; t < pulse_index + width; t++) begin
        bit flagged = model.sample_flagged(t, d, known);
        if (!known || !flagged) unflagged++;
      end
    end

    // Check no record has its peak on a flagged sample
    foreach (records_seen[r]) begin
      cand_record_t record = cand_record_t'(records_seen[r]);
      bit flagged;
      if (record.flags[CAND_FLAG_VETO]) continue;
      flagged = model.sample_flagged(record.peak_index, int'(record.dm), known);
      check(known, $sformatf("record %0d peaks at %0d, in a block the model did not search", record.sequence_number,
                             record.peak_index));
      check(!flagged, $sformatf("record %0d peaks at %0d in DM trial %0d, on a flagged sample",
                                record.sequence_number, record.peak_index, record.dm));
      checked_records++;
    end
  end
`endif
  check(read_seen, $sformatf("the model saw no failed read of tile slot %0d, channel %0d by stage-1 block %0d", slot,
                             channel, read_block));
  $display("tb: %0d samples of the pulse in DM trials %0d to %0d left unflagged, %0d records checked", unflagged,
           dm - tolerance, dm + tolerance, checked_records);
  check(unflagged == 0, $sformatf("%0d samples of the pulse at %0d left unflagged by the failed read", unflagged,
                                  pulse_index));
  candidates = candidates_near(pulse_index, dm, width, faulted);
  check(candidates == 0, $sformatf("%0d candidates for the pulse whose sums failed", candidates));
  check_detections();
  detach_model(1);
endtask

task automatic run_cover_test(string name, output bit known);
  known = 1;
  case (name)
    "memfault": test_memfault();
    "quarantine": test_quarantine();
    "timeouts": test_timeouts();
    "vetoes": test_vetoes();
    "s1_read_error": test_s1_read_error();
    default: known = 0;
  endcase
endtask

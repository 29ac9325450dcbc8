// Top-level tests for cover points the other tests miss

localparam int COVER_STORM_LIMIT = 8;
localparam int COVER_LOW_THRESHOLD = 832;
localparam int COVER_FLOOD_THRESHOLD = 512;

// Fail one write burst on the time-major and stage-1 rings and hold back enough responses to
// quarantine every ID. A failed record write is left out, because the host would read the stale
// slot and the reference model rejects it.
task automatic test_memfault();
  chl_error_range ranges[2];
  longint unsigned block_cycles;
  longint unsigned start;
  bit [31:0] faults;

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

  // Hold back 16 reads and 8 writes past the timeout after the pulses
  u_mem.drop_reads = RD_SLOTS;
  u_mem.drop_writes = WR_SLOTS;
  u_mem.drop_after = start + (search_start / BLOCK_SPECTRA + 2) * block_cycles;
  u_mem.late_cycles = 8000;

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 3 * BLOCK_SPECTRA);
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
  check_detections();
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

task automatic run_cover_test(string name, output bit known);
  known = 1;
  case (name)
    "memfault": test_memfault();
    "quarantine": test_quarantine();
    "timeouts": test_timeouts();
    "vetoes": test_vetoes();
    default: known = 0;
  endcase
endtask

// Top-level tests for waived cover points

localparam int COVER2_RATE_PERCENT = 1;
localparam int COVER2_ZERO_DM_SQ = 64;
localparam int COVER2_OUTAGE_SPECTRA = 140;
localparam int COVER2_QUIET_CYCLES = 6000;
localparam int COVER2_REPLAY_CHANNELS = 56;
localparam int COVER2_REPLAY_SPECTRA = 13;
localparam int COVER2_JUMP_SPECTRA = 10;
localparam int COVER2_JUMPS = 12;
localparam int COVER2_CLAMP_GROUP = 2;
localparam int COVER2_CLAMP_OFFSET = 10;
localparam int COVER2_CLAMP_EXCESS = 64;
localparam int COVER2_CARRY_DELTA_T = 'hFF;
localparam int COVER2_RING_RECORDS = 4;
localparam int COVER2_IRQ_COUNT = 3;
localparam int COVER2_RING_OFFSET = 100;
localparam int COVER2_RING_WIDTH = 4;
localparam real COVER2_RING_SNR = 11.0;
localparam int COVER2_OVERFLOW_WIDTH = 32;
localparam real COVER2_OVERFLOW_SNR = 40.0;

// Build one error range that takes a single burst after the given cycle
function automatic chl_error_range cover2_range(longint unsigned low, longint unsigned high, bit is_read,
                                                 longint unsigned after);
  chl_error_range range = new();
  range.low = low;
  range.high = high;
  range.reads = is_read;
  range.writes = !is_read;
  range.remaining = 1;
  range.after = after;
  return range;
endfunction

// Header faults the other tests leave out: a first channel and a count off the group grid, a count
// of 0, tlast on a header beat and the INVALID flag
task automatic test_headers();
  real rate = COVER2_RATE_PERCENT / 100.0;
  int incomplete;
  int missing;

  prepare(254);
  apply_reset(8);
  configure();
  source.first_error_rate = rate;
  source.count_error_rate = rate;
  source.zero_count_rate = rate;
  source.header_last_rate = rate;
  source.invalid_rate = rate;
  add_pulse(search_start + 100, 40, 8, 12.0, 1);
  add_pulse(search_start + 512 + 80, 100, 4, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 3 * BLOCK_SPECTRA);
  stop_stream();

  // Check every drop reason against the source's own count
  source.delivery_counts(incomplete, missing);
  $display("[%0d] tb: %0d packets sent, %0d range errors, %0d length errors, %0d invalid, %0d incomplete spectra",
           cycle, source.packets_sent, source.range_errors_sent, source.length_errors_sent, source.invalid_sent,
           incomplete);
  check(source.range_errors_sent > 0 && source.length_errors_sent > 0 && source.invalid_sent > 0,
        "the source sent no range error, length error or invalid packet");
  expect_counter(EV_CRC_ERROR, 0);
  expect_counter(EV_BEAM_ERROR, 0);
  expect_counter(EV_RANGE_ERROR, source.range_errors_sent);
  expect_counter(EV_LENGTH_ERROR, source.length_errors_sent);
  expect_counter(EV_PACKETS, source.delivered.num());
  expect_counter(EV_INCOMPLETE, incomplete);
  expect_counter(EV_MISSING, missing);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_RESYNC, 0);
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Answer one time-major and one stage-1 read with DECERR after the pulses have been searched
task automatic test_decerr_reads();
  chl_error_range ranges[2];
  longint unsigned block_cycles;
  longint unsigned fault_start;
  bit [31:0] faults;

  prepare(254);
  apply_reset(8);
  configure();
  u_mem.decode_errors = 1;

  // Fail the reads three blocks after the first searched one
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  fault_start = u_mem.cycle + (search_start / BLOCK_SPECTRA + 3) * block_cycles;
  ranges[0] = cover2_range(settings.tm_base, settings.tm_end(NUM_CHANNELS) - 1, 1, fault_start);
  ranges[1] = cover2_range(settings.s1_base, settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1, 1, fault_start);
  foreach (ranges[i]) u_mem.error_ranges.push_back(ranges[i]);

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 5 * BLOCK_SPECTRA);
  stop_stream();

  // Check both faults were answered and counted per beat
  $display("[%0d] tb: %0d read beats answered with DECERR", cycle, u_mem.read_error_beats);
  foreach (ranges[i]) check(ranges[i].remaining == 0, $sformatf("read error range %0d was never read", i));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_RRESP] && !faults[FAULT_BRESP] && !faults[FAULT_TIMEOUT],
        $sformatf("FAULTS 0x%08h, expected RRESP alone", faults));
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
  expect_counter(EV_BRESP_ERROR, 0);
  check_detections();
  detach_model(1);
endtask

// Answer one write burst on each of the three rings with DECERR, the candidate ring last
task automatic test_decerr_writes();
  chl_error_range ranges[3];
  longint unsigned block_cycles;
  longint unsigned start;
  bit [31:0] faults;

  prepare(254);
  apply_reset(8);
  configure();
  u_mem.decode_errors = 1;

  // Fail one write on the time-major ring in block 2, on the stage-1 ring in block 3 and on the
  // candidate ring for the record of the last pulse
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  start = u_mem.cycle;
  ranges[0] = cover2_range(settings.tm_base, settings.tm_end(NUM_CHANNELS) - 1, 0, start + 2 * block_cycles);
  ranges[1] = cover2_range(settings.s1_base, settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1, 0,
                           start + 3 * block_cycles);
  ranges[2] = cover2_range(settings.cand_base, settings.cand_base + longint'(settings.cand_records) * 32 - 1, 0,
                           start + (search_start / BLOCK_SPECTRA + 3) * block_cycles);
  foreach (ranges[i]) u_mem.error_ranges.push_back(ranges[i]);

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);
  add_pulse(search_start + 768 + 90, 60, 8, 12.0, 0);

  start_stream();
  source.run(0, int'(search_start) + 4 * BLOCK_SPECTRA);
  stop_stream();

  // Check every failed burst was counted
  $display("[%0d] tb: %0d write bursts answered with DECERR", cycle, u_mem.write_error_bursts);
  foreach (ranges[i]) check(ranges[i].remaining == 0, $sformatf("write error range %0d was never written", i));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_BRESP] && !faults[FAULT_RRESP] && !faults[FAULT_TIMEOUT],
        $sformatf("FAULTS 0x%08h, expected BRESP alone", faults));
  expect_counter(EV_BRESP_ERROR, u_mem.write_error_bursts);
  check_detections();
  detach_model(1);
endtask

// Enable while packets arrive, an input outage without the pacing clock, zero-DM masking of
// impulse spectra and a disable after the source has stopped
task automatic test_unpaced();
  longint unsigned total;
  longint unsigned masked;
  bit [31:0] value;

  prepare(254);
  settings.spectrum_period = 0;
  settings.zero_dm_sq = COVER2_ZERO_DM_SQ;
  apply_reset(8);
  configure();

  // Keep impulses under the clip level, because a clipped sample adds nothing to the zero-DM sum
  source.impulse_rate = 0.01;
  source.impulse_level = 3.0;
  source.add_gap(search_start + 200, COVER2_OUTAGE_SPECTRA);
  add_pulse(search_start + 100, 40, 8, 12.0, 1);
  add_pulse(search_start + 768 + 80, 100, 4, 12.0, 1);
  total = search_start + 4 * BLOCK_SPECTRA;

  // Start the source first and enable between two spectra
  attach_model();
  host.stop = 0;
  fork
    host.run_service();
  join_none
  fork
    source.run(0, int'(total));
  join_none
  while (source.next_index < 4) @(posedge clk);
  host.set_enable(1);
  $display("[%0d] tb: stream enabled while packets arrive", cycle);
  while (source.next_index < total) @(posedge clk);
  repeat (COVER2_QUIET_CYCLES) @(posedge clk);
  stop_stream();

  // Check the fills of the outage and the masked spectra against the model
  $display("[%0d] tb: %0d impulse spectra sent", cycle, source.impulse_spectra);
  check(source.impulse_spectra > 0, "the source sent no impulse spectrum");
  host.read_counter(EV_ZERO_DM, value);
  masked = value;
  check(masked > 0, "no spectrum was masked by the zero-DM test");
  host.read_counter(EV_MISSING, value);
  check(value >= COVER2_OUTAGE_SPECTRA, $sformatf("MISSING %0d, below the %0d spectra of the outage", value,
                                                  COVER2_OUTAGE_SPECTRA));
`ifndef CHL_NO_MODEL
  expect_counter(EV_ZERO_DM, model.counter("ZERO_DM"));
  expect_counter(EV_MISSING, model.counter("MISSING"));
  expect_counter(EV_INCOMPLETE, model.counter("INCOMPLETE"));
`endif
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_RESYNC, 0);
  expect_counter(EV_STALE, 0);
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Replay old spectra for a stale run one packet longer than STALE_LIMIT, which restarts the stream
// at the replayed block, and then resume live, which jumps at once because that block has
// released nothing
task automatic test_stale_run();
  longint unsigned live_end;
  longint unsigned resume;
  int packets_before;
  int replayed;

  prepare(254);
  apply_reset(8);
  configure();
  live_end = search_start + 2 * BLOCK_SPECTRA;
  resume = ((live_end + settings.resync_limit) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;
  add_pulse(search_start + 100, 40, 8, 12.0, 1);
  add_pulse(resume + search_start + 90, 80, 8, 12.0, 1);

  start_stream();
  source.run(0, int'(live_end));

  // Split a spectrum into five packets, so 13 spectra make 65 packets
  packets_before = source.packets_sent;
  source.packet_channels = COVER2_REPLAY_CHANNELS;
  $display("[%0d] tb: replaying spectra 0 to %0d", cycle, COVER2_REPLAY_SPECTRA - 1);
  source.run(0, COVER2_REPLAY_SPECTRA);
  replayed = source.packets_sent - packets_before;
  source.packet_channels = 128;
  check(replayed == settings.stale_limit + 1, $sformatf("%0d packets replayed, expected %0d", replayed,
                                                       settings.stale_limit + 1));

  $display("[%0d] tb: resuming at spectrum %0d", cycle, resume);
  source.run(resume, int'(search_start) + 2 * BLOCK_SPECTRA);
  stop_stream();

  // Two restarts, the stale run counted whole
  expect_counter(EV_RESYNC, 2);
  expect_counter(EV_STALE, settings.stale_limit + 1);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_DUPLICATE, 0);
`ifndef CHL_NO_MODEL
  expect_counter(EV_MISSING, model.counter("MISSING"));
  expect_counter(EV_INCOMPLETE, model.counter("INCOMPLETE"));
  expect_counter(EV_RESYNC, model.counter("RESYNC"));
  expect_counter(EV_STALE, model.counter("STALE"));
`endif
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Cut the input for ten spectra at a time while packets are lost, so the first packet after a gap
// can land in the slot of an incomplete spectrum that the head still holds. The run goes without
// the reference model, which releases spectra at once and so never sees a slot held during the
// release.
task automatic test_overflow();
  bit [31:0] admitted;
  bit [31:0] overflows;
  bit [31:0] stale;
  bit [31:0] duplicates;
  bit [31:0] missing;

  prepare(254);
  apply_reset(8);
  configure();
  source.loss_rate = 0.05;
  for (int k = 0; k < COVER2_JUMPS; k++) source.add_gap(search_start + 256 + 20 + 64 * k, COVER2_JUMP_SPECTRA);
  add_pulse(search_start + 60, 40, 8, 12.0, 1);

  host.stop = 0;
  fork
    host.run_service();
  join_none
  host.set_enable(1);
  $display("[%0d] tb: stream enabled without the reference model", cycle);
  source.run(0, int'(search_start) + 4 * BLOCK_SPECTRA);
  stop_stream();

  // Every packet sent is admitted, stale, a duplicate or an overflow
  host.read_counter(EV_PACKETS, admitted);
  host.read_counter(EV_OVERFLOW, overflows);
  host.read_counter(EV_STALE, stale);
  host.read_counter(EV_DUPLICATE, duplicates);
  host.read_counter(EV_MISSING, missing);
  $display("[%0d] tb: %0d packets sent, %0d lost, PACKETS %0d, OVERFLOW %0d, STALE %0d, DUPLICATE %0d", cycle,
           source.packets_sent, source.packets_lost, admitted, overflows, stale, duplicates);
  check(overflows > 0, "no packet overflowed the reorder window");
  check(admitted + overflows + stale + duplicates == source.packets_sent, $sformatf(
        "%0d packets sent, %0d counted", source.packets_sent, admitted + overflows + stale + duplicates));
  check(missing >= COVER2_JUMPS * COVER2_JUMP_SPECTRA, $sformatf("MISSING %0d below the %0d spectra cut", missing,
                                                                 COVER2_JUMPS * COVER2_JUMP_SPECTRA));
  expect_counter(EV_RESYNC, 0);
  expect_counter(EV_CRC_ERROR, 0);
  expect_counter(EV_LENGTH_ERROR, 0);
  check_detections();
endtask

// Reset while a read burst is open, so its response comes back as a stray, then run again
task automatic test_reset_read();
  bit [31:0] value;
  bit [31:0] strays;
  int reads_open;
  longint unsigned restart_index;

  prepare(254);
  apply_reset(8);
  configure();
  u_mem.keep_across_reset = 1;
  start_stream();

  // Wait for a stage-1 or stage-2 read in the second block
  fork
    source.run(0, 4 * BLOCK_SPECTRA);
  join_none
  while (source.next_index < BLOCK_SPECTRA + BLOCK_SPECTRA / 2) @(posedge clk);
  for (int i = 0; i < 200_000 && u_mem.reads.size() == 0; i++) @(posedge clk);
  reads_open = u_mem.reads.size();
  check(reads_open > 0, "no read burst open before the reset");
  $display("[%0d] tb: reset at spectrum %0d with %0d reads open", cycle, source.next_index, reads_open);
  host.stop = 1;
  while (host.busy) @(posedge clk);
  detach_model(0);
  rst_n <= 1'b0;
  source.abort = 1;
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  host.reset_state();

  // Check every open burst came back as a counted stray
  repeat (300) @(posedge clk);
  $display("[%0d] tb: %0d stray responses sent after reset", cycle, u_mem.strays_sent);
  check(u_mem.stray_reads == 0 && u_mem.stray_writes == 0, "strays still to send 300 cycles after reset");
  check(u_mem.strays_sent >= reads_open, $sformatf("%0d strays for %0d open reads", u_mem.strays_sent, reads_open));
  host.read_counter(EV_STRAY, strays);
  check(strays == u_mem.strays_sent, $sformatf("STRAY counter %0d for %0d strays", strays, u_mem.strays_sent));
  host.read_ok(REG_FAULTS, value);
  check(value[FAULT_STRAY], $sformatf("FAULTS 0x%08h after strays", value));
  host.expect_read(REG_STATUS, 32'h1, 32'hF);
  expect_counter(EV_PACKETS, 0);
  while (source_bus.tvalid) @(posedge clk);

  // Run again from a fresh source
  u_mem.keep_across_reset = 0;
  source = new(source_bus, tables, longint'(seed) * 17 + 6);
  source.period = source_period;
`ifndef CHL_NO_MODEL
  if (dump != null) source.dump = dump;
`endif
  records_seen.delete();
  expected_index.delete();
  expected_dm.delete();
  expected_width.delete();
  triggers_seen = 0;
  restart_index = 64'h2_0000;
  configure();
  add_pulse(restart_index + search_start + 100, 50, 8, 12.0, 1);
  start_stream();
  source.run(restart_index, int'(search_start) + 2 * BLOCK_SPECTRA);
  stop_stream();
  check_delivery(0);
  check_detections();
  detach_model(1);
endtask

// Fill every cluster slot and then the candidate ring
//
// With DELTA_DM at 0 each DM trial of a pulse opens a cluster of its own. With DELTA_T at its largest every cluster
// reaches the block end, so it is carried and keeps its slot for the rest of the scan. A wide pulse over more than 32
// trials then leaves no free slot and vetoes its block for overflow. A narrow pulse two blocks before it gives a few
// carried clusters, which the block after it releases together, past IRQ_COUNT and past the free slots of the ring.
task automatic test_clusters();
  bit [31:0] vetoes;
  bit [31:0] ring_full;
  bit [31:0] released;
  int overflow_vetoes;
  longint unsigned ring_index;
  longint unsigned overflow_index;
  cand_record_t record;

  prepare(254);
  settings.delta_dm = 0;
  settings.delta_t = COVER2_CARRY_DELTA_T;
  settings.cand_records = COVER2_RING_RECORDS;
  settings.irq_count = COVER2_IRQ_COUNT;
  settings.irq_time = 0;
  apply_reset(8);
  configure();

  // Keep the wide pulse's sweep ahead of it in the lower trials inside its own block
  ring_index = search_start + COVER2_RING_OFFSET;
  overflow_index = search_start + 2 * BLOCK_SPECTRA + tables.max_delay(NUM_DMS / 2) + COVER2_RING_OFFSET / 4;
  add_pulse(ring_index, NUM_DMS / 2, COVER2_RING_WIDTH, COVER2_RING_SNR, 0);
  add_pulse(overflow_index, NUM_DMS / 2, COVER2_OVERFLOW_WIDTH, COVER2_OVERFLOW_SNR, 0);

  start_stream();
  source.run(0, int'(search_start) + 4 * BLOCK_SPECTRA);
  stop_stream();

  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    if (record.flags[CAND_FLAG_VETO] && record.flags[CAND_FLAG_OVERFLOW]) overflow_vetoes++;
  end
  host.read_counter(EV_VETO, vetoes);
  host.read_counter(EV_RING_FULL, ring_full);
  host.read_counter(EV_CANDIDATES, released);
  $display("[%0d] tb: %0d records read, %0d overflow vetoes, VETO %0d, CANDIDATES %0d, RING_FULL %0d", cycle,
           records_seen.size(), overflow_vetoes, vetoes, released, ring_full);
  check(overflow_vetoes > 0, "no overflow veto was read from the ring");
  check(vetoes >= overflow_vetoes, $sformatf("VETO %0d below the %0d overflow vetoes read", vetoes, overflow_vetoes));
  check(ring_full > 0, "no record was dropped for a full ring");
  check(released == records_seen.size() + ring_full, $sformatf(
        "CANDIDATES %0d for %0d records read and %0d dropped", released, records_seen.size(), ring_full));
  check(host.irq_seen[IRQ_CAND], "IRQ_STATUS.CAND never seen");
  check_detections();
  detach_model(1);
endtask

// Close one cluster per DM trial, so a pulse makes a record for each of its trials, and hold the
// trigger sink off until the trigger FIFO has dropped records
task automatic test_trigger_full();
  bit [31:0] drops;
  bit [31:0] ring_full;
  longint unsigned issued;

  // Lift the storm limit, because every DM trial of a pulse now opens a cluster of its own
  prepare(254);
  settings.delta_dm = 0;
  settings.storm_limit = 16'hFFFF;
  apply_reset(8);
  configure();
  vbc.ready_rate = 0.0;
  add_pulse(search_start + 100, 60, 4, 12.0, 0);
  add_pulse(search_start + 256 + 100, 100, 4, 12.0, 0);

  start_stream();
  source.run(0, int'(search_start) + 5 * BLOCK_SPECTRA);
  vbc.ready_rate = 1.0;
  $display("[%0d] tb: trigger sink ready again", cycle);
  stop_stream();

  // Every sequence number is read from the ring or dropped for a full ring
  host.read_counter(EV_TRIGGER_DROP, drops);
  host.read_counter(EV_RING_FULL, ring_full);
  issued = records_seen.size() + ring_full;
  $display("[%0d] tb: %0d records issued, %0d triggers, TRIGGER_DROP %0d, RING_FULL %0d", cycle, issued,
           triggers_seen, drops, ring_full);
  check(drops > 0, "the trigger FIFO dropped no record");
  expect_counter(EV_TRIGGER_DROP, issued - triggers_seen);
  check_detections();
  detach_model(1);
endtask

// Raise one fine DM above the top of its group, so stage 2 clamps it in every block, then swap
// while the last spectrum of a block is still incomplete and swap K1 alone
task automatic test_tables();
  chl_tables k1_set;
  longint unsigned base;
  longint unsigned last_index;
  longint unsigned k1_block;
  bit [31:0] faults;
  bit [31:0] clamps;
  bit reached;
  int group_top;

  prepare(254);
  group_top = FINE_PER_COARSE * COVER2_CLAMP_GROUP + FINE_PER_COARSE - 1;
  tables.dmf[group_top - COVER2_CLAMP_OFFSET] = tables.dmf[group_top] + COVER2_CLAMP_EXCESS;
  apply_reset(8);
  configure_both_banks();
  base = search_start;

  // Cut the last spectrum of a block, so the head waits on it
  last_index = base + 2 * BLOCK_SPECTRA - 1;
  source.add_gap(last_index, 1);

  // Scale K1 alone, which starts the history without a flush
  k1_set = tables.copy();
  foreach (k1_set.k1[c]) k1_set.k1[c] = tables.k1[c] * 3 / 4;
  k1_block = base + 3 * BLOCK_SPECTRA;
  add_pulse(base + 100, 80, 4, 12.0, 1);
  source.tables = k1_set;
  add_pulse(k1_block + BLOCK_SPECTRA + search_start + 100, 60, 8, 12.0, 1);

  start_stream();
  fork
    source.run(0, int'(k1_block + BLOCK_SPECTRA + search_start) + 2 * BLOCK_SPECTRA);
    begin
      // Swap the same thresholds once the spectrum after the cut one has been sent
      host.wait_status(STATUS_SWAP_BUSY, 1'b0, 100_000, reached);
      check(reached, "SWAP_BUSY still set before the swap at the last spectrum");
      host.load_table(tables, TBL_THRESH);
      while (source.next_index <= last_index + 1) @(posedge clk);
      host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_SWAP);
      swap_target_bank = 1 - active_bank;
      $display("[%0d] tb: swap requested while spectrum %0d is incomplete", cycle, last_index);
      finish_swap("the same thresholds");
      request_swap(k1_set, k1_block, "K1");
      finish_swap("K1");
    end
  join
  stop_stream();

  // Stage 2 counts every block once
  host.read_ok(REG_FAULTS, faults);
  host.read_counter(EV_TABLE_CLAMP, clamps);
  $display("[%0d] tb: FAULTS 0x%08h, TABLE_CLAMP %0d", cycle, faults, clamps);
  check(faults[FAULT_TABLE] && !faults[FAULT_RRESP] && !faults[FAULT_BRESP], $sformatf(
        "FAULTS 0x%08h, expected TABLE alone", faults));
`ifndef CHL_NO_MODEL
  expect_counter(EV_TABLE_CLAMP, model.counter("BLOCKS"));
`endif
  check(clamps > 0, "no block counted in TABLE_CLAMP");
  expect_counter(EV_VETO, 0);
  compare_ingest_counters();
  check_detections();
  detach_model(1);
endtask

// Start a fresh source and clear what the last run saw
task automatic renew_source(longint unsigned salt);
  source = new(source_bus, tables, longint'(seed) * 19 + salt);
  source.period = source_period;
`ifndef CHL_NO_MODEL
  if (dump != null) source.dump = dump;
`endif
  records_seen.delete();
  expected_index.delete();
  expected_dm.delete();
  expected_width.delete();
  triggers_seen = 0;
endtask

// Reset for the given number of clock edges while packets and bursts are in flight
task automatic reset_in_traffic(int edges, longint unsigned first_index);
  bit [31:0] value;
  bit [31:0] strays;
  int strays_before;
  int reset_edges;
  bit stalled;

  configure();
  u_mem.keep_across_reset = 1;
  start_stream();
  fork
    source.run(first_index, 4 * BLOCK_SPECTRA);
  join_none

  // Wait past the first block, then for a packet beat and a held AXI request
  while (source.next_index < first_index + BLOCK_SPECTRA + BLOCK_SPECTRA / 2) @(posedge clk);
  host.stop = 1;
  while (host.busy) @(posedge clk);
  for (int i = 0; i < 20_000 && !stalled; i++) begin
    @(negedge clk);
    stalled = source_bus.tvalid && (m_axi_arvalid && !m_axi_arready || m_axi_awvalid && !m_axi_awready ||
                                    m_axi_wvalid && !m_axi_wready);
  end
  check(stalled, "no AXI request held while a packet was sent");
  detach_model(0);
  strays_before = u_mem.strays_sent;
  $display("[%0d] tb: reset of %0d edges at spectrum %0d, %0d reads and %0d writes open", cycle, edges,
           source.next_index, u_mem.reads.size(), u_mem.writes.size() + u_mem.write_addresses.size());

  // Pulse the reset from the falling edge, so that exactly this many rising edges see it
  source.abort = 1;
  fork
    apply_reset(edges);
    repeat (edges + 2) begin
      @(posedge clk);
      if (!rst_n) reset_edges++;
    end
  join
  check(reset_edges == edges, $sformatf("reset seen at %0d rising edges, expected %0d", reset_edges, edges));
  host.reset_state();

  // Check the short reset cleared the design and every open burst came back as a stray
  repeat (300) @(posedge clk);
  check(u_mem.stray_reads == 0 && u_mem.stray_writes == 0, "strays still to send 300 cycles after reset");
  $display("[%0d] tb: %0d stray responses sent after reset", cycle, u_mem.strays_sent - strays_before);
  host.read_counter(EV_STRAY, strays);
  check(strays == u_mem.strays_sent - strays_before, $sformatf("STRAY counter %0d for %0d strays", strays,
                                                               u_mem.strays_sent - strays_before));
  host.read_ok(REG_FAULTS, value);
  check(value[FAULT_STRAY] == (strays > 0), $sformatf("FAULTS 0x%08h after %0d strays", value, strays));
  host.expect_read(REG_STATUS, 32'h1, 32'hF);
  host.expect_read(REG_CTRL, 32'h0, 32'h7);
  host.expect_read(REG_CAND_WRITE_INDEX, 32'h0, 32'hFFFF);
  host.expect_read(REG_CAND_SEQUENCE, 32'h0);
  expect_counter(EV_PACKETS, 0);
  while (source_bus.tvalid) @(posedge clk);
  u_mem.keep_across_reset = 0;
endtask

// Resets of one and two clock edges in mid-traffic, then a clean run to a candidate
task automatic test_reset_pulse();
  longint unsigned restart_index;

  prepare(254);
  apply_reset(8);
  reset_in_traffic(1, 0);
  renew_source(1);
  reset_in_traffic(2, 64'h1_0000);
  renew_source(2);

  restart_index = 64'h2_0000;
  configure();
  add_pulse(restart_index + search_start + 100, 40, 8, 12.0, 1);
  start_stream();
  source.run(restart_index, int'(search_start) + 2 * BLOCK_SPECTRA);
  stop_stream();
  check_delivery(0);
  check_detections();
  detach_model(1);
endtask

task automatic run_cover2_test(string name, output bit known);
  known = 1;
  case (name)
    "headers": test_headers();
    "decerr_reads": test_decerr_reads();
    "decerr_writes": test_decerr_writes();
    "unpaced": test_unpaced();
    "stale_run": test_stale_run();
    "overflow": test_overflow();
    "reset_read": test_reset_read();
    "reset_pulse": test_reset_pulse();
    "clusters": test_clusters();
    "trigger_full": test_trigger_full();
    "tables": test_tables();
    default: known = 0;
  endcase
endtask

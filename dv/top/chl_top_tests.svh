// Top-level tests

int source_period;
longint unsigned search_start;
longint unsigned expected_index[$];
int expected_dm[$];
int expected_width[$];

// Rings, tables and pacing shared by the stream tests
task automatic prepare(int max_sweep);
  string table_path;

  // Use the smallest time-major ring that sustains the full rate, so it wraps often
  settings.tm_tiles = 32;
  settings.s1_blocks = S1_MIN_RING_BLOCKS;
  settings.cand_records = 16;
  settings.place_rings(NUM_CHANNELS, NUM_COARSE);
  settings.irq_enable = (1 << IRQ_CAND) | (1 << IRQ_FAULT) | (1 << IRQ_VETO);

  if ($value$plusargs("tables=%s", table_path)) begin
    check(tables.load(table_path), $sformatf("cannot read the table file %s", table_path));
    $display("tb: tables from %s", table_path);
  end else begin
    tables.make_default(max_sweep);
    $display("tb: generated tables, largest sweep %0d samples", max_sweep);
  end

  // Hits need a whole unflagged block before the one searched
  search_start = ((DELAY1_MAX + tables.max_delay(NUM_DMS - 1) + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;

  // Withhold half the trigger ready cycles
  vbc.ready_rate = 0.5;

  // Scale the 32.768 us spectrum time to the channel count
  source_period = FULL_RATE_PERIOD * NUM_CHANNELS / MAX_CHANNELS;
  void'($value$plusargs("period=%d", source_period));
  source.period = source_period;
  u_mem.latency_min = 32;
  u_mem.latency_max = 128;
  u_mem.withhold_percent = 50;
endtask

task automatic configure();
  host.reset_state();
  host.program_registers(settings);
  host.load_tables(tables);
  host.swap_tables();
  $display("[%0d] tb: registers and tables loaded", cycle);
endtask

// Send the noise blocks ahead of the block before the first block searched faster than real time, then the
// rest at the test's own period
//
// Those blocks carry no pulse and only fill the statistics and the sweep history, which do not depend on
// the period. The normalizer keeps up with 140 cycles per spectrum at the reduced size only, and a period
// given by plusarg holds for the whole run.
localparam int LEAD_IN_PERIOD = 140;

task automatic run_lead_in_fast(longint unsigned first, int count, longint unsigned searched);
  int lead_in = int'(searched - first) - BLOCK_SPECTRA;
  int period = source.period;

  if (NUM_CHANNELS > 256 || $test$plusargs("period=") || lead_in <= 0) begin
    source.run(first, count);
    return;
  end
  source.period = LEAD_IN_PERIOD;
  source.run(first, lead_in);
  source.period = period;
  $display("[%0d] tb: %0d lead-in spectra sent at %0d cycles per spectrum", cycle, lead_in, LEAD_IN_PERIOD);
  source.run(first + lead_in, count - lead_in);
endtask

task automatic start_stream();
  attach_model();
  host.stop = 0;
  fork
    host.run_service();
  join_none
  host.set_enable(1);
  $display("[%0d] tb: stream enabled", cycle);
endtask

task automatic stop_stream();
  bit reached;

  host.set_enable(0);
  $display("[%0d] tb: stream disabled, draining", cycle);
  host.wait_status(STATUS_IDLE, 1'b1, 200_000, reached);
  check(reached, "STATUS.IDLE not set after disable");
  host.service();
  repeat (2000) @(posedge clk);
  host.service();
  $display("[%0d] tb: idle, %0d records read, %0d triggers", cycle, records_seen.size(), triggers_seen);
endtask

// Set the amplitude for the S/N at the pulse's own DM and width
task automatic add_pulse(longint unsigned index, int dm, int width, real snr, bit expected);
  real amplitude = snr * source.sigma[0] / $sqrt(real'(NUM_CHANNELS * width));

  source.add_pulse(index, dm, width, amplitude);
  $display("tb: pulse at %0d, DM trial %0d, width %0d, S/N %0.1f, %0.2f per sample", index, dm, width, snr, amplitude);
  if (expected) begin
    expected_index.push_back(index);
    expected_dm.push_back(dm);
    expected_width.push_back(width);
  end
endtask

task automatic expect_counter(event_e k, longint unsigned expected);
  bit [31:0] value;
  host.read_counter(k, value);
  check(value == expected, $sformatf("counter %s: expected %0d, seen %0d", k.name(), expected, value));
endtask

// Compare the ingest counters with the model's own count
//
// DUPLICATE and STALE are left out: a repeated packet that arrives while its complete spectrum is being
// released can count as either, and only their sum is fixed.
task automatic compare_ingest_counters();
`ifndef CHL_NO_MODEL
  event_e names[$] = '{EV_CRC_ERROR, EV_BEAM_ERROR, EV_RANGE_ERROR, EV_LENGTH_ERROR, EV_PACKETS};
  if (model == null) return;
  foreach (names[i]) expect_counter(names[i], model.counter(names[i].name().substr(3, names[i].name().len() - 1)));
`endif
endtask

// Every expected pulse needs a candidate near its DM and arrival
//
// The DM may be off by the trials whose extra sweep stays within half the pulse width, because noise
// picks the peak among them.
task automatic check_detections();
  cand_record_t record;
  int sweep = tables.max_delay(NUM_DMS - 1);

  foreach (expected_index[p]) begin
    bit found = 0;
    int tolerance = 2 + expected_width[p] * (NUM_DMS - 1) / (2 * sweep);
    foreach (records_seen[r]) begin
      record = cand_record_t'(records_seen[r]);
      if (!record.flags[CAND_FLAG_VETO] && int'(record.dm) >= expected_dm[p] - tolerance &&
          int'(record.dm) <= expected_dm[p] + tolerance && record.peak_index + expected_width[p] >= expected_index[p] &&
          record.peak_index <= expected_index[p] + 2 * expected_width[p])
        found = 1;
    end
    check(found, $sformatf("no candidate for the pulse at %0d, DM trial %0d, width %0d", expected_index[p],
                           expected_dm[p], expected_width[p]));
  end

  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    $display("tb: record %0d: peak %0d, DM trial %0d, width %0d, flags 0x%02h, S/N %0.2f, %0d hits, DM %0d to %0d",
             record.sequence_number, record.peak_index, record.dm, record.width, record.flags,
             real'(record.snr) / 256.0, record.hits, record.dm_low, record.dm_high);
  end
endtask

// Spectrum accounting of a clean run
task automatic check_delivery(int gap_spectra);
  int incomplete;
  int missing;

  source.delivery_counts(incomplete, missing);
  $display("[%0d] tb: source sent %0d packets, lost %0d, %0d repeats, %0d incomplete and %0d missing spectra", cycle,
           source.packets_sent, source.packets_lost, source.duplicates_sent, incomplete, missing);
  check(missing >= gap_spectra, "gap spectra were delivered");
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_PACKETS, source.delivered.num());
  expect_counter(EV_INCOMPLETE, incomplete);
  expect_counter(EV_MISSING, missing);
  expect_counter(EV_RESYNC, 0);
  expect_counter(EV_CRC_ERROR, 0);
  expect_counter(EV_LENGTH_ERROR, 0);
  compare_ingest_counters();
endtask

task automatic test_smoke();
  prepare(254);

  // Make the host ring wrap
  settings.cand_records = 4;
  apply_reset(8);
  configure();

  add_pulse(search_start + 100, 20, 4, 12.0, 1);
  add_pulse(search_start + 256 + 110, 90, 16, 12.0, 1);
  add_pulse(search_start + 512 + 60, 120, 8, 12.0, 1);
  add_pulse(search_start + 512 + 190, 50, 1, 12.0, 1);

  start_stream();
  run_lead_in_fast(0, int'(search_start) + 3 * BLOCK_SPECTRA, search_start);
  stop_stream();

  check_delivery(0);
  expect_counter(EV_DUPLICATE, 0);
  expect_counter(EV_STALE, 0);
  check_detections();
  check(triggers_seen == records_seen.size(), $sformatf("%0d triggers for %0d records", triggers_seen,
                                                       records_seen.size()));
  detach_model(1);
endtask

task automatic test_impair();
  bit [31:0] duplicates;
  bit [31:0] stale;

  prepare(254);
  apply_reset(8);
  configure();

  source.packet_channels = 128;
  source.reorder_depth = 4;
  source.duplicate_rate = 0.005;
  source.loss_rate = 0.01;

  // Narrowband tones in 5% of the channels and a few saturated samples
  for (int c = 7; c < NUM_CHANNELS; c += 20) source.rfi_channels.push_back(c);
  source.saturate_rate = 0.001;
  if ($test$plusargs("impulses")) source.impulse_rate = 0.01;
  add_pulse(search_start + 100, 40, 8, 12.0, 1);
  add_pulse(search_start + 512 + 80, 100, 4, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 3 * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  host.read_counter(EV_DUPLICATE, duplicates);
  host.read_counter(EV_STALE, stale);
  check(duplicates + stale == source.duplicates_sent, $sformatf(
        "%0d repeated packets sent, DUPLICATE %0d and STALE %0d", source.duplicates_sent, duplicates, stale));
  check_detections();
  detach_model(1);
endtask

task automatic test_gap();
  longint unsigned gap_first;

  prepare(254);
  settings.spectrum_period = source_period + source_period / 16;
  apply_reset(8);
  configure();

  // Cut 64 spectra out of the middle of a wide pulse
  gap_first = search_start + 100;
  source.add_gap(gap_first, 64);
  add_pulse(gap_first + 16, 60, 32, 12.0, 0);
  add_pulse(search_start + 512 + 90, 30, 8, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 3 * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(64);
  check_detections();
  detach_model(1);
endtask

task automatic test_reset();
  bit [31:0] value;
  bit [31:0] strays;
  longint unsigned restart_index;

  prepare(254);
  apply_reset(8);
  configure();
  u_mem.keep_across_reset = 1;
  start_stream();

  // Reset in the middle of a packet, with bursts open
  fork
    source.run(0, 4 * BLOCK_SPECTRA);
  join_none
  while (source.next_index < BLOCK_SPECTRA + BLOCK_SPECTRA / 2) @(posedge clk);
  @(source_bus.cb);
  for (int i = 0; i < 20_000; i++) begin
    if (source_bus.cb.tvalid && u_mem.reads.size() + u_mem.writes.size() > 0) break;
    @(source_bus.cb);
  end
  $display("[%0d] tb: reset in mid-traffic at spectrum %0d, %0d reads and %0d writes open", cycle, source.next_index,
           u_mem.reads.size(), u_mem.writes.size() + u_mem.write_addresses.size());
  host.stop = 1;
  while (host.busy) @(posedge clk);
  detach_model(0);
  rst_n <= 1'b0;
  source.abort = 1;
  repeat (8) @(apb_bus.cb);

  // Start an access in the first cycle after reset, which completes after one wait state
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b0;
  apb_bus.paddr <= REG_ID;
  @(apb_bus.cb);
  rst_n <= 1'b1;
  apb_bus.penable <= 1'b1;
  @(apb_bus.cb);
  check(apb_bus.cb.pready === 1'b0, "APB access completed in the first cycle after reset, where it is taken");
  @(apb_bus.cb);
  check(apb_bus.cb.pready === 1'b1, "APB access taken after reset not completed in the next cycle");

  // Hold the transfer until it completes, so a late PREADY is seen as one error only
  for (int i = 0; i < 16 && apb_bus.cb.pready !== 1'b1; i++) @(apb_bus.cb);
  check(apb_bus.cb.prdata === 32'h4348_4C31, $sformatf("ID read 0x%08h in the first access after reset",
                                                       apb_bus.cb.prdata));
  apb_bus.psel <= 1'b0;
  apb_bus.penable <= 1'b0;
  host.reset_state();

  // Strays come back and are counted
  repeat (300) @(posedge clk);
  $display("[%0d] tb: %0d stray responses sent after reset", cycle, u_mem.strays_sent);
  check(u_mem.strays_sent > 0, "no burst was open at reset");
  host.read_counter(EV_STRAY, strays);
  check(strays == u_mem.strays_sent, $sformatf("STRAY counter %0d for %0d strays", strays, u_mem.strays_sent));
  host.read_ok(REG_FAULTS, value);
  check(value[FAULT_STRAY] == (u_mem.strays_sent > 0), $sformatf("FAULTS 0x%08h after strays", value));
  host.expect_read(REG_STATUS, 32'h1, 32'hF);
  host.expect_read(REG_CTRL, 32'h0, 32'h7);
  host.expect_read(REG_CAND_WRITE_INDEX, 32'h0, 32'hFFFF);
  host.expect_read(REG_CAND_SEQUENCE, 32'h0);
  expect_counter(EV_PACKETS, 0);
  while (source_bus.tvalid) @(posedge clk);

  // Run again from a fresh source
  u_mem.keep_across_reset = 0;
  source = new(source_bus, tables, longint'(seed) * 13 + 5);
  source.period = source_period;
`ifndef CHL_NO_MODEL
  if (dump != null) source.dump = dump;
`endif
  records_seen.delete();
  expected_index.delete();
  expected_dm.delete();
  expected_width.delete();
  triggers_seen = 0;
  restart_index = 64'h1_0000;
  configure();
  add_pulse(restart_index + search_start + 100, 70, 8, 12.0, 1);
  add_pulse(restart_index + search_start + 512 + 80, 10, 2, 12.0, 1);
  start_stream();
  source.run(restart_index, int'(search_start) + 3 * BLOCK_SPECTRA);
  stop_stream();
  check_delivery(0);
  check_detections();
  detach_model(1);
endtask

task automatic test_errors();
  chl_error_range range = new();
  longint unsigned block_cycles;
  bit [31:0] faults;
  bit [31:0] value;

  prepare(254);
  settings.mem_timeout = 3000;
  settings.irq_enable = settings.irq_enable | (1 << IRQ_FAULT);
  apply_reset(8);
  configure();

  // SLVERR on one stage-1 ring read during block 3, then one lost read during block 4
  block_cycles = longint'(BLOCK_SPECTRA) * source_period;
  range.low = settings.s1_base;
  range.high = settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1;
  range.reads = 1;
  range.remaining = 1;
  range.after = u_mem.cycle + 3 * block_cycles;
  u_mem.error_ranges.push_back(range);
  u_mem.drop_reads = 1;
  u_mem.drop_after = u_mem.cycle + 4 * block_cycles;
  u_mem.late_cycles = 8000;

  add_pulse(search_start + 256 + 90, 60, 8, 12.0, 1);
  add_pulse(search_start + 512 + 100, 25, 4, 12.0, 1);

  start_stream();
  source.run(0, int'(search_start) + 3 * BLOCK_SPECTRA);
  stop_stream();

  $display("[%0d] tb: %0d error beats and %0d held-back reads from memory", cycle, u_mem.read_error_beats,
           u_mem.dropped_reads);
  check(u_mem.read_error_beats > 0, "the SLVERR range was never read");
  check(u_mem.dropped_reads == 1, "no read was held back");
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_RRESP], $sformatf("FAULTS.RRESP not set (0x%08h)", faults));
  check(faults[FAULT_TIMEOUT], $sformatf("FAULTS.TIMEOUT not set (0x%08h)", faults));
  check(!faults[FAULT_BRESP] && !faults[FAULT_QUARANTINE], $sformatf("unexpected faults 0x%08h", faults));
  check(host.irq_seen[IRQ_FAULT], "IRQ_STATUS.FAULT never seen");
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
  expect_counter(EV_TIMEOUT, 1);
  expect_counter(EV_BRESP_ERROR, 0);

  // Clear the sticky faults
  host.write_ok(REG_FAULTS, faults);
  host.read_ok(REG_FAULTS, value);
  check(value == 0, $sformatf("FAULTS 0x%08h after W1C", value));

  check_delivery(0);
  check_detections();
  detach_model(1);
endtask

// Register sweep
typedef struct {
  bit [15:0] addr;
  string name;
  bit [31:0] reset;
  bit [31:0] mask;
  bit rw;
  bit ring;
} reg_entry_t;

task automatic test_regs();
  reg_entry_t regs[$];
  bit [31:0] value;
  bit [31:0] config_value = NUM_CHANNELS | (NUM_COARSE << 16);
  bit [15:0] unlisted[$] = '{16'h0D8, 16'h0DC, 16'h0FC, 16'h100 + 16'(4 * NUM_EVENTS), 16'h1FC, 16'hFFC};
  bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};
  bit reached;
  bit slverr;

  regs = '{
      '{REG_ID, "ID", 32'h4348_4C31, 32'hFFFF_FFFF, 0, 0},
      '{REG_CONFIG, "CONFIG", config_value, 32'h00FF_FFFF, 0, 0},
      '{REG_CTRL, "CTRL", 32'h0, 32'h7, 0, 0},
      '{REG_STATUS, "STATUS", 32'h1, 32'hF, 0, 0},
      '{REG_IRQ_STATUS, "IRQ_STATUS", 32'h0, 32'hF, 0, 0},
      '{REG_IRQ_ENABLE, "IRQ_ENABLE", 32'h0, 32'hF, 1, 0},
      '{REG_FAULTS, "FAULTS", 32'h0, 32'h3F, 0, 0},
      '{REG_BEAM_ID, "BEAM_ID", 32'h0, 32'hFFFF, 1, 0},
      '{REG_RESYNC_LIMIT, "RESYNC_LIMIT", 32'd1024, 32'hFFFF, 1, 0},
      '{REG_STALE_LIMIT, "STALE_LIMIT", 32'd64, 32'hFFFF, 1, 0},
      '{REG_SPECTRUM_PERIOD, "SPECTRUM_PERIOD", 32'h0, 32'hFF_FFFF, 1, 0},
      '{REG_NORM_CTRL, "NORM_CTRL", 32'h00FF_4006, 32'h00FF_FF0F, 1, 0},
      '{REG_SEED_VAR, "SEED_VAR", 32'd25600, 32'hFF_FFFF, 1, 0},
      '{REG_RFI_CTRL, "RFI_CTRL", 32'h0, 32'hFF_FFFF, 1, 0},
      '{REG_TM_BASE_LO, "TM_BASE_LO", 32'h0, 32'hFFFF_F000, 1, 1},
      '{REG_TM_BASE_HI, "TM_BASE_HI", 32'h0, 32'hFF, 1, 1},
      '{REG_TM_TILES, "TM_TILES", 32'd64, 32'hFFFF, 1, 1},
      '{REG_S1_BASE_LO, "S1_BASE_LO", 32'h0, 32'hFFFF_F000, 1, 1},
      '{REG_S1_BASE_HI, "S1_BASE_HI", 32'h0, 32'hFF, 1, 1},
      '{REG_S1_BLOCKS, "S1_BLOCKS", 32'd36, 32'hFFFF, 1, 1},
      '{REG_CAND_BASE_LO, "CAND_BASE_LO", 32'h0, 32'hFFFF_F000, 1, 1},
      '{REG_CAND_BASE_HI, "CAND_BASE_HI", 32'h0, 32'hFF, 1, 1},
      '{REG_CAND_RECORDS, "CAND_RECORDS", 32'd16, 32'hFFFF, 1, 1},
      '{REG_CAND_READ_INDEX, "CAND_READ_INDEX", 32'h0, 32'hFFFF, 1, 0},
      '{REG_CAND_WRITE_INDEX, "CAND_WRITE_INDEX", 32'h0, 32'hFFFF, 0, 0},
      '{REG_CAND_SEQUENCE, "CAND_SEQUENCE", 32'h0, 32'hFFFF_FFFF, 0, 0},
      '{REG_STARVE_LIMIT, "STARVE_LIMIT", 32'd64, 32'hFFFF, 1, 0},
      '{REG_MEM_TIMEOUT, "MEM_TIMEOUT", 32'd65535, 32'hFF_FFFF, 1, 0},
      '{REG_BXS_CTRL, "BXS_CTRL", 32'h0030_0080, 32'h00FF_01FF, 1, 0},
      '{REG_BXS_CTRL2, "BXS_CTRL2", 32'h0000_801A, 32'hFFFF, 1, 0},
      '{REG_CLU_CTRL, "CLU_CTRL", 32'h0010_1008, 32'hFFFF_FFFF, 1, 0},
      '{REG_IRQ_COAL, "IRQ_COAL", 32'h1, 32'hFFFF_FFFF, 1, 0},
      '{REG_TBL_SEL, "TBL_SEL", 32'h0, 32'h7, 1, 0},
      '{REG_TBL_ADDR, "TBL_ADDR", 32'h0, 32'h3FF, 1, 0}
  };

  prepare(254);
  apply_reset(8);
  repeat (2) @(posedge clk);

  // Reset values
  $display("[%0d] tb: reset values of %0d registers and %0d counters", cycle, regs.size(), NUM_EVENTS);
  foreach (regs[i]) begin
    host.read_ok(regs[i].addr, value);
    check((value & regs[i].mask) == regs[i].reset, $sformatf("%s reset value: expected 0x%08h, seen 0x%08h",
                                                              regs[i].name, regs[i].reset, value & regs[i].mask));
  end
  for (int k = 0; k < NUM_EVENTS; k++) expect_counter(event_e'(k), 0);

  // Packets are taken and dropped uncounted while disabled
  source.period = 0;
  source.run(0, 1);
  source.crc_error_rate = 1.0;
  source.run(1, 1);
  source.crc_error_rate = 0.0;
  repeat (20) @(posedge clk);
  check(source_bus.tready === 1'b1, "s_axis_tready low while disabled");
  expect_counter(EV_PACKETS, 0);
  expect_counter(EV_CRC_ERROR, 0);

  // Read-write fields take patterns, read-only registers ignore writes
  $display("[%0d] tb: access types", cycle);
  foreach (regs[i]) begin
    if (regs[i].rw) begin
      foreach (patterns[p]) begin
        bit [31:0] pattern = patterns[p];
        host.write_ok(regs[i].addr, pattern);
        host.read_ok(regs[i].addr, value);
        check((value & regs[i].mask) == (pattern & regs[i].mask), $sformatf(
              "%s: wrote 0x%08h, read 0x%08h", regs[i].name, pattern & regs[i].mask, value & regs[i].mask));
        if (regs[i].mask == 32'hFFFF_F000)
          check(value[11:0] == 0, $sformatf("%s: bits 11:0 read 0x%03h", regs[i].name, value[11:0]));
      end
      host.write_ok(regs[i].addr, regs[i].reset);
    end else if (regs[i].addr != REG_CTRL && regs[i].addr != REG_IRQ_STATUS && regs[i].addr != REG_FAULTS) begin
      host.write(regs[i].addr, ~regs[i].reset, slverr);
      host.expect_read(regs[i].addr, regs[i].reset, regs[i].mask);
    end
  end
  host.write(REG_COUNT, 32'hFFFF_FFFF, slverr);
  expect_counter(EV_CRC_ERROR, 0);

  // Byte strobes
  host.write_ok(REG_BEAM_ID, 32'h1234);
  host.write_ok(REG_BEAM_ID, 32'hFFFF_FFFF, 4'b0010);
  host.expect_read(REG_BEAM_ID, 32'hFF34, 32'hFFFF);
  host.write_ok(REG_NORM_CTRL, 32'h0000_0000, 4'b0100);
  host.expect_read(REG_NORM_CTRL, 32'h0000_4006, 32'h00FF_FF0F);
  host.write_ok(REG_NORM_CTRL, 32'h00FF_4006);
  host.write_ok(REG_BEAM_ID, 0);

  // Unlisted and unaligned addresses
  foreach (unlisted[i]) begin
    host.expect_read_error(unlisted[i]);
    host.expect_write_error(unlisted[i], 32'h0);
  end
  host.expect_read_error(REG_ID + 16'h1);
  host.expect_write_error(REG_BEAM_ID + 16'h2, 32'h0);
  host.expect_read(REG_BEAM_ID, 32'h0, 32'hFFFF);

  // Self-clearing and W1C bits
  host.write_ok(REG_CTRL, CTRL_CLEAR_COUNTERS);
  host.expect_read(REG_CTRL, 32'h0, 32'h7);
  host.write_ok(REG_FAULTS, 32'h3F);
  host.expect_read(REG_FAULTS, 32'h0, 32'h3F);
  host.write_ok(REG_IRQ_STATUS, 32'hF);
  host.expect_read(REG_IRQ_STATUS, 32'h0, 32'hF);

  // Table access: auto-increment, range and readback
  host.write_ok(REG_TBL_SEL, TBL_DMF);
  host.write_ok(REG_TBL_ADDR, 0);
  for (int i = 0; i < 3; i++) host.write_ok(REG_TBL_DATA, 32'h1000 + i);
  host.expect_read(REG_TBL_ADDR, 32'd3, 32'h3FF);
  host.write_ok(REG_TBL_ADDR, 0);
  for (int i = 0; i < 3; i++) host.expect_read(REG_TBL_DATA, 32'h1000 + i, 32'hFFFF);
  host.write_ok(REG_TBL_ADDR, 3);
  host.write_ok(REG_TBL_DATA, 32'hABCD, 4'b0001);
  host.write_ok(REG_TBL_ADDR, 3);
  host.expect_read(REG_TBL_DATA, 32'hABCD, 32'hFFFF);
  host.write_ok(REG_TBL_SEL, TBL_K2);
  host.write_ok(REG_TBL_ADDR, NUM_SUBBANDS);
  host.expect_write_error(REG_TBL_DATA, 32'h1);
  host.expect_read_error(REG_TBL_DATA);
  host.expect_read(REG_TBL_ADDR, NUM_SUBBANDS, 32'h3FF);
  host.write_ok(REG_TBL_SEL, TBL_THRESH);
  host.write_ok(REG_TBL_ADDR, NUM_WIDTHS);
  host.expect_write_error(REG_TBL_DATA, 32'h1);
  host.write_ok(REG_TBL_SEL, 6);
  host.write_ok(REG_TBL_ADDR, 0);
  host.expect_write_error(REG_TBL_DATA, 32'h1);
  host.expect_read_error(REG_TBL_DATA);

  // CTRL actions and W1C need PSTRB[0]
  host.write_ok(REG_CTRL, CTRL_SWAP, 4'b1110);
  repeat (4) @(posedge clk);
  host.expect_read(REG_STATUS, 32'h1, 32'hF);

  // Swap with nothing in flight completes at once and raises SWAP_DONE
  host.write_ok(REG_IRQ_ENABLE, 1 << IRQ_SWAP_DONE);
  host.load_tables(tables);
  host.swap_tables();
  host.expect_read(REG_STATUS, 32'h5, 32'hF);
  host.expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE, 32'h1 << IRQ_SWAP_DONE);
  check(apb_bus.irq === 1'b1, "irq low with SWAP_DONE enabled and set");
  host.write_ok(REG_IRQ_STATUS, 32'hF, 4'b1110);
  host.expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE, 32'h1 << IRQ_SWAP_DONE);
  host.write_ok(REG_IRQ_STATUS, 1 << IRQ_SWAP_DONE);
  repeat (2) @(posedge clk);
  check(apb_bus.irq === 1'b0, "irq high after SWAP_DONE was cleared");
  host.write_ok(REG_IRQ_ENABLE, 0);

  // Ring registers refuse writes once the stream runs
  settings.place_rings(NUM_CHANNELS, NUM_COARSE);
  host.program_registers(settings);
  host.set_enable(1);
  source.run(0, 1);
  repeat (20) @(posedge clk);
  host.read_ok(REG_STATUS, value);
  check(!value[STATUS_IDLE] && value[STATUS_RUNNING], $sformatf("STATUS 0x%08h with the stream running", value));
  host.expect_write_error(REG_TM_TILES, 32);
  host.expect_write_error(REG_CAND_BASE_LO, 32'h0);
  host.expect_read(REG_TM_TILES, settings.tm_tiles, 32'hFFFF);
  expect_counter(EV_PACKETS, NUM_CHANNELS / source.packet_channels);

  // Header checks, one counter per reason, then CLEAR_COUNTERS
  source.crc_error_rate = 1.0;
  source.run(1, 1);
  source.crc_error_rate = 0.0;
  source.beam_error_rate = 1.0;
  source.run(2, 1);
  source.beam_error_rate = 0.0;
  source.range_error_rate = 1.0;
  source.run(3, 1);
  source.range_error_rate = 0.0;
  repeat (20) @(posedge clk);
  expect_counter(EV_CRC_ERROR, NUM_CHANNELS / source.packet_channels);
  expect_counter(EV_BEAM_ERROR, NUM_CHANNELS / source.packet_channels);
  expect_counter(EV_RANGE_ERROR, NUM_CHANNELS / source.packet_channels);
  host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNTERS);
  expect_counter(EV_CRC_ERROR, 0);
  expect_counter(EV_BEAM_ERROR, 0);
  expect_counter(EV_RANGE_ERROR, 0);

  host.set_enable(0);
  host.wait_status(STATUS_IDLE, 1'b1, 100_000, reached);
  check(reached, "STATUS.IDLE not set after disable");
  host.expect_read(REG_STATUS, 32'h5, 32'hF);
  $display("[%0d] tb: register sweep done without the reference model, which this test does not use", cycle);
endtask

// Swap requests fall between these spectra of a block
localparam int SWAP_EARLIEST = 100;
localparam int SWAP_LATEST = 200;

chl_tables bank_tables[2];
int active_bank;
int swap_target_bank;

// Hold the same set in both banks, so later swaps write only the tables that change
task automatic configure_both_banks();
  bit [31:0] status;

  configure();
  host.load_tables(tables);
  host.swap_tables();
  host.read_ok(REG_STATUS, status);
  active_bank = status[STATUS_ACTIVE_BANK];
  bank_tables[0] = tables;
  bank_tables[1] = tables;
  $display("[%0d] tb: both banks hold the first table set, bank %0d active", cycle, active_bank);
endtask

// Load what differs into the inactive bank and request a swap in the middle of a block
task automatic request_swap(chl_tables next, longint unsigned block_index, string what);
  bit [31:0] status;
  bit [31:0] irq_status;
  bit [31:0] address;
  bit reached;
  int inactive = 1 - active_bank;
  longint unsigned position;

  // Wait for the previous swap and for the middle of the block
  host.wait_status(STATUS_SWAP_BUSY, 1'b0, 100_000, reached);
  check(reached, "SWAP_BUSY still set before a new swap");
  while (source.next_index < block_index + SWAP_EARLIEST) @(posedge clk);

  // Write only the tables that differ, to avoid a flush or history start the test did not ask for
  for (int table_id = TBL_CHMASK; table_id <= TBL_THRESH; table_id++) begin
    if (!next.same_table(bank_tables[inactive], table_id)) begin
      host.load_table(next, table_id);
      $display("[%0d] tb: table %0d written to bank %0d", cycle, table_id, inactive);
    end
  end
  bank_tables[inactive] = next;

  // Request the swap with SWAP_DONE cleared
  host.write_ok(REG_IRQ_STATUS, 1 << IRQ_SWAP_DONE);
  host.irq_seen[IRQ_SWAP_DONE] = 0;
  position = source.next_index;
  host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_SWAP);
  swap_target_bank = inactive;
  $display("[%0d] tb: swap to %s requested at spectrum %0d, switch block %0d expected", cycle, what, position,
           block_index + BLOCK_SPECTRA);
  check(position < block_index + SWAP_LATEST, $sformatf(
        "swap to %s requested at spectrum %0d, too late in the block at %0d", what, position, block_index));

  // Check the status right after the request
  host.read_ok(REG_STATUS, status);
  check(status[STATUS_SWAP_BUSY], $sformatf("SWAP_BUSY not set after the swap request (STATUS 0x%08h)", status));
  check(status[STATUS_ACTIVE_BANK] == active_bank, $sformatf(
        "ACTIVE_BANK changed before the switch block was searched (STATUS 0x%08h)", status));
  host.read_ok(REG_IRQ_STATUS, irq_status);
  check(!irq_status[IRQ_SWAP_DONE], "SWAP_DONE set while the swap is busy");

  // Try a table access and a second swap while busy
  host.read_ok(REG_TBL_ADDR, address);
  host.expect_write_error(REG_TBL_DATA, 32'h1);
  host.expect_read_error(REG_TBL_DATA);
  host.expect_read(REG_TBL_ADDR, address, 32'h3FF);
  host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_SWAP);
endtask

// Wait for the switch block to reach the search
task automatic finish_swap(string what);
  bit [31:0] status;
  bit [31:0] irq_status;
  bit reached;

  host.wait_status(STATUS_SWAP_BUSY, 1'b0, 100_000, reached);
  check(reached, $sformatf("SWAP_BUSY did not clear after the swap to %s", what));
  host.read_ok(REG_STATUS, status);
  host.read_ok(REG_IRQ_STATUS, irq_status);
  check(status[STATUS_ACTIVE_BANK] == swap_target_bank, $sformatf(
        "ACTIVE_BANK %0d after the swap to %s, expected %0d", status[STATUS_ACTIVE_BANK], what, swap_target_bank));
  check(irq_status[IRQ_SWAP_DONE] || host.irq_seen[IRQ_SWAP_DONE], $sformatf(
        "SWAP_DONE not set after the swap to %s", what));
  active_bank = swap_target_bank;
  $display("[%0d] tb: swap to %s done at spectrum %0d, bank %0d active", cycle, what, source.next_index, active_bank);
endtask

// Compare the switch blocks that the model found with the intended ones
task automatic expect_switch_blocks(longint unsigned expected[$]);
`ifndef CHL_NO_MODEL
  bit same = model.switch_indices.size() == expected.size();
  foreach (expected[i]) if (same && model.switch_indices[i] != expected[i]) same = 0;
  foreach (model.switch_indices[i]) $display("tb: switch block %0d at spectrum %0d", i, model.switch_indices[i]);
  check(same, $sformatf("the model found %0d switch blocks, %0d intended at %0d and on", model.switch_indices.size(),
                        expected.size(), expected[0]));
`endif
endtask

task automatic test_swap();
  chl_tables mask_set;
  chl_tables fine_set;
  chl_tables k1_set;
  longint unsigned base;
  int spectra;

  prepare(254);
  apply_reset(8);
  configure_both_banks();
  base = search_start;
  spectra = int'(base) + 9 * BLOCK_SPECTRA;

  // Lower the thresholds and mask a few channels
  mask_set = tables.copy();
  foreach (mask_set.thresh[w]) mask_set.thresh[w] = 1440;
  for (int c = 40; c < 48; c++) mask_set.chmask[c] = 1;
  for (int c = NUM_CHANNELS - 20; c < NUM_CHANNELS - 16; c++) mask_set.chmask[c] = 1;

  // Shorten the fine DM sweep, which flushes the switch block
  fine_set = mask_set.copy();
  foreach (fine_set.dmf[dm]) fine_set.dmf[dm] = mask_set.dmf[dm] * 15 / 16;

  // Scale K1 down for a history start. The bank still holds the older fine DMs, so this switch block is
  // flushed as well.
  k1_set = fine_set.copy();
  foreach (k1_set.k1[c]) k1_set.k1[c] = fine_set.k1[c] * 3 / 4;

  // Place pulses before and after each switch block, each at the delays of its own set
  add_pulse(base + 100, 30, 4, 12.0, 1);
  source.tables = mask_set;
  add_pulse(base + BLOCK_SPECTRA + 140, 80, 8, 12.0, 1);
  add_pulse(base + 2 * BLOCK_SPECTRA + 120, 50, 2, 12.0, 1);

  // End a pulse at the last spectra before the flushed block, so its cluster is carried into it and queued
  add_pulse(base + 3 * BLOCK_SPECTRA - 6, 40, 2, 12.0, 1);
  source.tables = fine_set;
  add_pulse(base + 3 * BLOCK_SPECTRA + 130, 100, 4, 12.0, 1);
  add_pulse(base + 4 * BLOCK_SPECTRA + 110, 60, 16, 12.0, 1);
  source.tables = k1_set;
  add_pulse(base + 8 * BLOCK_SPECTRA + 100, 20, 4, 12.0, 1);

  start_stream();
  fork
    run_lead_in_fast(0, spectra, base);
    begin
      request_swap(mask_set, base, "thresholds and channel mask");
      finish_swap("thresholds and channel mask");
      request_swap(fine_set, base + 2 * BLOCK_SPECTRA, "fine DMs");
      finish_swap("fine DMs");
      request_swap(k1_set, base + 4 * BLOCK_SPECTRA, "K1");
      finish_swap("K1");
    end
  join
  stop_stream();

  expect_switch_blocks('{0, base + BLOCK_SPECTRA, base + 3 * BLOCK_SPECTRA, base + 5 * BLOCK_SPECTRA});
  check_delivery(0);
  expect_counter(EV_VETO, 0);
  check_detections();
  detach_model(1);
endtask

task automatic test_masked();
  chl_tables masked_set;
  longint unsigned base;
  longint unsigned quiet_first;
  longint unsigned quiet_end;
  int spectra;
  int quiet_hits;
  cand_record_t record;

  prepare(254);
  apply_reset(8);
  configure_both_banks();
  base = search_start;
  spectra = int'(base) + 7 * BLOCK_SPECTRA;
  masked_set = tables.copy();
  foreach (masked_set.chmask[c]) masked_set.chmask[c] = 1;

  // Mask blocks 1 to 3 after the base, so blocks 3 and 4 are searched without valid statistics
  quiet_first = base + 3 * BLOCK_SPECTRA;
  quiet_end = base + 5 * BLOCK_SPECTRA;
  add_pulse(base + 100, 40, 8, 12.0, 1);
  add_pulse(base + 6 * BLOCK_SPECTRA + 100, 40, 8, 12.0, 1);

  start_stream();
  fork
    run_lead_in_fast(0, spectra, base);
    begin
      request_swap(masked_set, base, "every channel masked");
      finish_swap("every channel masked");
      request_swap(tables, base + 3 * BLOCK_SPECTRA, "no channel masked");

      // Require invalid statistics in the model once the last masked block is searched
`ifndef CHL_NO_MODEL
      while (!model.any_searched || model.last_searched_index < base + 3 * BLOCK_SPECTRA) @(posedge clk);
      begin
        int valid_dms = 0;
        foreach (model.bxs.valid[dm]) valid_dms += model.bxs.valid[dm];
        $display("[%0d] tb: %0d DM trials with valid statistics after block %0d", cycle, valid_dms,
                 model.last_searched_index);
        check(valid_dms == 0, $sformatf("%0d DM trials keep valid statistics after the masked blocks", valid_dms));
      end
`endif
      finish_swap("no channel masked");
    end
  join
  stop_stream();

  // Check for hits, records and vetoes while masked
  quiet_hits = 0;
  foreach (hits_by_block[index]) if (index >= quiet_first && index < quiet_end) quiet_hits += hits_by_block[index];
  check(quiet_hits == 0, $sformatf("%0d hits in the blocks searched without valid statistics", quiet_hits));
  foreach (records_seen[r]) begin
    record = cand_record_t'(records_seen[r]);
    check(record.peak_index < quiet_first || record.peak_index >= quiet_end, $sformatf(
          "record %0d at %0d while every channel was masked", record.sequence_number, record.peak_index));
  end
  expect_counter(EV_VETO, 0);
  expect_switch_blocks('{0, base + BLOCK_SPECTRA, base + 4 * BLOCK_SPECTRA});
  check_delivery(0);
  check_detections();
  detach_model(1);
endtask

// Resync and restart points
localparam int FIRST_SPECTRA = BLOCK_SPECTRA + BLOCK_SPECTRA / 2;
localparam int JUMP_OFFSET = 100;
localparam int RESTART_OFFSET = 50;

task automatic test_resync();
  longint unsigned jump;
  longint unsigned restart_block;
  longint unsigned stop_index;
  longint unsigned second_block;
  longint unsigned second_first;
  int fills;

  prepare(254);
  apply_reset(8);
  configure();

  // Jump well past RESYNC_LIMIT into the middle of a block
  jump = 16 * BLOCK_SPECTRA + JUMP_OFFSET;
  restart_block = jump - JUMP_OFFSET;
  stop_index = restart_block + search_start + BLOCK_SPECTRA + BLOCK_SPECTRA / 2;
  second_block = restart_block + 8 * BLOCK_SPECTRA;
  second_first = second_block + RESTART_OFFSET;
  add_pulse(restart_block + search_start + 100, 70, 8, 12.0, 1);
  add_pulse(second_block + search_start + 100, 110, 4, 12.0, 1);

  // Count the fills of the cut block, the restart block, the disabled block and the block after the new enable
  fills = (BLOCK_SPECTRA - FIRST_SPECTRA % BLOCK_SPECTRA) + JUMP_OFFSET + (BLOCK_SPECTRA / 2) + RESTART_OFFSET;

  start_stream();
  source.run(0, FIRST_SPECTRA);
  $display("[%0d] tb: jump from spectrum %0d to %0d", cycle, FIRST_SPECTRA, jump);
  source.run(jump, int'(stop_index - jump));
  $display("[%0d] tb: disable at spectrum %0d, in the middle of a block", cycle, stop_index);
  stop_stream();

  host.set_enable(1);
  $display("[%0d] tb: stream enabled again from spectrum %0d", cycle, second_first);
  source.run(second_first, int'(second_block + search_start + BLOCK_SPECTRA - second_first));
  stop_stream();

  expect_counter(EV_RESYNC, 1);
  expect_counter(EV_MISSING, fills);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_DUPLICATE, 0);
  expect_counter(EV_INCOMPLETE, 0);
  compare_ingest_counters();
`ifndef CHL_NO_MODEL
  check(model.counter("MISSING") == fills, $sformatf("model counts %0d fills, expected %0d",
                                                     model.counter("MISSING"), fills));
`endif
  check_detections();
  detach_model(1);
endtask

// Tests of this file by name
task automatic run_base_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "smoke": test_smoke();
    "impair": test_impair();
    "gap": test_gap();
    "reset": test_reset();
    "errors": test_errors();
    "regs": test_regs();
    "swap": test_swap();
    "masked": test_masked();
    "resync": test_resync();
    default: known = 1'b0;
  endcase
endtask

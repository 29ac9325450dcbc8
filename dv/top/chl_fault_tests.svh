// Fill, memory response and APB wait-state tests

localparam int FAULT_START_OFFSET = 232;
localparam int FAULT_CUT_SPECTRA = 16;
localparam int FAULT_JUMP_OFFSET = 240;
localparam int FAULT_OUTAGE_LIVE = 40;
localparam int FAULT_OUTAGE_SPECTRA = 770;
localparam int FAULT_AFTER_BLOCKS = 3;
localparam int FAULT_FAST_PERIOD = 140;
localparam int FAULT_HOLD_CYCLES = 3000;
localparam int FAULT_HOLDS = 16;
localparam int FAULT_LATE_CYCLES = 4000;
localparam int FAULT_SLOW_LATENCY = 400;
localparam int FAULT_QUIET_LIMIT = 200_000;
localparam int FAULT_EDGE_GROUP = 2;
localparam int FAULT_EDGE_BLOCK = 3;
localparam int FAULT_INSIDE_BLOCK = 5;
localparam int FAULT_EDGE_BLOCKS = 7;

// Stage-1 writes in flight, and the most seen since the last clear
bit fault_watch_s1;
bit fault_s1_open[WR_SLOTS];
int fault_s1_in_flight;
int fault_s1_peak;
longint unsigned fault_s1_last_write;

// Base samples with the fault bit, by block number and coarse group, and the samples seen of each
int fault_samples[longint unsigned];
int fault_group_samples[longint unsigned];
chl_error_range fault_disarm_range;
longint unsigned fault_disarm_key;
bit fault_disarm_hit;

function automatic longint unsigned fault_key(longint unsigned block_index, int group);
  return (block_index / BLOCK_SPECTRA) * MAX_COARSE + longint'(group);
endfunction

function automatic bit fault_in_s1_ring(longint unsigned addr);
  return addr >= settings.s1_base && addr < settings.s1_end(NUM_CHANNELS, NUM_COARSE);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (fault_s1_open[id]) fault_s1_open[id] = 0;
    fault_s1_in_flight = 0;
  end else if (fault_watch_s1) begin
    if (m_axi_awvalid && m_axi_awready && fault_in_s1_ring(m_axi_awaddr)) begin
      fault_s1_open[m_axi_awid] = 1;
      fault_s1_in_flight++;
      fault_s1_last_write = cycle;
      if (fault_s1_in_flight > fault_s1_peak) fault_s1_peak = fault_s1_in_flight;
    end
    if (m_axi_bvalid && m_axi_bready && fault_s1_open[m_axi_bid]) begin
      fault_s1_open[m_axi_bid] = 0;
      fault_s1_in_flight--;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && u_dut.dd.valid && u_dut.dd.ready && u_dut.dd.sample.tier == 0) begin
    automatic longint unsigned key = fault_key(u_dut.dd.sample.block_index, int'(u_dut.dd.sample.dm) / FINE_PER_COARSE);
    if (!fault_group_samples.exists(key)) begin
      fault_group_samples[key] = 0;
      fault_samples[key] = 0;
    end
    fault_group_samples[key]++;
    if (u_dut.dd.sample.fault) fault_samples[key]++;

    // Take an injection back once its group's samples leave, so no later block's read takes it
    if (fault_disarm_range != null && key == fault_disarm_key) begin
      fault_disarm_hit = fault_disarm_range.remaining == 0;
      fault_disarm_range.remaining = 0;
      fault_disarm_range = null;
    end
  end
end

// Rings and registers at their reset sizes, one packet per spectrum at the full rate, memory as in the stream tests
task automatic fault_fill_prepare();
  int pacing = 0;

  prepare(254);
  settings.tm_tiles = 64;
  settings.s1_blocks = 36;
  settings.place_rings(NUM_CHANNELS, NUM_COARSE);
  void'($value$plusargs("spectrum_period=%d", pacing));
  settings.spectrum_period = pacing;
  source.packet_channels = NUM_CHANNELS;
  apply_reset(8);
  configure();
  $display("tb: one packet every %0d cycles, SPECTRUM_PERIOD %0d, memory after %0d to %0d cycles", source.period,
           settings.spectrum_period, u_mem.latency_min, u_mem.latency_max);
endtask

// Ingest counters of a run whose every packet must be admitted
task automatic fault_check_fills(int fills, int restarts);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_PACKETS, source.delivered.num());
  expect_counter(EV_MISSING, fills);
  expect_counter(EV_RESYNC, restarts);
  expect_counter(EV_INCOMPLETE, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_DUPLICATE, 0);
  compare_ingest_counters();
`ifndef CHL_NO_MODEL
  check(model.counter("MISSING") == fills, $sformatf("model counts %0d fills, expected %0d", model.counter("MISSING"),
                                                     fills));
  $display("[%0d] tb: %0d empty tiles in the model", cycle, model.counter("EMPTY_TILES"));
  check(model.counter("EMPTY_TILES") > 0, "no empty tile in the run");
`endif
  check(dd_seen > 0, "no dedispersed sample in the run");
endtask

// Start near a block end, cut the next block after a few spectra and restart far ahead near a block end
task automatic test_restart_fill();
  longint unsigned first;
  longint unsigned last;
  longint unsigned jump_block;
  longint unsigned jump;
  longint unsigned run_end;
  int fills;

  fault_fill_prepare();
  first = BLOCK_SPECTRA + FAULT_START_OFFSET;
  last = 2 * BLOCK_SPECTRA + FAULT_CUT_SPECTRA - 1;
  jump_block = ((last + settings.resync_limit + BLOCK_SPECTRA) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;
  jump = jump_block + FAULT_JUMP_OFFSET;
  run_end = jump_block + FAULT_AFTER_BLOCKS * BLOCK_SPECTRA;

  // Count the fills of the start, of the cut block and of the restarted block
  fills = FAULT_START_OFFSET + (BLOCK_SPECTRA - FAULT_CUT_SPECTRA) + FAULT_JUMP_OFFSET;

  start_stream();
  source.run(first, int'(last - first + 1));
  $display("[%0d] tb: restart from spectrum %0d to %0d", cycle, last, jump);
  source.run(jump, int'(run_end - jump));
  stop_stream();

  fault_check_fills(fills, 1);
  detach_model(1);
endtask

// Start near a block end, then stop the input for 770 spectrum times and resume at the live index
task automatic test_outage_fill();
  longint unsigned first;
  longint unsigned outage_first;
  longint unsigned run_end;

  fault_fill_prepare();
  first = BLOCK_SPECTRA + FAULT_START_OFFSET;
  outage_first = first + FAULT_OUTAGE_LIVE;
  run_end = ((outage_first + FAULT_OUTAGE_SPECTRA) / BLOCK_SPECTRA + FAULT_AFTER_BLOCKS) * BLOCK_SPECTRA;
  source.add_gap(outage_first, FAULT_OUTAGE_SPECTRA);
  $display("tb: input outage of %0d spectra from %0d", FAULT_OUTAGE_SPECTRA, outage_first);

  start_stream();
  source.run(first, int'(run_end - first));
  stop_stream();

  fault_check_fills(FAULT_START_OFFSET + FAULT_OUTAGE_SPECTRA, 0);
  detach_model(1);
endtask

// Memory that answers after 2 cycles, and spectra faster than the full rate
task automatic fault_quick_prepare();
  prepare(254);
  u_mem.latency_min = 2;
  u_mem.latency_max = 2;
  u_mem.withhold_percent = 0;
  if (!$test$plusargs("period=")) source.period = FAULT_FAST_PERIOD;
endtask

task automatic fault_s1_range(output chl_error_range range);
  range = new();
  range.low = settings.s1_base;
  range.high = settings.s1_end(NUM_CHANNELS, NUM_COARSE) - 1;
  range.writes = 1;
endtask

// Wait for stage 1 to start a block's writes after a pause of 1,000 cycles or more
task automatic fault_wait_s1_start();
  longint unsigned quiet;

  while (cycle < fault_s1_last_write + 1000) @(posedge clk);
  quiet = cycle;
  while (fault_s1_last_write < quiet && cycle < quiet + FAULT_QUIET_LIMIT) @(posedge clk);
  check(fault_s1_last_write >= quiet, $sformatf("no stage-1 write for %0d cycles", FAULT_QUIET_LIMIT));
endtask

// Take the peak of stage-1 writes in flight over two blocks, with every stage-1 write answered late
task automatic fault_s1_peak_over_blocks(output int peak);
  u_mem.hold_cycles = FAULT_SLOW_LATENCY;
  u_mem.hold_after = 0;
  u_mem.hold_writes = 1_000_000;
  fault_wait_s1_start();
  fault_s1_peak = 0;
  repeat (2) fault_wait_s1_start();
  peak = fault_s1_peak;
  u_mem.hold_writes = 0;
  u_mem.hold_cycles = FAULT_HOLD_CYCLES;
endtask

// Hold back one stage-1 write response after another for 3,000 cycles while stage 1 runs on
//
// Stage 1 keeps one write in flight when memory answers after 2 cycles, so the writes in flight are compared
// with every stage-1 response 400 cycles late, before and after the holds.
task automatic test_s1_late_write();
  int baseline;
  int after;
  int held = 0;
  int spectra;

  fault_quick_prepare();
  apply_reset(8);
  configure();
  fault_s1_range(u_mem.hold_range);
  fault_watch_s1 = 1;
  spectra = 14 * BLOCK_SPECTRA;

  start_stream();
  fork
    source.run(0, spectra);
    begin
      fault_wait_s1_start();
      fault_s1_peak_over_blocks(baseline);
      $display("[%0d] tb: up to %0d stage-1 writes in flight before the holds", cycle, baseline);

      // Hold the next write once stage 1 runs, and each next one once the held response is back
      fault_wait_s1_start();
      for (int k = 0; k < FAULT_HOLDS; k++) begin
        int held_before = u_mem.held_writes;
        if (cycle >= fault_s1_last_write + 1000) fault_wait_s1_start();
        u_mem.hold_after = cycle;
        u_mem.hold_writes = 1;
        while (u_mem.held_writes == held_before) @(posedge clk);
        held++;
        repeat (FAULT_HOLD_CYCLES + 10) @(posedge clk);
      end
      $display("[%0d] tb: %0d stage-1 write responses held back %0d cycles", cycle, held, FAULT_HOLD_CYCLES);

      fault_s1_peak_over_blocks(after);
      $display("[%0d] tb: up to %0d stage-1 writes in flight after the holds", cycle, after);
    end
  join
  stop_stream();

  check(held == FAULT_HOLDS, $sformatf("%0d stage-1 write responses held, %0d intended", held, FAULT_HOLDS));
  check(baseline >= 2, $sformatf("stage 1 kept %0d writes in flight before the holds", baseline));
  check(after >= baseline, $sformatf("stage 1 keeps %0d writes in flight after the holds, %0d before", after,
                                     baseline));
  check_delivery(0);
  expect_counter(EV_TIMEOUT, 0);
  expect_counter(EV_BRESP_ERROR, 0);
  detach_model(1);
endtask

// Hold one stage-1 write response past MEM_TIMEOUT, so its slot is poisoned
task automatic test_s1_write_timeout();
  bit [31:0] faults;
  int faulty = 0;

  fault_quick_prepare();
  settings.mem_timeout = FAULT_HOLD_CYCLES;
  apply_reset(8);
  configure();
  fault_s1_range(u_mem.drop_range);
  u_mem.late_cycles = FAULT_LATE_CYCLES;
  fault_watch_s1 = 1;

  start_stream();
  fork
    source.run(0, 8 * BLOCK_SPECTRA);
    begin
      repeat (3) fault_wait_s1_start();
      u_mem.drop_after = u_mem.cycle;
      u_mem.drop_writes = 1;
    end
  join
  stop_stream();

  foreach (fault_samples[key]) faulty += fault_samples[key];
  $display("[%0d] tb: %0d write responses held past the timeout, %0d samples with the fault bit", cycle,
           u_mem.dropped_writes, faulty);
  check(u_mem.dropped_writes == 1, "no stage-1 write response was held back");
  check(faulty > 0, "no sample read the poisoned slot");
  expect_counter(EV_TIMEOUT, 1);
  expect_counter(EV_BRESP_ERROR, 0);
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_TIMEOUT], $sformatf("FAULTS.TIMEOUT not set (0x%08h)", faults));
  check_delivery(0);
  detach_model(1);
endtask

// Address of a beat of a stage-1 ring slot
function automatic longint unsigned fault_s1_beat(int group, int subband, int number, int beat);
  int stream = group * NUM_SUBBANDS + subband;
  return settings.s1_base + 512 * (longint'(stream) * settings.s1_blocks + number % settings.s1_blocks) +
      longint'(BEAT_BYTES) * beat;
endfunction

// Errors on the beat after an aligned stage-2 window and on a beat inside one
task automatic test_s2_window_edge();
  chl_error_range after_window = new();
  chl_error_range in_window = new();
  longint unsigned edge_key = fault_key(FAULT_EDGE_BLOCK * BLOCK_SPECTRA, FAULT_EDGE_GROUP);
  longint unsigned inside_key = fault_key(FAULT_INSIDE_BLOCK * BLOCK_SPECTRA, FAULT_EDGE_GROUP);

  fault_quick_prepare();
  check(tables.k2[0] == 0, $sformatf("K2 of subband 0 is %0d, so its windows are not aligned", tables.k2[0]));
  apply_reset(8);
  configure();

  // Subband 0 reads slot N from its first beat and slot N + 1 up to beat 7, so beat 8 of slot N + 1 is the beat
  // after the window of block N, and beat 12 of slot M is read by block M alone
  after_window.low = fault_s1_beat(FAULT_EDGE_GROUP, 0, FAULT_EDGE_BLOCK + 1, 8);
  after_window.high = after_window.low + BEAT_BYTES - 1;
  after_window.reads = 1;
  after_window.remaining = 1;
  in_window.low = fault_s1_beat(FAULT_EDGE_GROUP, 0, FAULT_INSIDE_BLOCK, 12);
  in_window.high = in_window.low + BEAT_BYTES - 1;
  in_window.reads = 1;
  in_window.remaining = 1;
  u_mem.error_ranges.push_back(after_window);
  u_mem.error_ranges.push_back(in_window);
  fault_disarm_range = after_window;
  fault_disarm_key = edge_key;

  start_stream();
  source.run(0, FAULT_EDGE_BLOCKS * BLOCK_SPECTRA);
  stop_stream();

  $display("[%0d] tb: the beat after the window of block %0d was %0s", cycle, FAULT_EDGE_BLOCK,
           fault_disarm_hit ? "read and answered with SLVERR" : "not read");
  check(fault_group_samples.exists(edge_key) && fault_group_samples[edge_key] == FINE_PER_COARSE * BLOCK_SPECTRA,
        "block of the edge error not dedispersed");
  check(fault_group_samples.exists(inside_key) && fault_group_samples[inside_key] == FINE_PER_COARSE * BLOCK_SPECTRA,
        "block of the inside error not dedispersed");
  if (fault_group_samples.exists(edge_key))
    check(fault_samples[edge_key] == 0, $sformatf(
          "%0d samples of coarse group %0d flagged in block %0d for an error outside its window",
          fault_samples[edge_key], FAULT_EDGE_GROUP, FAULT_EDGE_BLOCK));
  check(in_window.remaining == 0, "the window beat with the error was never read");
  if (fault_group_samples.exists(inside_key))
    check(fault_samples[inside_key] == FINE_PER_COARSE * BLOCK_SPECTRA, $sformatf(
          "%0d of %0d samples of coarse group %0d flagged in block %0d for an error in its window",
          fault_samples[inside_key], FINE_PER_COARSE * BLOCK_SPECTRA, FAULT_EDGE_GROUP, FAULT_INSIDE_BLOCK));
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
  check_delivery(0);
  detach_model(1);
endtask

// Read with PWDATA changed in every cycle of the access phase
task automatic fault_read_toggling(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, int waits);
  int seen_waits = 0;
  bit [31:0] data;

  @(apb_bus.cb);
  apb_bus.psel <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite <= 1'b0;
  apb_bus.paddr <= addr;
  apb_bus.pwdata <= 32'h5A5A_0000 | addr;
  apb_bus.pstrb <= 4'h0;
  @(apb_bus.cb);
  apb_bus.penable <= 1'b1;
  apb_bus.pwdata <= ~(32'h5A5A_0000 | addr);
  @(apb_bus.cb);
  while (apb_bus.cb.pready !== 1'b1 && seen_waits < 16) begin
    seen_waits++;
    apb_bus.pwdata <= $urandom();
    @(apb_bus.cb);
  end
  data = apb_bus.cb.prdata;
  check(apb_bus.cb.pready === 1'b1 && apb_bus.cb.pslverr === 1'b0, $sformatf(
        "read of 0x%03h with PWDATA changing did not complete cleanly", addr));
  check((data & mask) == (expected & mask), $sformatf(
        "read of 0x%03h with PWDATA changing: expected 0x%08h, seen 0x%08h", addr, expected & mask, data & mask));
  check(seen_waits == waits, $sformatf("read of 0x%03h took %0d wait states, expected %0d", addr, seen_waits, waits));
  apb_bus.psel <= 1'b0;
  apb_bus.penable <= 1'b0;
  apb_bus.pwdata <= '0;
  $display("[%0d] tb: read 0x%03h = 0x%08h after %0d wait states with PWDATA changing", cycle, addr, data,
           seen_waits);
endtask

task automatic test_apb_read_wait();
  apply_reset(8);
  host.reset_state();
  host.idle_bus();

  // Give the registers values of their own
  host.write_ok(REG_BEAM_ID, 32'h0000_2C5B);
  host.write_ok(REG_SPECTRUM_PERIOD, 32'h0001_2345);
  host.write_ok(REG_TBL_SEL, TBL_K1);
  host.write_ok(REG_TBL_ADDR, 7);
  host.write_ok(REG_TBL_DATA, 32'h0000_9A3C);
  host.write_ok(REG_TBL_ADDR, 7);

  // Read each kind of register with PWDATA changing in its wait states
  fault_read_toggling(REG_ID, 32'h4348_4C31, 32'hFFFF_FFFF, 1);
  fault_read_toggling(REG_BEAM_ID, 32'h0000_2C5B, 32'h0000_FFFF, 1);
  fault_read_toggling(REG_SPECTRUM_PERIOD, 32'h0001_2345, 32'hFFFF_FFFF, 1);
  fault_read_toggling(REG_TBL_ADDR, 7, 32'h3FF, 1);
  fault_read_toggling(REG_COUNT + 16'(4 * EV_PACKETS), 0, 32'hFFFF_FFFF, 1);
  fault_read_toggling(REG_TBL_DATA, 32'h0000_9A3C, 32'h0000_FFFF, 3);

  // Check that the reads left the registers as they were
  host.expect_read(REG_BEAM_ID, 32'h0000_2C5B, 32'h0000_FFFF);
  host.expect_read(REG_SPECTRUM_PERIOD, 32'h0001_2345);
  host.expect_read(REG_TBL_ADDR, 8, 32'h3FF);
  $display("[%0d] tb: APB reads with PWDATA changing done without the reference model, which this test does not use",
           cycle);
endtask

task automatic run_fault_test(string name, output bit known);
  known = 1;
  case (name)
    "restart_fill": test_restart_fill();
    "outage_fill": test_outage_fill();
    "s1_late_write": test_s1_late_write();
    "s1_write_timeout": test_s1_write_timeout();
    "s2_window_edge": test_s2_window_edge();
    "apb_read_wait": test_apb_read_wait();
    default: known = 0;
  endcase
endtask

// Reorder window and step-shift tests

localparam int WINDOW_START_OFFSET = 3;
localparam int WINDOW_OTHER_OFFSET = 5;
localparam int WINDOW_PACED_PERIODS = 12;
localparam int WINDOW_LIVE_SPECTRA = 40;
localparam int WINDOW_PACED_BLOCKS = 3;

// Restart by distance right after the start packet, while the head is still at its block's start
//
// With the jump at offset 3 as well, the jump packet takes the slot that the dropped start packet held.
task automatic test_restart_start(int jump_offset);
  longint unsigned first;
  longint unsigned jump_block;
  longint unsigned jump;
  longint unsigned run_end;

  prepare(254);
  apply_reset(8);
  configure();

  // Start at offset 3 of block 1 and jump past RESYNC_LIMIT into a later block
  first = BLOCK_SPECTRA + WINDOW_START_OFFSET;
  jump_block = ((first + settings.resync_limit) / BLOCK_SPECTRA + 1) * BLOCK_SPECTRA;
  jump = jump_block + jump_offset;
  run_end = jump_block + search_start + BLOCK_SPECTRA;
  add_pulse(jump_block + search_start + 100, 70, 8, 12.0, 1);

  start_stream();
  source.run(first, 1);
  $display("[%0d] tb: start packet at %0d, jump to %0d", cycle, first, jump);
  source.run(jump, int'(run_end - jump));
  stop_stream();

  // Expect only the fills of the new block before the jump
  expect_counter(EV_RESYNC, 1);
  expect_counter(EV_MISSING, jump_offset);
  expect_counter(EV_INCOMPLETE, 0);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_DUPLICATE, 0);
  compare_ingest_counters();
`ifndef CHL_NO_MODEL
  expect_counter(EV_MISSING, model.counter("MISSING"));
  check(model.history_start == jump_block, $sformatf("model history start %0d, expected %0d",
                                                     model.history_start, jump_block));
`endif
  check_detections();
  detach_model(1);
endtask

// Step the model's pacing clock once a period after the last packet, and read the fills mid-period
task automatic window_paced_phase(string phase, longint unsigned last_packet, output int changes);
  bit [31:0] missing;
  bit [31:0] incomplete;
  longint unsigned fills_before;

  changes = 0;
`ifndef CHL_NO_MODEL
  fills_before = model.counter("MISSING");
  for (int k = 1; k <= WINDOW_PACED_PERIODS; k++) begin
    while (cycle < last_packet + longint'(k) * settings.spectrum_period) @(posedge clk);
    void'(model.pace());
    while (cycle < last_packet + longint'(k) * settings.spectrum_period + settings.spectrum_period / 2)
      @(posedge clk);
    host.read_counter(EV_MISSING, missing);
    host.read_counter(EV_INCOMPLETE, incomplete);
    $display("[%0d] tb: %s, %0d periods after the last packet: MISSING %0d (model %0d), INCOMPLETE %0d (model %0d)",
             cycle, phase, k, missing, model.counter("MISSING"), incomplete, model.counter("INCOMPLETE"));
    check(missing == model.counter("MISSING"), $sformatf("%s, %0d periods on: MISSING %0d, model %0d", phase, k,
                                                         missing, model.counter("MISSING")));
    check(incomplete == model.counter("INCOMPLETE"), $sformatf(
          "%s, %0d periods on: INCOMPLETE %0d, model %0d", phase, k, incomplete, model.counter("INCOMPLETE")));
  end
  changes = int'(model.counter("MISSING") - fills_before);
`endif
endtask

// Release timing of the pacing clock at the start of a stream and in an outage
task automatic test_paced_release();
  longint unsigned first;
  longint unsigned resume;
  longint unsigned run_end;
  int changes;

  prepare(254);
  settings.spectrum_period = source_period + source_period / 16;
  apply_reset(8);
  configure();
  $display("tb: pacing every %0d cycles, source every %0d", settings.spectrum_period, source.period);

  // Start with one spectrum at offset 3, so spectra 0 to 2 wait for the pacing clock
  start_stream();
  first = WINDOW_START_OFFSET;
  source.run(first, 1);
  window_paced_phase("new stream", cycle, changes);
  check(changes > 0, "no fill left while the new stream waited for the pacing clock");

  // Resume above the paced newest index, then stop the input for an outage
  resume = first + WINDOW_PACED_PERIODS + 1;
  source.run(resume, WINDOW_LIVE_SPECTRA);
  window_paced_phase("outage", cycle, changes);
  check(changes > 0, "no fill left during the outage");

  // Resume again and finish whole blocks for the model's own checks
  resume = resume + WINDOW_LIVE_SPECTRA + WINDOW_PACED_PERIODS + 1;
  run_end = WINDOW_PACED_BLOCKS * BLOCK_SPECTRA;
  source.run(resume, int'(run_end - resume));
  stop_stream();

  expect_counter(EV_RESYNC, 0);
  expect_counter(EV_OVERFLOW, 0);
  expect_counter(EV_STALE, 0);
  expect_counter(EV_DUPLICATE, 0);
  compare_ingest_counters();
`ifndef CHL_NO_MODEL
  expect_counter(EV_MISSING, model.counter("MISSING"));
  expect_counter(EV_INCOMPLETE, model.counter("INCOMPLETE"));
`endif
  check_detections();
  detach_model(1);
endtask

// ALPHA_SHIFT 15 acts as 12 in a short run
task automatic test_alpha_limit();
  prepare(254);
  settings.alpha_shift = 15;
  apply_reset(8);
  configure();
  $display("tb: ALPHA_SHIFT %0d", settings.alpha_shift);

  add_pulse(search_start + 100, 40, 8, 12.0, 1);
  start_stream();
  source.run(0, int'(search_start) + BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  expect_counter(EV_DUPLICATE, 0);
  expect_counter(EV_STALE, 0);
  check_detections();
  detach_model(1);
endtask

task automatic run_window_test(string name, output bit known);
  known = 1;
  case (name)
    "restart_start": test_restart_start(WINDOW_START_OFFSET);
    "restart_start_other": test_restart_start(WINDOW_OTHER_OFFSET);
    "paced_release": test_paced_release();
    "alpha_limit": test_alpha_limit();
    default: known = 0;
  endcase
endtask

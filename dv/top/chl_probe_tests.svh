// Search noise probes

int probe_hit_file;

// Write every hit to a file while the stream runs
task automatic probe_watch_hits();
  forever begin
    @(posedge clk);
    if (rst_n && u_dut.hit.valid && u_dut.hit.ready && u_dut.hit.hit.kind == HIT_HIT && probe_hit_file != 0)
      $fdisplay(
          probe_hit_file,
          "hit %0d %0d %0d %0d",
          u_dut.hit.hit.block_index + u_dut.hit.hit.time_offset,
          u_dut.hit.hit.dm,
          u_dut.hit.hit.width_code,
          u_dut.hit.hit.snr
      );
  end
endtask

// The smoke stimulus with its settings taken from plusargs
//
// +alpha=<shift>  ALPHA_SHIFT (the reset value 6 by default)
// +lead=<blocks>  blocks of extra noise before the first pulse
// +blocks=<n>     blocks searched after the lead (3 by default)
// +nopulses       the smoke pulses are left out, so the noise is the same draw
// +records=<n>    host ring records (4 by default, as smoke)
// +hits=<file>    every hit is written to the file
task automatic test_probe_smoke();
  int lead = 0;
  int blocks = 3;
  int records = 4;
  string hit_path;
  longint unsigned first;

  prepare(254);
  void'($value$plusargs("alpha=%d", settings.alpha_shift));
  void'($value$plusargs("lead=%d", lead));
  void'($value$plusargs("blocks=%d", blocks));
  void'($value$plusargs("records=%d", records));
  settings.cand_records = records;
  if ($value$plusargs("hits=%s", hit_path)) begin
    probe_hit_file = $fopen(hit_path, "w");
    check(probe_hit_file != 0, $sformatf("cannot write %s", hit_path));
  end
  fork
    probe_watch_hits();
  join_none

  apply_reset(8);
  configure();

  // Place the pulses after the lead blocks
  first = search_start + longint'(lead) * BLOCK_SPECTRA;
  $display("tb: probe ALPHA_SHIFT %0d, search start %0d, first pulse block %0d, %0d blocks, %0d records",
           settings.alpha_shift, search_start, first, lead + blocks, records);
  if (!$test$plusargs("nopulses")) begin
    add_pulse(first + 100, 20, 4, 12.0, 1);
    add_pulse(first + 256 + 110, 90, 16, 12.0, 1);
    add_pulse(first + 512 + 60, 120, 8, 12.0, 1);
    add_pulse(first + 512 + 190, 50, 1, 12.0, 1);
  end

  start_stream();
  source.run(0, int'(search_start) + (lead + blocks) * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  check_detections();
  if (probe_hit_file != 0) $fclose(probe_hit_file);
  detach_model(1);
endtask

// Run a probe by name, or report that the name is not one
task automatic run_probe_test(string name, output bit known);
  known = name == "probe_smoke";
  if (known) test_probe_smoke();
endtask

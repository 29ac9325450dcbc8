// Input rate of the reorder window

localparam int RATE_BLOCKS = 8;
localparam int RATE_IDLE_POLLS = 100_000;
localparam int RATE_BURST_MAX = 40;
localparam int RATE_BURST_SWEEPS = 2;
localparam int RATE_JUMP_FIRST = 8;
localparam int RATE_JUMP_LAST = 16;
localparam int RATE_JUMP_LEAD = 64;
localparam int RATE_LAST_INTERVALS = 3;
localparam int RATE_DRAIN_SPECTRA = 64;

// Time each spectrum that ingest sends on with data, and each block end of the base pass
longint unsigned rate_sent[$];
longint unsigned rate_block_ends[$];
bit rate_recording;

always @(posedge clk) begin
  if (rst_n && rate_recording) begin
    if (u_dut.spec.valid && u_dut.spec.ready && u_dut.spec.beat.kind == SPEC_GROUP && u_dut.spec.beat.last)
      rate_sent.push_back(cycle);
    if (u_dut.dd.valid && u_dut.dd.ready && u_dut.dd.sample.block_last && u_dut.dd.sample.tier == '0)
      rate_block_ends.push_back(cycle);
  end
end

// Start a clean stream of single-packet spectra on a memory that answers at once
task automatic rate_start();
  apply_reset(8);
  configure();
  source.packet_channels = NUM_CHANNELS;
  u_mem.latency_min = 1;
  u_mem.latency_max = 1;
  u_mem.withhold_percent = 0;
  vbc.ready_rate = 1.0;
  host.set_enable(1);
endtask

// Disable, wait for idle and return the overflow count of the stream
task automatic rate_stop(output bit [31:0] overflows);
  bit reached;

  host.set_enable(0);
  host.wait_status(STATUS_IDLE, 1'b1, RATE_IDLE_POLLS, reached);
  check(reached, "STATUS.IDLE not set after disable");
  host.read_counter(EV_OVERFLOW, overflows);
endtask

// Send RATE_BLOCKS blocks at one period, and pass when no packet overflows and the last blocks leave stage 2
// at the input's pace
//
// The rings between the stages hold several blocks, so a pipeline that falls behind overflows the window
// only after a longer run. The block ends show it within the run.
task automatic rate_period_trial(int period, output bit kept_up, output real drain_period);
  longint unsigned start;
  longint unsigned interval = 0;
  bit [31:0] overflows;
  int ends;

  rate_start();
  rate_sent.delete();
  rate_block_ends.delete();
  source.period = period;
  start = cycle;
  source.run(0, RATE_BLOCKS * BLOCK_SPECTRA);
  rate_stop(overflows);

  // Take the mean of the last block intervals
  ends = rate_block_ends.size();
  check(ends > RATE_LAST_INTERVALS, $sformatf("only %0d block ends at period %0d", ends, period));
  if (ends > RATE_LAST_INTERVALS)
    interval = (rate_block_ends[ends-1] - rate_block_ends[ends-1-RATE_LAST_INTERVALS]) / RATE_LAST_INTERVALS;
  kept_up = overflows == 0 && interval * 1000 <= longint'(BLOCK_SPECTRA) * period * 1001;

  // Pace of the first spectra sent on with data
  drain_period = 0.0;
  if (rate_sent.size() > RATE_DRAIN_SPECTRA)
    drain_period = real'(rate_sent[RATE_DRAIN_SPECTRA] - rate_sent[0]) / RATE_DRAIN_SPECTRA;
  $display("[%0d] rate: period %0d cycles, %0d spectra in %0d cycles, OVERFLOW %0d, mean of the last block intervals %0d cycles (%0.1f per spectrum), first spectra sent on every %0.1f cycles, %s",
           cycle, period, RATE_BLOCKS * BLOCK_SPECTRA, cycle - start, overflows, interval,
           real'(interval) / BLOCK_SPECTRA, drain_period, kept_up ? "kept up" : "fell behind");
endtask

// Bisect the shortest period that keeps every packet
task automatic rate_sustained(output int sustained);
  int beats = 2 + NUM_CHANNELS / GROUP_CHANNELS;
  int low = beats;
  int high = FULL_RATE_PERIOD * NUM_CHANNELS / MAX_CHANNELS;
  bit kept_up;
  real drain_period;

  rate_period_trial(high, kept_up, drain_period);
  check(kept_up, $sformatf("the block fell behind at the scaled full-rate period of %0d cycles", high));
  rate_period_trial(low, kept_up, drain_period);
  check(!kept_up, "the block kept up with the port's beat rate");
  $display("[%0d] rate: at the port's beat rate ingest sent the first %0d spectra on every %0.1f cycles", cycle,
           RATE_DRAIN_SPECTRA, drain_period);
  while (high - low > 1 && high - low > high / 200) begin
    int middle = (low + high) / 2;
    rate_period_trial(middle, kept_up, drain_period);
    if (kept_up) high = middle;
    else low = middle;
  end
  sustained = high;
  $display("[%0d] rate: sustained period %0d cycles per spectrum (%0d did not), %0d channels", cycle, high, low,
           NUM_CHANNELS);
endtask

// Send bursts at the port's rate, each after the window and the pipeline have drained
task automatic rate_bursts(int sustained, output int longest);
  longint unsigned next = 0;
  bit [31:0] overflows_before;
  bit [31:0] overflows_after;
  int first_failed = RATE_BURST_MAX + 1;

  rate_start();
  for (int sweep = 0; sweep < RATE_BURST_SWEEPS; sweep++) begin
    for (int burst = 1; burst <= RATE_BURST_MAX; burst++) begin
      host.read_counter(EV_OVERFLOW, overflows_before);
      source.period = 0;
      source.run(next, burst);
      next += burst;
      repeat (2 * burst * sustained + BLOCK_SPECTRA) @(posedge clk);
      host.read_counter(EV_OVERFLOW, overflows_after);
      if (overflows_after != overflows_before && burst < first_failed) first_failed = burst;
      $display("[%0d] rate: sweep %0d, burst of %0d spectra from %0d, OVERFLOW %0d", cycle, sweep, burst,
               next - burst, overflows_after - overflows_before);
    end
  end
  rate_stop(overflows_after);
  longest = first_failed - 1;
  $display("[%0d] rate: longest burst at the port's rate without overflow %0d spectra, %0d channels", cycle, longest,
           NUM_CHANNELS);
endtask

// Jump ahead by 8 to 16 spectra within an in-order stream at one period
task automatic rate_jumps(int period, output int shortest);
  longint unsigned next = 0;
  bit [31:0] overflows_before;
  bit [31:0] overflows_after;

  shortest = 0;
  rate_start();
  source.period = period;
  for (int jump = RATE_JUMP_FIRST; jump <= RATE_JUMP_LAST; jump++) begin
    source.run(next, RATE_JUMP_LEAD);
    next += RATE_JUMP_LEAD;
    host.read_counter(EV_OVERFLOW, overflows_before);
    next += jump - 1;
    source.run(next, RATE_JUMP_LEAD);
    next += RATE_JUMP_LEAD;
    host.read_counter(EV_OVERFLOW, overflows_after);
    if (overflows_after != overflows_before && shortest == 0) shortest = jump;
    $display("[%0d] rate: period %0d, jump of %0d spectra past the last one sent, OVERFLOW %0d", cycle, period, jump,
             overflows_after - overflows_before);
  end
  rate_stop(overflows_after);
  $display("[%0d] rate: shortest jump that overflowed at period %0d: %0d (0 for none)", cycle, period, shortest);
endtask

task automatic test_input_rate();
  int sustained;
  int longest;
  int shortest_near;
  int shortest_full;
  int full_period = FULL_RATE_PERIOD * NUM_CHANNELS / MAX_CHANNELS;

  prepare(254);
  rate_recording = 1;
  rate_sustained(sustained);
  rate_bursts(sustained, longest);
  rate_jumps(sustained, shortest_near);
  rate_jumps(full_period, shortest_full);
  $display("rate: %0d channels, sustained %0d cycles per spectrum, longest burst %0d spectra, shortest overflowing jump %0d at %0d cycles and %0d at %0d cycles",
           NUM_CHANNELS, sustained, longest, shortest_near, sustained, shortest_full, full_period);
endtask

task automatic run_rate_test(string name, output bit known);
  known = 1;
  case (name)
    "input_rate": test_input_rate();
    default: known = 0;
  endcase
endtask

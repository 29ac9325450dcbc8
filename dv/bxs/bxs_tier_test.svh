// Boxcar search tier passes
//
// Included in the testbench module after its drive and check helpers.

localparam int NUM_TIER_DMS = NUM_DMS / 2;
localparam int TIER_BLOCKS = 16;
localparam int TIER_RESTART = 13;
localparam int TIER_JUMP = 3;
localparam int TIER_LEAD = 64;
localparam int TIER_SWEEP_MAX = 8447;
localparam longint TIER_FIRST_INDEX = 64'h0000_0123_4567_0500;
localparam int CLIP_TRIAL = 3;
localparam int LEAD_TRIAL = 4;
localparam int LEAD_FLAG_TRIAL = 5;
localparam int TIER_SPAN_FIRST = 8;
localparam int TIER_SPAN_TRIALS = 6;
localparam int BUDGET_FIRST = 3;
localparam int BUDGET_BLOCKS = 2;
localparam int PASS_SLACK = 8;

int tier_span_sweep[TIER_SPAN_TRIALS] = '{0, 1, 32, 33, 257, TIER_SWEEP_MAX};
int lead_blocks[3] = '{6, 10, 12};
int lead_flag_blocks[3] = '{3, 7, 11};
int tier_series[NUM_TIERS][NUM_TIER_DMS][];
bit tier_series_flag[NUM_TIERS][NUM_TIER_DMS][];
longint tier_origin[NUM_TIERS];

// Blocks follow on, except for a jump that restarts the stream
function automatic longint tier_block_index(int i);
  return TIER_FIRST_INDEX + longint'(i + (i >= TIER_RESTART ? TIER_JUMP : 0)) * BLOCK_SPECTRA;
endfunction

// Tier 2 is off for block 5 and tier 1 for block 9
function automatic bit tier_enabled(int i, int tier);
  if (tier == 2 && i == 5) return 0;
  if (tier == 1 && i == 9) return 0;
  return 1;
endfunction

// Storm vetoes: of the base pass of blocks 4 and 14, of tier 2's pass of block 8 and of tier 3's
// pass of block 9
function automatic bit tier_vetoed(int i, int tier);
  return (tier == 0 && (i == 4 || i == 14)) || (tier == 2 && i == 8) || (tier == 3 && i == 9);
endfunction

// Build one continuous series per tier and trial over tier time
task automatic build_tier_series();
  for (int t = 0; t < NUM_TIERS; t++) begin
    int factor = 2 << t;
    longint length;
    tier_origin[t] = tier_block_index(0) / factor - TIER_LEAD;
    length = (tier_block_index(TIER_BLOCKS - 1) + BLOCK_SPECTRA) / factor - tier_origin[t];
    for (int d = 0; d < NUM_TIER_DMS; d++) begin
      longint mean = draw(-60, 60);
      longint sigma = draw(20, 300);
      tier_series[t][d] = new[length];
      tier_series_flag[t][d] = new[length];
      for (int x = 0; x < length; x++) begin
        tier_series[t][d][x] = clamp_x(mean + (gaussian() * sigma) / 65536);
        tier_series_flag[t][d][x] = 0;
      end

      // Pulses of every width
      for (int p = 0; p < 3; p++) begin
        int width = draw(1, 64);
        int start = draw(0, int'(length) - width);
        longint snr = draw(6, 30);
        for (int x = start; x < start + width; x++) begin
          tier_series[t][d][x] =
              clamp_x(tier_series[t][d][x] + (snr * sigma) / longint'($sqrt(real'(width)) + 0.5));
        end
      end

      // Runs of flagged samples
      if (d % 5 == 1) begin
        for (int r = 0; r < 6; r++) begin
          int start = draw(0, int'(length) - 12);
          int run_length = draw(1, 10);
          for (int x = start; x < start + run_length; x++) begin
            tier_series_flag[t][d][x] = 1;
            tier_series[t][d][x] = 0;
          end
        end
      end
    end

    // Outliers that turn the clip off in the super-block after the one that holds block 4
    for (int x = 0; x < length; x++) begin
      tier_series[t][CLIP_TRIAL][x] = x % 2 == 0 ? 50 : -50;
      tier_series_flag[t][CLIP_TRIAL][x] = 0;
      tier_series[t][LEAD_TRIAL][x] = x % 2 == 0 ? 50 : -50;
      tier_series_flag[t][LEAD_TRIAL][x] = 0;
    end
    for (int i = 0; i < 40; i++) begin
      longint x = tier_block_index(4) / factor - tier_origin[t] + 2 * i;
      tier_series[t][CLIP_TRIAL][x] = i % 2 == 0 ? 1000 : -1000;
    end

    // Pulses across the start of a pass, found with boxcars that reach into the lead-in
    foreach (lead_blocks[n]) begin
      longint first = tier_block_index(lead_blocks[n]) / factor - tier_origin[t];
      for (longint x = first - 3; x <= first + 4; x++) tier_series[t][LEAD_TRIAL][x] = 250;
    end

    // Flagged lead-in samples
    foreach (lead_flag_blocks[n]) begin
      longint first = tier_block_index(lead_flag_blocks[n]) / factor - tier_origin[t];
      for (longint x = first - 20; x < first; x++) begin
        tier_series_flag[t][LEAD_FLAG_TRIAL][x] = 1;
        tier_series[t][LEAD_FLAG_TRIAL][x] = 0;
      end
    end

    // Means that step by 40 from one super-block to the next, for the span rule
    for (int c = 0; c < TIER_SPAN_TRIALS; c++) begin
      for (int x = 0; x < length; x++) begin
        longint tier_time = tier_origin[t] + x;
        tier_series[t][TIER_SPAN_FIRST+c][x] = ((tier_time >> 8) % 2 == 1 ? 40 : -40) +
            (x % 2 == 0 ? 50 : -50);
        tier_series_flag[t][TIER_SPAN_FIRST+c][x] = 0;
      end
    end
  end
endtask

// Cut the passes of blocks first to first + count - 1 from the series
task automatic build_tier_passes(input int first, input int count);
  passes.delete();
  for (int i = first; i < first + count; i++) begin
    for (int tier = 0; tier <= NUM_TIERS; tier++) begin
      bxs_pass p;
      if (tier != 0 && !tier_enabled(i, tier)) continue;
      p = new();
      p.tier = tier;
      p.block = i;
      p.index = tier_block_index(i);
      p.bank = (i / 4) % 2 == 1;
      p.fault = i == 7;
      p.flush = i == 8;
      for (int k = 0; k < NUM_TIERS; k++) p.enabled[k] = tier_enabled(i, k + 1);
      p.veto = tier_vetoed(i, tier);
      p.trials = tier == 0 ? NUM_DMS : NUM_TIER_DMS;
      p.samples = tier == 0 ? BLOCK_SPECTRA : TIER_LEAD + BLOCK_SPECTRA / (1 << tier);
      p.value = new[p.trials];
      p.flag = new[p.trials];
      p.sweep = new[p.trials];
      for (int d = 0; d < p.trials; d++) begin
        p.value[d] = new[p.samples];
        p.flag[d]  = new[p.samples];
        if (tier == 0) begin
          // Keep each trial's noise from block to block
          longint mean = longint'((d * 37) % 200) - 100;
          longint sigma = 20 + longint'((d * 53) % 380);
          p.sweep[d] = draw(0, (1 << SWEEP_W) - 1);
          for (int x = 0; x < p.samples; x++) begin
            p.value[d][x] = clamp_x(mean + (gaussian() * sigma) / 65536);
            p.flag[d][x]  = 0;
          end
          if (d % 4 == 0) begin
            int start = draw(0, BLOCK_SPECTRA - 16);
            for (int x = start; x < start + 16; x++)
            p.value[d][x] = clamp_x(p.value[d][x] + 8 * sigma);
          end
        end else begin
          longint first_x = p.index / (1 << tier) - TIER_LEAD - tier_origin[tier-1];
          p.sweep[d] = draw(0, TIER_SWEEP_MAX);
          if (d >= TIER_SPAN_FIRST && d < TIER_SPAN_FIRST + TIER_SPAN_TRIALS) begin
            p.sweep[d] = tier_span_sweep[d-TIER_SPAN_FIRST];
          end
          for (int x = 0; x < p.samples; x++) begin
            p.value[d][x] = tier_series[tier-1][d][first_x+x];
            p.flag[d][x]  = tier_series_flag[tier-1][d][first_x+x];
          end
        end
      end
      passes.push_back(p);
    end
  end
endtask

// Expected output of the passes, with the vetoes learned after each vetoed pass
task automatic run_tier_model();
  model = new(NUM_DMS);
  model.min_count = cfg.bxs_min_count;
  model.clip = cfg.bxs_clip;
  model.out_frac = cfg.bxs_out_frac;
  foreach (passes[n]) begin
    bxs_pass p = passes[n];
    int threshold[NUM_WIDTHS];
    int value_copy[][];
    bit flag_copy[][];
    int sweep_copy[];
    value_copy = p.value;
    flag_copy  = p.flag;
    sweep_copy = p.sweep;
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      threshold[k] = p.tier == 0 ? threshold_table[p.bank][k] : tier_table[p.bank][p.tier-1][k];
    end
    if (p.tier == 0) begin
      model.run_block(p.index, p.fault, p.flush, threshold, value_copy, flag_copy, sweep_copy);
    end else begin
      model.run_tier_pass(p.tier, p.index, p.fault, p.flush, threshold, value_copy, flag_copy,
                          sweep_copy);
    end
    p.records_through = model.records.size();
    p.states_through  = model.state_dm.size();
    if (p.veto && p.tier == 0) begin
      model.set_span(p.index);
      model.set_tier_spans(p.index, p.enabled);
    end else if (p.veto) begin
      model.set_tier_span(p.tier, p.index);
    end
  end
  expected_records = model.records.size();
  expected_states  = model.state_dm.size();
  $display("Model: %0d passes, %0d records, %0d base hits, tier hits %0d %0d %0d", passes.size(),
           model.records.size(), model.hits, model.tier_hits[0], model.tier_hits[1],
           model.tier_hits[2]);
  $display(
      "Model: %0d hits reach into the lead-in, %0d tier streams start in a super-block, %0d super-blocks closed",
      model.lead_hits, model.tier_mid_starts, model.tier_closes);
  $display(
      "Model: %0d tier trials resumed, %0d with valid statistics, %0d turned the clip off, %0d means unheld in a span, %0d held outside it",
      model.tier_resumed, model.tier_valid_trials, model.tier_heavy, model.tier_span_unheld,
      model.tier_span_outside_held);
endtask

// Release a storm veto of the pass once its records and statistics are out
task automatic pulse_pass_span(input bxs_pass p);
  int records_through = p.records_through;
  int states_through = p.states_through;
  dd.valid <= 1'b0;
  wait (record_index >= records_through && state_index >= states_through);
  @(posedge clk);
  span_set   <= 1'b1;
  span_tier  <= TIER_W'(p.tier);
  span_index <= p.index;
  @(posedge clk);
  span_set   <= 1'b0;
  span_tier  <= '0;
  span_index <= '0;
  $display("[%0d] span set after tier %0d of block %0d", cycle, p.tier, p.block);
endtask

task automatic drive_passes();
  driving = 1;
  foreach (passes[n]) begin
    bxs_pass p = passes[n];
    $display("[%0d] tier %0d of block %0d at index 0x%0h, bank %0d", cycle, p.tier, p.block,
             p.index, p.bank);
    for (int d = 0; d < p.trials; d++) begin
      for (int x = 0; x < p.samples; x++) begin
        while (draw(
            0, 99
        ) < gap_pct) begin
          dd.valid <= 1'b0;
          @(posedge clk);
        end
        dd.valid <= 1'b1;
        dd.sample.tier <= TIER_W'(p.tier);
        dd.sample.dm <= DM_W'(d);
        dd.sample.sweep <= SWEEP_W'(p.sweep[d]);
        dd.sample.time_offset <= BLOCK_W'(x);
        dd.sample.value <= S2_SUM_W'(p.value[d][x]);
        dd.sample.flag <= p.flag[d][x];
        dd.sample.dm_first <= x == 0;
        dd.sample.dm_last <= x == p.samples - 1;
        dd.sample.block_last <= x == p.samples - 1 && d == p.trials - 1;
        dd.sample.block_index <= p.index;
        dd.sample.bank <= p.bank;
        dd.sample.fault <= p.fault;
        dd.sample.flush <= p.flush;
        @(negedge clk);
        while (!dd.ready && !abort_drive) @(negedge clk);
        if (abort_drive) begin
          dd.valid <= 1'b0;
          dd.sample.tier <= '0;
          driving = 0;
          return;
        end
        @(posedge clk);
      end
    end
    if (span_pulses && p.veto) pulse_pass_span(p);
  end
  dd.valid <= 1'b0;
  dd.sample.tier <= '0;
  driving = 0;
endtask

task automatic settle_passes();
  int base_passes = 0;
  foreach (passes[n]) if (passes[n].tier == 0) base_passes++;
  wait (record_index >= expected_records && state_index >= expected_states);
  repeat (100) @(posedge clk);
  check(record_index == expected_records, $sformatf(
        "record count %0d, expected %0d", record_index, expected_records));
  check(state_index == expected_states, $sformatf(
        "statistics count %0d, expected %0d", state_index, expected_states));
  check(hit_events == model.hits, $sformatf(
        "base hit events %0d, expected %0d", hit_events, model.hits));
  check(block_events == base_passes, "base block events");
  check(block_starts == passes.size(), $sformatf(
        "pass starts %0d, expected %0d", block_starts, passes.size()));
  for (int k = 0; k < NUM_TIERS; k++) begin
    check(tier_hit_events[k] == model.tier_hits[k], $sformatf(
          "tier %0d hit events %0d, expected %0d", k + 1, tier_hit_events[k], model.tier_hits[k]));
    check(tier_pass_events[k] == model.tier_passes[k], $sformatf(
          "tier %0d pass events %0d, expected %0d", k + 1, tier_pass_events[k], model.tier_passes[k]
          ));
  end
endtask

task automatic run_tier_test();
  restart_quietly();
  tier_run  = 1;
  gap_pct   = draw(0, 20);
  ready_pct = draw(30, 100);
  $display("[%0d] tier passes, %0d%% input gaps, %0d%% output ready", cycle, gap_pct, ready_pct);
  build_tier_series();
  build_tier_passes(0, TIER_BLOCKS);
  run_tier_model();

  // Check the stimulus reaches the cases it is meant to
  for (int k = 0; k < NUM_TIERS; k++) check(model.tier_hits[k] > 20, "stimulus raises tier hits");
  check(model.lead_hits > 0, "stimulus raises hits whose boxcar reaches into the lead-in");
  check(model.tier_mid_starts >= 3, "stimulus starts tier streams within a super-block");
  check(model.tier_resumed > 0, "stimulus resumes the sums of a super-block");
  check(model.tier_heavy > 0, "stimulus turns the clip off after outliers");
  check(model.tier_span_unheld > 0, "stimulus takes a tier mean unheld in a span");
  check(model.tier_span_outside_held > 0, "stimulus holds a tier mean outside a valid span");

  clear_counts();
  checking = 1;
  span_pulses = 1;
  rst_n <= 1'b1;
  drive_passes();
  $display("[%0d] all tier passes sent", cycle);
  settle_passes();

  // Reset in the middle of a tier pass, then run two blocks at full rate and count the cycles of
  // every pass
  checking = 0;
  span_pulses = 0;
  fork
    drive_passes();
  join_none
  wait (dd.valid && dd.sample.tier == 2'd2 && dd.sample.dm == DM_W'(NUM_TIER_DMS / 2));
  $display("[%0d] reset during a tier pass", cycle);
  abort_drive = 1;
  rst_n <= 1'b0;
  wait (!driving);
  @(posedge clk);
  repeat (4) begin
    @(posedge clk);
    check(!hit.valid && !dd.ready, "quiet in reset");
  end
  abort_drive = 0;
  gap_pct = 0;
  ready_pct = 100;
  build_tier_passes(BUDGET_FIRST, BUDGET_BLOCKS);
  run_tier_model();
  clear_counts();
  checking = 1;
  rst_n <= 1'b1;
  drive_passes();
  $display("[%0d] all tier passes sent at full rate", cycle);
  settle_passes();
  foreach (passes[n]) begin
    longint taken = passes[n].last_cycle - passes[n].first_cycle + 1;
    longint samples = longint'(passes[n].trials) * passes[n].samples;
    $display("Tier %0d pass of block %0d: %0d samples in %0d cycles", passes[n].tier,
             passes[n].block, samples, taken);
    if (passes[n].tier != 0) begin
      check(taken <= samples + PASS_SLACK, $sformatf(
            "tier %0d pass takes %0d cycles for %0d samples", passes[n].tier, taken, samples));
    end
  end
  tier_run = 0;
endtask

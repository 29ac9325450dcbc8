// Tier edge tests

// Tiers 1, 2 and 3 search on valid statistics from blocks 6, 12 and 24
localparam int TIER_EDGE_TOP_TRIAL = TIER_TRIALS - 1;
localparam int TIER_EDGE_TOP2_BLOCK = 12;
localparam int TIER_EDGE_TOP3_BLOCK = 24;
localparam int TIER_EDGE_STORM_BLOCK = 25;
localparam int TIER_EDGE_BLOCKS = 28;

// Narrow tier-1 pulses of the tier's own storm in block 9, two trials each crossed three times
//
// Hits that join a cluster carried into the block are no events, and a narrow tier pulse raises hits in every trial
// of its tier, up to the sweep difference before its time in the lower trials. The pulses therefore lie in trials
// 24 and 40, whose sweeps exceed trial 0's by at most 36 tier samples, at tier times 40 or more into the block, so no
// hit of them reaches the block before. The times are 36 tier samples apart, so the narrow hits of one pulse lie
// more than DELTA_T after those of the one before. The base sees the pulses only smeared, in wide boxcars that are
// no narrow events, and tier 2 has no valid statistics yet.
localparam int TIER_EDGE_OWN_TIER = 1;
localparam int TIER_EDGE_OWN_BLOCK = 9;
localparam int TIER_EDGE_OWN_TRIALS = 2;
localparam int TIER_EDGE_OWN_TRIAL_FIRST = 24;
localparam int TIER_EDGE_OWN_TRIAL_STEP = 16;
localparam int TIER_EDGE_OWN_TIMES = 3;
localparam int TIER_EDGE_OWN_TIME_FIRST = 40;
localparam int TIER_EDGE_OWN_TIME_STEP = 36;
localparam int TIER_EDGE_OWN_WIDTH = 1;
localparam real TIER_EDGE_OWN_SNR = 16.0;

// Storm measure of the base, in samples
localparam int TIER_EDGE_RUN_SPAN = 224;
localparam int TIER_EDGE_NARROW_WIDTH = 8;

// Storm vetoes seen in the records, the base ones by block index
bit tier_edge_base_vetoed[longint unsigned];
typedef struct {
  int tier;
  longint unsigned index;
} tier_edge_veto_t;
tier_edge_veto_t tier_edge_vetoes[$];

function automatic bit tier_edge_vetoed(int tier, longint unsigned index);
  foreach (tier_edge_vetoes[v]) if (tier_edge_vetoes[v].tier == tier && tier_edge_vetoes[v].index == index) return 1;
  return 0;
endfunction

// Tell whether a hit is a span hit of the storm vetoes seen
//
// A base veto sets the span of the base and of every tier, whose passes of that block and the next absorb. A veto of
// a tier pass sets that tier's span only, and its next two passes absorb. The latest veto holds the span.
function automatic bit tier_edge_span_hit(hit_t hit);
  int tier = int'(hit.tier);
  longint block = longint'(hit.block_index);
  longint veto_block = -1;
  longint absorb_first;
  longint span_end;
  longint hit_time;
  longint boxcar_first;
  bit absorbing;

  if (tier == 0) return storm_span_hit(hit, tier_edge_base_vetoed);

  foreach (tier_edge_vetoes[v]) begin
    longint index = longint'(tier_edge_vetoes[v].index);
    if (tier_edge_vetoes[v].tier == 0 && index <= block && index > veto_block) begin
      veto_block   = index;
      absorb_first = index;
    end else if (tier_edge_vetoes[v].tier == tier && index < block && index >= veto_block) begin
      veto_block   = index;
      absorb_first = index + BLOCK_SPECTRA;
    end
  end
  if (veto_block < 0) return 0;

  span_end = ((veto_block + BLOCK_SPECTRA) >> tier) - 1;
  hit_time = (block >> tier) - TIER_LEAD_IN + longint'(hit.time_offset);
  boxcar_first = hit_time - longint'(hit.sweep) - (longint'(1) << hit.width_code) + 1;
  absorbing = block >= absorb_first && block < absorb_first + STORM_ABSORBING_BLOCKS * BLOCK_SPECTRA;
  return (absorbing || int'(hit.sweep) < STORM_SPAN_SWEEP) && boxcar_first <= span_end;
endfunction

// Count the narrow and run events of one pass on the hit stream, before clustering
//
// Clustering leaves out the events of absorbed hits and of hits that join a carried cluster, and adds one for every
// cluster opened, so these counts are shown beside the veto and are not checked.
function automatic void tier_edge_trial_events(int tier, longint unsigned index, output int narrow_events,
                                               output int run_events);
  int run_span = TIER_EDGE_RUN_SPAN / tier_factor_of(tier);
  int trial = -1;
  longint run_first;
  longint run_last;
  longint narrow_last;
  bit narrow_seen;

  narrow_events = 0;
  run_events = 0;
  foreach (corner_hits[h]) begin
    hit_t hit = corner_hits[h];
    longint hit_time = longint'(hit.time_offset);
    bit span;
    bit split = 0;
    if (int'(hit.tier) != tier || hit.block_index != index) continue;
    span = tier_edge_span_hit(hit);

    // Follow the runs of the trial
    if (int'(hit.dm) != trial) begin
      trial = int'(hit.dm);
      run_first = hit_time;
      narrow_seen = 0;
    end else if (hit_time > run_last + settings.delta_t) begin
      run_first = hit_time;
    end else if (!span && hit_time - run_first >= run_span) begin
      run_first = hit_time;
      split = 1;
    end
    run_last = hit_time;
    if (span) continue;

    // Follow the narrow hits of the trial, a hit counting once
    if ((1 << hit.width_code) <= TIER_EDGE_NARROW_WIDTH) begin
      if (!split && narrow_seen && hit_time > narrow_last + settings.delta_t) narrow_events++;
      narrow_seen = 1;
      narrow_last = hit_time;
    end
    if (split) run_events++;
  end
endfunction

// A tier pass vetoed for its own storm, a base storm where tier 3 searches, and a pulse at the top trial of tiers 2
// and 3
//
// The narrow tier-1 pulses of block 9 raise more than STORM_LIMIT events in tier 1's pass and nothing in the base
// pass. The broadband impulses of block 25 give a base veto, whose span every tier absorbs, tier 3 on valid
// statistics. The top-trial pulses lie before each storm and its span.
task automatic test_tier_edge();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS];
  int tier_records[CASE_TIERS + 1];
  longint unsigned own_index = TIER_EDGE_OWN_BLOCK * BLOCK_SPECTRA;
  longint unsigned storm_index = TIER_EDGE_STORM_BLOCK * BLOCK_SPECTRA;
  int storm_hits[CASE_TIERS + 1];
  int span_hits[CASE_TIERS + 1];
  int expected_span = 0;
  int vetoes = 0;
  bit [31:0] value;

  tier_prepare(tiles);
  settings.alpha_shift = STORM_SLOW_ALPHA;
  settings.clip_sq = STORM_OPEN_CLIP_SQ;
  apply_reset(8);
  storm_take_default_limit();
  tier_configure(7);
  $display("tb: ALPHA_SHIFT %0d, CLIP_SQ 0x%02h, tier-1 storm at %0d, base storm at %0d", settings.alpha_shift,
           settings.clip_sq, own_index, storm_index);

  // Place the top-trial pulses
  tier_add_pulse(2, TIER_EDGE_TOP_TRIAL, TIER_EDGE_TOP2_BLOCK * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);
  tier_add_pulse(3, TIER_EDGE_TOP_TRIAL, TIER_EDGE_TOP3_BLOCK * BLOCK_SPECTRA + 96, TIER_WIDTH, TIER3_SNR);

  // Place the tier-1 storm, whose pulses give no record in the vetoed pass
  for (int t = 0; t < TIER_EDGE_OWN_TRIALS; t++) begin
    for (int s = 0; s < TIER_EDGE_OWN_TIMES; s++) begin
      int trial = TIER_EDGE_OWN_TRIAL_FIRST + TIER_EDGE_OWN_TRIAL_STEP * t;
      int time_in_block = TIER_EDGE_OWN_TIME_FIRST + TIER_EDGE_OWN_TIME_STEP * s;
      tier_add_pulse(TIER_EDGE_OWN_TIER, trial, own_index + tier_factor_of(TIER_EDGE_OWN_TIER) * time_in_block,
                     TIER_EDGE_OWN_WIDTH, TIER_EDGE_OWN_SNR);
      tier_pulses[tier_pulses.size()-1].absent = 1;
    end
  end

  storm_add_impulses(storm_index);

  corner_hits.delete();
  corner_triggers.delete();
  corner_record_cycles.delete();
  fork
    corner_watch_outputs();
  join_none
  tier_start_stream();
  source.run(0, TIER_EDGE_BLOCKS * BLOCK_SPECTRA);
  stop_stream();

  // Check the tier counters against the model, every tier searching every block
  foreach (passes[k]) passes[k] = TIER_EDGE_BLOCKS;
  tier_check_run(passes);
  tier_check_records(records_seen, tier_records);

  // Collect the storm vetoes
  tier_edge_base_vetoed.delete();
  tier_edge_vetoes.delete();
  foreach (records_seen[r]) begin
    cand_record_t record = cand_record_t'(records_seen[r]);
    int tier = int'(record.flags[6:TIER_FLAG_LOW]);
    if (!record.flags[CAND_FLAG_VETO]) continue;
    vetoes++;
    if (record.flags[CAND_FLAG_STORM]) begin
      tier_edge_veto_t veto;
      veto.tier  = tier;
      veto.index = record.peak_index;
      tier_edge_vetoes.push_back(veto);
      if (tier == 0) tier_edge_base_vetoed[record.peak_index] = 1'b1;
    end
    $display("tb: veto record %0d: tier %0d, block %0d, flags 0x%02h, %0d hits", record.sequence_number, tier,
             record.peak_index, record.flags, record.hits);
  end

  // Tier 1 vetoed on its own in block 9, the base pass of that block not
  for (int k = 0; k <= TIER_EDGE_OWN_TIER; k += TIER_EDGE_OWN_TIER) begin
    int narrow_events;
    int run_events;
    tier_edge_trial_events(k, own_index, narrow_events, run_events);
    $display("[%0d] tb: tier %0d pass of block %0d: %0d narrow and %0d run events before clustering", cycle, k,
             TIER_EDGE_OWN_BLOCK, narrow_events, run_events);
  end
  for (int k = 0; k <= CASE_TIERS; k++) begin
    bit expected = k == TIER_EDGE_OWN_TIER;
    check(tier_edge_vetoed(k, own_index) == expected, $sformatf(
          "tier %0d pass of block %0d: storm veto %0d, expected %0d", k, TIER_EDGE_OWN_BLOCK, !expected, expected));
    if (k == 0) continue;
    host.read_ok(TIER_REG_COUNT + 16'(TIER_REG_STRIDE * (k - 1) + 4 * 2), value);
    check(value == 32'(expected), $sformatf("tier %0d VETO %0d, expected %0d", k, value, expected));
  end

  // The base storm vetoed in the base pass only
  check(tier_edge_vetoed(0, storm_index), $sformatf("no base storm veto of block %0d", TIER_EDGE_STORM_BLOCK));
  check(vetoes == 2, $sformatf("%0d veto records, expected the tier-1 one and the base one", vetoes));
  expect_counter(EV_VETO, 1);

  // Span hits of the base and of every tier against SPAN
  foreach (storm_hits[k]) begin
    storm_hits[k] = 0;
    span_hits[k]  = 0;
  end
  foreach (corner_hits[h]) begin
    int tier = int'(corner_hits[h].tier);
    if (tier > CASE_TIERS) continue;
    if (corner_hits[h].block_index == storm_index) storm_hits[tier]++;
    if (tier_edge_span_hit(corner_hits[h])) begin
      span_hits[tier]++;
      expected_span++;
    end
  end
  for (int k = 0; k <= CASE_TIERS; k++)
    $display("[%0d] tb: tier %0d: %0d hits in the storm block, %0d span hits", cycle, k, storm_hits[k], span_hits[k]);
  check(storm_hits[CASE_TIERS] > 0 && span_hits[CASE_TIERS] > 0, $sformatf(
        "tier 3: %0d hits in the storm block and %0d span hits, its span must absorb the impulses",
        storm_hits[CASE_TIERS],
        span_hits[CASE_TIERS]
        ));
  host.read_counter(EV_SPAN, value);
  check(value == expected_span, $sformatf("SPAN %0d, the hit stream holds %0d span hits", value, expected_span));
`ifndef CHL_NO_MODEL
  check(model.counter("SPAN") == value, $sformatf(
        "SPAN %0d, the reference model counts %0d", value, model.counter("SPAN")));
`endif

  tier_close();
endtask

task automatic run_tier_edge_test(string name, output bit known);
  known = name == "tier_edge";
  if (known) test_tier_edge();
endtask

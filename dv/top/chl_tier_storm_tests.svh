// Tier storm tests

// Tiers 1 and 2 search on valid statistics from blocks 6 and 12, so the storm is placed in block 12. Tier 3 has
// none before block 24, which would double the run, and raises no hit here.
localparam int TIER_STORM_BLOCK = 12;
localparam int TIER_STORM_AFTER_BLOCKS = 2;
localparam int TIER_STORM_SEARCHING = 2;
localparam int TIER_STORM_ABSORBING = 2;
localparam real TIER_STORM_FALSE_SNR = 8.0;

// Tell whether a tier hit is a span hit of the base veto of the storm block
//
// The base veto sets every enabled tier's span at the last tier sample of the block. The tier absorbs in its pass of
// that block and the next one, and in any later pass in a trial whose sweep is shorter than SPAN_SWEEP tier samples,
// which holds for every trial of these tables. Hit times count in tier samples from the pass's lead-in.
function automatic bit tier_storm_span_hit(hit_t hit, longint unsigned storm_index);
  int tier = int'(hit.tier);
  longint span_end = longint'((storm_index + BLOCK_SPECTRA) >> tier) - 1;
  longint hit_time = longint'(hit.block_index >> tier) - TIER_LEAD_IN + longint'(hit.time_offset);
  longint boxcar_first = hit_time - longint'(hit.sweep) - (longint'(1) << hit.width_code) + 1;
  bit absorbing = hit.block_index >= storm_index &&
      hit.block_index < storm_index + TIER_STORM_ABSORBING * BLOCK_SPECTRA;
  return (absorbing || int'(hit.sweep) < STORM_SPAN_SWEEP) && hit.block_index >= storm_index &&
      boxcar_first <= span_end;
endfunction

// Count the span hits on the hit stream, base and tiers, and each tier's hits in the storm block
function automatic int tier_storm_span_count(longint unsigned storm_index, ref int storm_hits[CASE_TIERS + 1],
                                             ref int span_hits[CASE_TIERS + 1]);
  bit vetoed[longint unsigned];
  int count = 0;

  vetoed[storm_index] = 1'b1;
  foreach (storm_hits[k]) begin
    storm_hits[k] = 0;
    span_hits[k]  = 0;
  end
  foreach (corner_hits[h]) begin
    int tier = int'(corner_hits[h].tier);
    bit span;
    if (corner_hits[h].kind != HIT_HIT || tier > CASE_TIERS) continue;
    if (corner_hits[h].block_index == storm_index) storm_hits[tier]++;
    span = (tier == 0) ? storm_span_hit(corner_hits[h], vetoed) : tier_storm_span_hit(corner_hits[h], storm_index);
    if (span) begin
      span_hits[tier]++;
      count++;
    end
  end
  return count;
endfunction

// Check that a train of impulses in one block is vetoed once, in the base pass, with every tier enabled
//
// The base veto sets the span of every tier, whose passes of the storm block and the next absorb the impulses. The
// plateau of tier 2 reaches into its third pass after the veto, block 14, the last block sent, where the sweep bound
// keeps absorbing it. No tier pass is vetoed.
task automatic test_tier_storm();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS];
  longint unsigned storm_index = TIER_STORM_BLOCK * BLOCK_SPECTRA;
  int blocks = TIER_STORM_BLOCK + 1 + TIER_STORM_AFTER_BLOCKS;
  int storm_hits[CASE_TIERS + 1];
  int span_hits[CASE_TIERS + 1];
  int expected_span;
  int vetoes = 0;
  int unmatched = 0;
  bit [31:0] value;

  tier_prepare(tiles);
  settings.alpha_shift = STORM_SLOW_ALPHA;
  settings.clip_sq = STORM_OPEN_CLIP_SQ;
  apply_reset(8);
  storm_take_default_limit();
  tier_configure(7);
  $display("tb: ALPHA_SHIFT %0d, CLIP_SQ 0x%02h, storm at %0d", settings.alpha_shift, settings.clip_sq, storm_index);
  storm_add_impulses(storm_index);

  corner_hits.delete();
  corner_triggers.delete();
  corner_record_cycles.delete();
  fork
    corner_watch_outputs();
  join_none
  tier_start_stream();
  source.run(0, blocks * BLOCK_SPECTRA);
  stop_stream();
  expect_counter(EV_OVERFLOW, 0);

  // Tier counters bit for bit against the model, every tier searching every block
  foreach (passes[k]) begin
    passes[k] = blocks;
    check(tier_partial_beats[k] > 0, $sformatf("tier %0d wrote no partial beat", k + 1));
  end
  tier_check_counters(passes);
  for (int k = 1; k <= CASE_TIERS; k++) begin
    host.read_ok(TIER_REG_COUNT + 16'(TIER_REG_STRIDE * (k - 1) + 4 * 2), value);
    check(value == 0, $sformatf("tier %0d VETO %0d, the storm is vetoed in the base pass only", k, value));
  end

  // One veto, of the base pass of the storm block, with the storm flag
  foreach (records_seen[r]) begin
    cand_record_t record = cand_record_t'(records_seen[r]);
    int tier = int'(record.flags[6:TIER_FLAG_LOW]);
    tier_check_record_fields(record);
    $display("tb: record %0d: tier %0d, peak %0d, trial %0d, width %0d, flags 0x%02h, S/N %0.2f, %0d hits",
             record.sequence_number, tier, record.peak_index, record.dm, record.width, record.flags,
             real'(record.snr) / 256.0, record.hits);
    if (record.flags[CAND_FLAG_VETO]) begin
      vetoes++;
      check(tier == 0 && record.peak_index == storm_index && record.flags[CAND_FLAG_STORM], $sformatf(
            "veto record %0d of tier %0d for block %0d, flags 0x%02h: only a storm veto of the base pass of block %0d expected",
            record.sequence_number,
            tier,
            record.peak_index,
            record.flags,
            storm_index
            ));
    end else if (real'(record.snr) / 256.0 > TIER_STORM_FALSE_SNR) begin
      bit matched = 0;
      foreach (tier_pulses[p]) if (tier_record_matches(record, tier_pulses[p], tier)) matched = 1;
      if (!matched) unmatched++;
      check(matched, $sformatf(
            "record %0d of tier %0d (peak %0d, trial %0d, S/N %0.2f) belongs to no pulse",
            record.sequence_number,
            tier,
            record.peak_index,
            record.dm,
            real'(record.snr) / 256.0
            ));
    end
  end
  check(vetoes == 1, $sformatf("%0d veto records, expected one", vetoes));
  expect_counter(EV_VETO, 1);
  check(host.irq_seen[IRQ_VETO], "IRQ_STATUS.VETO not seen");
  $display("[%0d] tb: %0d records, %0d vetoes, %0d above S/N %0.1f with no pulse", cycle, records_seen.size(), vetoes,
           unmatched, TIER_STORM_FALSE_SNR);

  // Span hits of the base and of the tiers, against SPAN
  //
  // The base raises no hit after the storm block at this size, so only the tiers, whose passes of the storm block
  // follow the base veto, must hold span hits.
  expected_span = tier_storm_span_count(storm_index, storm_hits, span_hits);
  for (int k = 0; k <= CASE_TIERS; k++)
    $display("[%0d] tb: tier %0d: %0d hits in the storm block, %0d span hits", cycle, k, storm_hits[k], span_hits[k]);
  for (int k = 0; k <= TIER_STORM_SEARCHING; k++) begin
    check(storm_hits[k] > 0 && (k == 0 || span_hits[k] > 0), $sformatf(
          "tier %0d: %0d hits in the storm block and %0d span hits, the impulses must reach the search and be absorbed",
          k,
          storm_hits[k],
          span_hits[k]
          ));
  end
  host.read_ok(TIER_REG_COUNT + 16'(TIER_REG_STRIDE * (CASE_TIERS - 1)), value);
  check(value == 0, $sformatf("tier %0d HITS %0d before its statistics are valid", CASE_TIERS, value));
  host.read_counter(EV_SPAN, value);
  check(value == expected_span, $sformatf("SPAN %0d, the hit stream holds %0d span hits", value, expected_span));
`ifndef CHL_NO_MODEL
  check(model.counter("SPAN") == value, $sformatf(
        "SPAN %0d, the reference model counts %0d", value, model.counter("SPAN")));
`endif

  check(triggers_seen == records_seen.size(), $sformatf(
        "%0d triggers for %0d records", triggers_seen, records_seen.size()));
  detach_model(1);
  tier_attached = 0;
`ifndef CHL_NO_MODEL
  case_checker = null;
`endif
endtask

task automatic run_tier_storm_test(string name, output bit known);
  known = name == "tier_storm";
  if (known) test_tier_storm();
endtask

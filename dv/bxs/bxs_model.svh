// Boxcar search reference model

class bxs_model;
  localparam int TAIL = 63;
  localparam int WIDTHS = 7;
  localparam int TIERS = 3;
  localparam int LEAD = 64;

  int num_dms;

  // Per-DM history and statistics in use
  int tail_value[][TAIL];
  bit tail_flag[][TAIL];
  longint mu[];
  longint sigma[];
  bit stats_valid[];
  bit clip_off[];
  bit have_previous;
  longint previous_index;

  // Span of the last storm veto: its last index and a valid bit
  bit span_valid;
  longint span_end;

  // Tier trials: statistics in use, the sums of the super-block so far, the stream of each tier
  // and its veto span in tier samples
  int num_tier_dms;
  longint t_mu[TIERS][];
  longint t_sigma[TIERS][];
  bit t_valid[TIERS][];
  bit t_clip_off[TIERS][];
  longint t_n[TIERS][];
  longint t_n_out[TIERS][];
  longint t_s1[TIERS][];
  longint t_s2[TIERS][];
  bit t_have[TIERS];
  longint t_previous[TIERS];
  bit t_fresh[TIERS];
  bit t_span_valid[TIERS];
  longint t_span_end[TIERS];
  longint t_span_block[TIERS];
  int tier_hits[TIERS];
  int tier_passes[TIERS];
  int lead_hits;
  int tier_mid_starts;
  int tier_heavy;
  int tier_closes;
  int tier_valid_trials;
  int tier_resumed;
  int tier_span_unheld;
  int tier_span_outside_held;

  // Settings
  int min_count;
  int clip;
  int out_frac;

  // Expected output
  hit_t records[$];
  longint state_dm[$];
  longint state_word[$];
  int hits;
  int saturated;
  int outliers;
  int limited_up;
  int limited_down;
  int valid_blocks;
  int flush_hits;
  int span_unheld;
  int span_outside_held;

  function new(int dms);
    num_dms = dms;
    tail_value = new[dms];
    tail_flag = new[dms];
    mu = new[dms];
    sigma = new[dms];
    stats_valid = new[dms];
    clip_off = new[dms];
    for (int d = 0; d < dms; d++) forget(d);
    have_previous = 0;
    span_valid = 0;
    num_tier_dms = dms / 2;
    for (int k = 0; k < TIERS; k++) begin
      t_mu[k] = new[num_tier_dms];
      t_sigma[k] = new[num_tier_dms];
      t_valid[k] = new[num_tier_dms];
      t_clip_off[k] = new[num_tier_dms];
      t_n[k] = new[num_tier_dms];
      t_n_out[k] = new[num_tier_dms];
      t_s1[k] = new[num_tier_dms];
      t_s2[k] = new[num_tier_dms];
      t_have[k] = 0;
      t_fresh[k] = 0;
      t_span_valid[k] = 0;
      tier_hits[k] = 0;
      tier_passes[k] = 0;
      for (int d = 0; d < num_tier_dms; d++) begin
        t_valid[k][d] = 0;
        t_clip_off[k][d] = 1;
      end
    end
  endfunction

  // A storm veto of the base pass sets the span of every tier enabled for the block, at the
  // block's last tier sample
  function void set_tier_spans(longint index, bit enabled[TIERS]);
    for (int k = 0; k < TIERS; k++) begin
      if (enabled[k]) set_tier_span(k + 1, index);
    end
  endfunction

  // A storm veto of tier pass k sets that tier's span
  function void set_tier_span(int tier, longint index);
    t_span_valid[tier-1] = 1;
    t_span_end[tier-1]   = (index + 256) / (longint'(1) << tier) - 1;
    t_span_block[tier-1] = index;
  endfunction

  // Learn the span from a released storm veto of the block at this index
  function void set_span(longint index);
    span_valid = 1;
    span_end   = index + 255;
  endfunction

  function void forget(int d);
    for (int i = 0; i < TAIL; i++) begin
      tail_value[d][i] = 0;
      tail_flag[d][i]  = 1;
    end
    mu[d] = 0;
    sigma[d] = 0;
    stats_valid[d] = 0;
    clip_off[d] = 1;
  endfunction

  static function longint isqrt(longint v);
    longint r;
    if (v <= 0) return 0;
    r = longint'($floor($sqrt(real'(v))));
    while (r * r > v) r--;
    while ((r + 1) * (r + 1) <= v) r++;
    return r;
  endfunction

  static function longint rt(int k);
    longint table_rt[WIDTHS] = '{4096, 5793, 8192, 11585, 16384, 23170, 32768};
    return table_rt[k];
  endfunction

  static function longint irt(int k);
    longint table_irt[WIDTHS] = '{65536, 46341, 32768, 23170, 16384, 11585, 8192};
    return table_irt[k];
  endfunction

  // Search one block; value and flag hold [dm][t] and sweep holds [dm]. A flushed block flags the
  // tails and keeps the statistics.
  function void run_block(longint index, bit fault, bit flush, int threshold[WIDTHS],
                          ref int value[][], ref bit flag[][], ref int sweep[]);
    if (!have_previous || index != previous_index + 256) begin
      for (int d = 0; d < num_dms; d++) forget(d);
      span_valid = 0;
      for (int k = 0; k < TIERS; k++) t_span_valid[k] = 0;
    end else if (flush) begin
      for (int d = 0; d < num_dms; d++) begin
        for (int i = 0; i < TAIL; i++) tail_flag[d][i] = 1;
      end
    end
    have_previous  = 1;
    previous_index = index;
    for (int d = 0; d < num_dms; d++) begin
      run_dm(d, sweep[d], index, fault, flush, threshold, value[d], flag[d]);
    end
    records.push_back('{kind: HIT_BLOCK_END, tier: 0, dm: DM_W'(num_dms - 1), sweep: 0,
                      time_offset: 0, width_code: 0, snr: 0, block_index: index, fault: fault,
                      flush: flush});
  endfunction

  function void run_dm(int d, int trial_sweep, longint index, bit fault, bit flush,
                       int threshold[WIDTHS], int value[], bit flag[]);
    int series[TAIL+256];
    bit series_flag[TAIL+256];
    longint div[WIDTHS];
    longint th[WIDTHS];
    longint n = 0, n_out = 0, s1 = 0, s2 = 0;
    for (int i = 0; i < TAIL; i++) begin
      series[i] = tail_value[d][i];
      series_flag[i] = tail_flag[d][i];
    end
    for (int t = 0; t < 256; t++) begin
      series[TAIL+t] = value[t];
      series_flag[TAIL+t] = flag[t];
    end
    if (stats_valid[d]) valid_blocks++;

    // Thresholds from the statistics in use
    for (int k = 0; k < WIDTHS; k++) begin
      div[k] = (sigma[d] * rt(k)) / 4096;
      th[k]  = (longint'(1) << k) * mu[d] + (longint'(threshold[k]) * div[k]) / 256;
    end

    for (int t = 0; t < 256; t++) begin
      longint best_metric = -1;
      int best_k = -1;
      longint best_excess = 0;
      // Test every width
      for (int k = 0; k < WIDTHS; k++) begin
        int w = 1 << k;
        longint box = 0;
        bit ok = 1;
        for (int j = 0; j < w; j++) begin
          box += series[TAIL+t-j];
          if (series_flag[TAIL+t-j]) ok = 0;
        end
        if (ok && stats_valid[d] && 256 * box > th[k]) begin
          longint excess = 256 * box - longint'(w) * mu[d];
          longint metric = excess * irt(k);
          if (metric > best_metric) begin
            best_metric = metric;
            best_k = k;
            best_excess = excess;
          end
        end
      end
      if (best_k >= 0) begin
        longint snr = (best_excess * 256) / div[best_k];
        if (snr > 65535) begin
          snr = 65535;
          saturated++;
        end
        hits++;
        if (flush) flush_hits++;
        records.push_back('{kind: HIT_HIT, tier: 0, dm: DM_W'(d), sweep: SWEEP_W'(trial_sweep),
                          time_offset: BLOCK_W'(t), width_code: WIDTH_CODE_W'(best_k),
                          snr: SNR_W'(snr), block_index: index, fault: fault, flush: flush});
      end

      // Accumulate the next statistics
      if (!flag[t]) begin
        longint deviation = 256 * longint'(value[t]) - mu[d];
        if (deviation < 0) deviation = -deviation;
        if (clip_off[d] || 16 * deviation <= longint'(clip) * sigma[d]) begin
          n++;
          s1 += value[t];
          s2 += longint'(value[t]) * value[t];
        end else begin
          n_out++;
        end
      end
    end
    records.push_back('{kind: HIT_DM_END, tier: 0, dm: DM_W'(d), sweep: SWEEP_W'(trial_sweep),
                      time_offset: 0, width_code: 0, snr: 0, block_index: index, fault: fault,
                      flush: flush});
    outliers += int'(n_out);

    // Form the statistics for the next block
    begin
      longint next_mu = 0, next_sigma = 0, variance, magnitude;
      bit next_valid = 0;
      if (n > 0 && n >= min_count) begin
        magnitude = s1 < 0 ? -s1 : s1;
        next_mu   = (256 * magnitude + n / 2) / n;
        if (s1 < 0) next_mu = -next_mu;
        variance   = (16 * (n * s2 - s1 * s1)) / (n * n);
        next_sigma = isqrt(4096 * variance);
        next_valid = next_sigma > 0;
      end
      if (!next_valid) begin
        next_mu = 0;
        next_sigma = 0;
      end

      // Limit the mean to the range from zero to the mean in use, widened by a quarter of sigma,
      // unless the trial's samples of this block reach the span of a storm veto
      if (next_valid && stats_valid[d]) begin
        longint limit = sigma[d] / 4;
        longint upper = (mu[d] > 0 ? mu[d] : 0) + limit;
        longint lower = (mu[d] < 0 ? mu[d] : 0) - limit;
        bit outside = next_mu > upper || next_mu < lower;
        bit in_span = span_valid && index - longint'(trial_sweep) <= span_end;
        if (in_span) begin
          if (outside) span_unheld++;
        end else begin
          if (span_valid && outside) span_outside_held++;
          if (next_mu > upper) begin
            next_mu = upper;
            limited_up++;
          end else if (next_mu < lower) begin
            next_mu = lower;
            limited_down++;
          end
        end
      end
      mu[d] = next_mu;
      sigma[d] = next_sigma;
      stats_valid[d] = next_valid;
      clip_off[d] = !next_valid || 256 * n_out > longint'(out_frac) * (n + n_out);
      state_dm.push_back(d);
      state_word.push_back(
          (longint'(clip_off[d]) << 54) | (longint'(next_valid) << 53) |
                           (next_sigma << 27) | (next_mu & ((longint'(1) << 27) - 1)));
    end

    // Keep the last 63 samples
    for (int i = 0; i < TAIL; i++) begin
      tail_value[d][i] = value[256-TAIL+i];
      tail_flag[d][i]  = flag[256-TAIL+i];
    end
  endfunction
  // Search one tier pass. Each trial holds the 64 lead-in samples and then the block's L tier
  // samples. The statistics of a super-block of D passes are formed at the end of its last pass.
  function void run_tier_pass(int tier, longint index, bit fault, bit flush, int threshold[WIDTHS],
                              ref int value[][], ref bit flag[][], ref int sweep[]);
    int t = tier - 1;
    int factor = 1 << tier;
    int part = int'((index / 256) % factor);
    bit start = !(t_have[t] && t_previous[t] + 256 == index);
    t_have[t] = 1;
    t_previous[t] = index;
    if (start) begin
      t_fresh[t] = 1;
      if (part != 0) tier_mid_starts++;
      // A span set by a veto of this block stays, an older one ends with the stream
      if (t_span_block[t] != index) t_span_valid[t] = 0;
    end else if (part == 0) begin
      t_fresh[t] = 0;
    end
    for (int d = 0; d < num_tier_dms; d++) begin
      run_tier_dm(tier, d, sweep[d], index, part, start, fault, flush, threshold, value[d],
                  flag[d]);
    end
    if (part == factor - 1) tier_closes++;
    tier_passes[t]++;
    records.push_back('{kind: HIT_BLOCK_END, tier: TIER_W'(tier), dm: DM_W'(num_tier_dms - 1),
                      sweep: 0, time_offset: 0, width_code: 0, snr: 0, block_index: index,
                      fault: fault, flush: flush});
  endfunction

  function void run_tier_dm(int tier, int d, int trial_sweep, longint index, int part, bit start,
                            bit fault, bit flush, int threshold[WIDTHS], int value[], bit flag[]);
    int t = tier - 1;
    int factor = 1 << tier;
    int samples = 256 / factor;
    bit use_valid = t_valid[t][d] && !t_fresh[t];
    bit use_clip_off = t_clip_off[t][d] || t_fresh[t];
    longint use_mu = t_mu[t][d];
    longint use_sigma = t_sigma[t][d];
    longint div[WIDTHS];
    longint th[WIDTHS];
    longint n, n_out, s1, s2;
    if (start || part == 0) begin
      n = 0;
      n_out = 0;
      s1 = 0;
      s2 = 0;
    end else begin
      n = t_n[t][d];
      n_out = t_n_out[t][d];
      s1 = t_s1[t][d];
      s2 = t_s2[t][d];
      tier_resumed++;
    end
    if (use_valid) tier_valid_trials++;

    // Thresholds from the statistics in use
    for (int k = 0; k < WIDTHS; k++) begin
      div[k] = (use_sigma * rt(k)) / 4096;
      th[k]  = (longint'(1) << k) * use_mu + (longint'(threshold[k]) * div[k]) / 256;
    end

    // Lead-in samples only fill the history
    for (int x = LEAD; x < LEAD + samples; x++) begin
      longint best_metric = -1;
      int best_k = -1;
      longint best_excess = 0;
      for (int k = 0; k < WIDTHS; k++) begin
        int w = 1 << k;
        longint box = 0;
        bit ok = 1;
        for (int j = 0; j < w; j++) begin
          box += value[x-j];
          if (flag[x-j]) ok = 0;
        end
        if (ok && use_valid && 256 * box > th[k]) begin
          longint excess = 256 * box - longint'(w) * use_mu;
          longint metric = excess * irt(k);
          if (metric > best_metric) begin
            best_metric = metric;
            best_k = k;
            best_excess = excess;
          end
        end
      end
      if (best_k >= 0) begin
        longint snr = (best_excess * 256) / div[best_k];
        if (snr > 65535) snr = 65535;
        tier_hits[t]++;
        if (x - (1 << best_k) + 1 < LEAD) lead_hits++;
        records.push_back('{kind: HIT_HIT, tier: TIER_W'(tier), dm: DM_W'(d),
                          sweep: SWEEP_W'(trial_sweep), time_offset: BLOCK_W'(x),
                          width_code: WIDTH_CODE_W'(best_k), snr: SNR_W'(snr),
                          block_index: index, fault: fault, flush: flush});
      end

      // Accumulate the super-block's statistics
      if (!flag[x]) begin
        longint deviation = 256 * longint'(value[x]) - use_mu;
        if (deviation < 0) deviation = -deviation;
        if (use_clip_off || 16 * deviation <= longint'(clip) * use_sigma) begin
          n++;
          s1 += value[x];
          s2 += longint'(value[x]) * value[x];
        end else begin
          n_out++;
        end
      end
    end
    records.push_back('{kind: HIT_DM_END, tier: TIER_W'(tier), dm: DM_W'(d),
                      sweep: SWEEP_W'(trial_sweep), time_offset: 0, width_code: 0, snr: 0,
                      block_index: index, fault: fault, flush: flush});
    outliers += int'(n_out);

    // Keep the sums until the super-block's last pass
    if (part != factor - 1) begin
      t_n[t][d] = n;
      t_n_out[t][d] = n_out;
      t_s1[t][d] = s1;
      t_s2[t][d] = s2;
      return;
    end

    // Form the statistics of the next super-block
    begin
      longint next_mu = 0, next_sigma = 0, variance, magnitude;
      bit next_valid = 0;
      bit heavy;
      if (n > 0 && n >= min_count) begin
        magnitude = s1 < 0 ? -s1 : s1;
        next_mu   = (256 * magnitude + n / 2) / n;
        if (s1 < 0) next_mu = -next_mu;
        variance   = (16 * (n * s2 - s1 * s1)) / (n * n);
        next_sigma = isqrt(4096 * variance);
        next_valid = next_sigma > 0;
      end
      if (!next_valid) begin
        next_mu = 0;
        next_sigma = 0;
      end

      // The super-block starts at tier time J - L part, and its samples of this trial reach back
      // by the sweep
      if (next_valid && use_valid) begin
        longint limit = use_sigma / 4;
        longint upper = (use_mu > 0 ? use_mu : 0) + limit;
        longint lower = (use_mu < 0 ? use_mu : 0) - limit;
        bit outside = next_mu > upper || next_mu < lower;
        longint first = index / factor - longint'(samples) * part;
        bit in_span = t_span_valid[t] && first - longint'(trial_sweep) <= t_span_end[t];
        if (in_span) begin
          if (outside) tier_span_unheld++;
        end else begin
          if (t_span_valid[t] && outside) tier_span_outside_held++;
          if (next_mu > upper) next_mu = upper;
          else if (next_mu < lower) next_mu = lower;
        end
      end
      heavy = 256 * n_out > longint'(out_frac) * (n + n_out);
      if (next_valid && heavy) tier_heavy++;
      t_mu[t][d] = next_mu;
      t_sigma[t][d] = next_sigma;
      t_valid[t][d] = next_valid;
      t_clip_off[t][d] = !next_valid || heavy;
      state_dm.push_back((tier + 1) * num_tier_dms + d);
      state_word.push_back(
          (longint'(t_clip_off[t][d]) << 54) | (longint'(next_valid) << 53) |
          (next_sigma << 27) | (next_mu & ((longint'(1) << 27) - 1)));
    end
  endfunction
endclass

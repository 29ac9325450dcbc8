// Boxcar search reference model

class bxs_model;
  localparam int TAIL = 63;
  localparam int WIDTHS = 7;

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
    records.push_back('{kind: HIT_BLOCK_END, tier: 0, dm: DM_W'(num_dms - 1), sweep: 0, time_offset: 0,
                      width_code: 0, snr: 0, block_index: index, fault: fault, flush: flush});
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
endclass

// Normalization reference model

package norm_model_pkg;
  import chl_pkg::*;

  localparam longint GAIN_MAX = (64'd1 << 20) - 1;
  localparam longint VAR_ACC_MAX = (64'd1 << 36) - 1;
  localparam int ACC_FRAC = 12;
  localparam int WARM_FULL = 64;
  localparam int MAX_GROUPS_MODEL = 128;

  // Channel state after one sample, in the order the lanes write it back
  typedef struct packed {
    int channel;
    longint unsigned index;
    longint mean_acc;
    longint var_acc;
    longint gain;
    int warm;
    bit seeded;
  } state_entry_t;

  // One input spectrum as the normalizer receives it
  class spectrum_in;
    longint unsigned index;
    bit fill;
    bit restart;
    bit bank;
    bit present[MAX_GROUPS_MODEL];
    bit invalid[MAX_GROUPS_MODEL];
    bit [63:0] data[MAX_GROUPS_MODEL];
  endclass

  // G(v) from the square root in real arithmetic, corrected to the exact floor
  function automatic longint gain_of(longint variance);
    longint rounded;
    longint estimate;
    bit [127:0] square;
    bit [127:0] limit;
    int top;
    if (variance == 0) return GAIN_MAX;
    rounded = variance;
    if (variance >= 256) begin
      top = 0;
      for (int b = 0; b < 24; b++) if (variance[b]) top = b;
      rounded = (variance >> (top - 7)) << (top - 7);
    end
    estimate = longint'($floor(1048576.0 / $sqrt(real'(rounded))));
    limit = 128'd1 << 40;
    square = 128'(estimate) * 128'(estimate) * 128'(rounded);
    while (square > limit) begin
      estimate--;
      square = 128'(estimate) * 128'(estimate) * 128'(rounded);
    end
    square = 128'(estimate + 1) * 128'(estimate + 1) * 128'(rounded);
    while (square <= limit) begin
      estimate++;
      square = 128'(estimate + 1) * 128'(estimate + 1) * 128'(rounded);
    end
    return estimate > GAIN_MAX ? GAIN_MAX : estimate;
  endfunction

  // floor(log2 value) + 1 for a positive value
  function automatic int bit_length(int value);
    int length = 0;
    while (value != 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  class norm_model;
    int num_channels;
    int num_groups;

    // Configuration
    int alpha;
    longint clip_sq;
    longint seed_var;
    longint sat_level;
    longint kurt_low;
    longint kurt_high;
    longint zero_dm_sq;
    bit chmask[2][];

    // Channel state, accumulators M (Q8.20) and V (Q16.20)
    longint mean_acc[];
    longint var_acc[];
    longint gain[];
    int warm[];
    bit seeded[];

    // Tile statistic
    longint tile_k[];
    longint tile_s2[];
    longint tile_s4[];
    int tile_unflagged[];
    int tile_clipped[];
    bit tile_data;

    // Results, with one entry per tile end that tells whether the tile held only fills
    norm_beat_t expected[$];
    state_entry_t states[$];
    int unsigned counts[NUM_EVENTS];
    bit tile_ends[$];
    int unsigned fill_tiles;

    function new(int num_channels);
      this.num_channels = num_channels;
      num_groups = num_channels / 8;
      mean_acc = new[num_channels];
      var_acc = new[num_channels];
      gain = new[num_channels];
      warm = new[num_channels];
      seeded = new[num_channels];
      tile_k = new[num_channels];
      tile_s2 = new[num_channels];
      tile_s4 = new[num_channels];
      tile_unflagged = new[num_channels];
      tile_clipped = new[num_channels];
      chmask[0] = new[num_channels];
      chmask[1] = new[num_channels];
      foreach (counts[k]) counts[k] = 0;
      fill_tiles = 0;
      tile_data  = 1'b0;
      enable();
    endfunction

    function void enable();
      for (int c = 0; c < num_channels; c++) seeded[c] = 1'b0;
    endfunction

    function void start_tile();
      for (int c = 0; c < num_channels; c++) begin
        tile_k[c] = 0;
        tile_s2[c] = 0;
        tile_s4[c] = 0;
        tile_unflagged[c] = 0;
        tile_clipped[c] = 0;
      end
      tile_data = 1'b0;
    endfunction

    // Normalize one sample, returning n; counted tells whether it enters the zero-DM k
    function int sample (int channel, int x, bit flagged, bit usable_but_saturated,
                         output bit counted);
      longint m;
      longint v;
      longint d;
      longint r;
      longint step;
      int a;
      bit clipped;
      counted = 1'b0;
      if (usable_but_saturated) counts[int'(EV_SATURATED)]++;
      if (flagged) return 0;
      tile_unflagged[channel]++;
      if (!seeded[channel]) begin
        seeded[channel] = 1'b1;
        mean_acc[channel] = longint'(x) << 20;
        var_acc[channel] = seed_var << ACC_FRAC;
        gain[channel] = gain_of(seed_var);
        warm[channel] = 1;
        return 0;
      end
      counted = 1'b1;
      m = mean_acc[channel] >> ACC_FRAC;
      v = var_acc[channel] >> ACC_FRAC;
      d = 256 * x - m;
      clipped = warm[channel] == WARM_FULL && 4 * d * d > clip_sq * v * 256;
      r = (d * gain[channel] + (64'sd1 <<< 19)) >>> 20;
      if (r > 127) r = 127;
      if (r < -127) r = -127;
      tile_k[channel]++;
      tile_s2[channel] += r * r;
      tile_s4[channel] += r * r * r * r;
      if (clipped) begin
        tile_clipped[channel]++;
        counts[int'(EV_CLIPPED)]++;
        return 0;
      end
      if (warm[channel] == WARM_FULL) a = alpha;
      else a = alpha < bit_length(warm[channel]) ? alpha : bit_length(warm[channel]);
      step = 64'sd1 <<< (ACC_FRAC - a);
      mean_acc[channel] = mean_acc[channel] + d * step;
      var_acc[channel] = var_acc[channel] + (((d * d) >> 8) - v) * step;
      if (var_acc[channel] < 0) var_acc[channel] = 0;
      if (var_acc[channel] > VAR_ACC_MAX) var_acc[channel] = VAR_ACC_MAX;
      gain[channel] = gain_of(var_acc[channel] >> ACC_FRAC);
      if (warm[channel] < WARM_FULL) warm[channel]++;
      return int'(r);
    endfunction

    // Tile decision of a channel at the tile's last spectrum, with reseeding
    function bit tile_end(int channel);
      bit masked;
      longint lhs = 16 * tile_k[channel] * tile_s4[channel];
      longint s2sq = tile_s2[channel] * tile_s2[channel];
      masked = tile_k[channel] < 16 || (kurt_high != 0 && lhs > kurt_high * s2sq) ||
          lhs < kurt_low * s2sq;
      if (masked) counts[int'(EV_KURTOSIS)]++;
      if (seeded[channel] && tile_unflagged[channel] >= 16 &&
          tile_clipped[channel] == tile_unflagged[channel]) begin
        seeded[channel] = 1'b0;
        counts[int'(EV_RESEED)]++;
      end
      return masked;
    endfunction

    function void process(spectrum_in spec);
      norm_beat_t beat;
      bit tile_last = spec.index % 32 == 31;
      longint z = 0;
      longint k = 0;
      bit zero_dm_mask;

      if (spec.index % 32 == 0) start_tile();
      if (!spec.fill) tile_data = 1'b1;
      if (tile_last) tile_ends.push_back(!tile_data);

      // Pass over the channels at a tile end only if a spectrum of the tile ran through them
      if (spec.fill && (!tile_last || !tile_data)) begin
        if (tile_last) fill_tiles++;
        beat = '0;
        beat.kind = NORM_FILL;
        beat.index = spec.index;
        beat.spectrum_mask = 1'b1;
        beat.restart = spec.restart;
        beat.bank = spec.bank;
        expected.push_back(beat);
        return;
      end

      for (int g = 0; g < num_groups; g++) begin
        beat = '0;
        beat.kind = NORM_GROUP;
        beat.index = spec.index;
        beat.group = GROUP_W'(g);
        beat.restart = spec.restart;
        beat.bank = spec.bank;
        for (int j = 0; j < 8; j++) begin
          int channel;
          int x;
          bit present;
          bit other_flag;
          bit saturated;
          bit counted;
          int n;
          channel = 8 * g + j;
          x = spec.fill ? 0 : int'(spec.data[g][8*j+:8]);
          present = !spec.fill && spec.present[g];
          other_flag = !present || spec.invalid[g] || chmask[spec.bank][channel];
          saturated = x >= sat_level;
          n = sample (channel, x, other_flag || saturated, !other_flag && saturated, counted);
          beat.data[8*j+:8] = 8'(n);
          z += n;
          k += longint'(counted);
          if (tile_last) beat.tile_mask[j] = tile_end(channel);
          states.push_back('{channel, spec.index, mean_acc[channel], var_acc[channel],
                           gain[channel], warm[channel], seeded[channel]});
        end
        expected.push_back(beat);
      end

      zero_dm_mask = zero_dm_sq != 0 && z > 0 && 4 * z * z > zero_dm_sq * k * 256;
      beat = '0;
      beat.kind = NORM_END;
      beat.index = spec.index;
      beat.restart = spec.restart;
      beat.bank = spec.bank;
      if (spec.fill) begin
        beat.spectrum_mask = 1'b1;
      end else begin
        beat.spectrum_mask = zero_dm_mask;
        if (zero_dm_mask) counts[int'(EV_ZERO_DM)]++;
      end
      expected.push_back(beat);
    endfunction
  endclass

endpackage

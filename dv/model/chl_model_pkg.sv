// Chilwa-SPS reference model

package chl_model_pkg;
  import chl_pkg::*;

  localparam longint unsigned BLOCK_MASK = 64'hFFFF_FFFF_FFFF_FF00;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int ACC_FRAC = 12;
  localparam longint VAR_ACC_MAX = (longint'(1) << (VAR_W + ACC_FRAC)) - 1;
  localparam int WARM_FULL = 64;
  localparam int RESEED_MIN = 16;
  localparam int KURT_MIN_COUNT = 16;
  localparam int SHORT_LIST_MAX = 32;
  localparam int RUN_SPAN = 224;
  localparam int NARROW_WIDTH = 8;
  localparam int MESSAGE_LIMIT = 20;
  localparam int SPAN_BLOCKS = 2;
  localparam int SPAN_SWEEP = 2560;

  // Blocks back from a block that its masked-spectrum window can reach
  localparam int MASK_REACH_BLOCKS = (DELAY1_MAX + DELAY2_MAX + 2 * BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;

  // Boxcar constants by width code
  localparam int BOX_RT[NUM_WIDTHS] = '{4096, 5793, 8192, 11585, 16384, 23170, 32768};
  localparam int BOX_IRT[NUM_WIDTHS] = '{65536, 46341, 32768, 23170, 16384, 11585, 8192};

  typedef bit flag_row_t[];

  // Arithmetic helpers

  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] value);
    logic [15:0] next;
    next = crc ^ {value, 8'h00};
    for (int i = 0; i < 8; i++) begin
      if (next[15]) next = (next << 1) ^ 16'h1021;
      else next = next << 1;
    end
    return next;
  endfunction

  function automatic logic [15:0] header_crc(logic [63:0] beat0, logic [63:0] beat1);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int k = 0; k < 8; k++) crc = crc16_byte(crc, beat0[8*k+:8]);
    for (int k = 0; k < 6; k++) crc = crc16_byte(crc, beat1[8*k+:8]);
    return crc;
  endfunction

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned result;
    longint unsigned probe;
    longint unsigned remainder;
    result = 0;
    remainder = value;
    probe = 64'd1 << 62;
    while (probe > remainder) probe = probe >> 2;
    while (probe != 0) begin
      if (remainder >= result + probe) begin
        remainder = remainder - (result + probe);
        result = (result >> 1) + probe;
      end else begin
        result = result >> 1;
      end
      probe = probe >> 2;
    end
    return result;
  endfunction

  // Keep the eight leading bits of v before the root, as the gain table does
  function automatic int gain(longint unsigned variance);
    longint unsigned top;
    longint unsigned root;
    int msb;
    if (variance == 0) return GAIN_MAX;
    msb = 63;
    while (!variance[msb]) msb--;
    top = variance;
    if (msb >= 8) top = variance & ~((64'd1 << (msb - 7)) - 1);
    root = isqrt((64'd1 << 40) / top);
    if (root > GAIN_MAX) return GAIN_MAX;
    return int'(root);
  endfunction

  function automatic int sat127(longint value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return int'(value);
  endfunction

  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0)))
      quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  // Tell whether a hit has a spectrum of the last storm-vetoed block in its boxcar and lies where the
  // span absorbs: in an absorbing block or pass, or later in a trial with a short sweep
  function automatic bit span_covers(bit absorbing, bit span_valid, longint span_end, longint hit_time, int code,
                                     int sweep);
    return (absorbing || (span_valid && sweep < SPAN_SWEEP)) && hit_time - sweep - (longint'(1) << code) + 1 <= span_end;
  endfunction

  // Step shift of the running mean and variance, shorter during warm-up
  //
  // An ALPHA_SHIFT above ACC_FRAC acts as ACC_FRAC, so every step stays an exact left shift.
  function automatic int warm_step(int warm, int alpha_shift);
    int limit;
    int step;
    limit = (alpha_shift < ACC_FRAC) ? alpha_shift : ACC_FRAC;
    if (warm >= WARM_FULL) return limit;
    step = 1;
    while ((1 << step) <= warm) step++;
    return (limit < step) ? limit : step;
  endfunction

  // Scale a step into the accumulators by 2^(ACC_FRAC - shift)
  function automatic longint scale_step(longint value, int shift);
    return value * (longint'(1) << (ACC_FRAC - shift));
  endfunction

  function automatic longint wrap_signed(longint value, int width);
    longint modulus;
    longint result;
    modulus = longint'(1) << width;
    result  = value % modulus;
    if (result < 0) result = result + modulus;
    if (result >= (modulus >> 1)) result = result - modulus;
    return result;
  endfunction

  // Configuration and tables

  class chl_model_cfg;
    int num_channels, num_coarse;
    int beam_id, resync_limit, stale_limit, spectrum_period;
    int alpha_shift, clip_sq, sat_level, seed_var, kurt_low, kurt_high, zero_dm_sq;
    longint unsigned tm_base, s1_base, cand_base;
    int tm_tiles, s1_blocks, cand_records;
    int bxs_min_count, bxs_clip, out_frac, mask_frac, delta_dm, delta_t, storm_limit;
    int mem_timeout;
    bit chmask[];
    int k1[];
    int k2[];
    int dmc[];
    int dmf[];
    int thresh[7];
    int bank;
    int table_errors;

    function new(int num_channels, int num_coarse);
      this.num_channels = num_channels;
      this.num_coarse = num_coarse;

      // Register reset values
      beam_id = 0;
      resync_limit = 1024;
      stale_limit = 64;
      spectrum_period = 0;
      alpha_shift = 6;
      clip_sq = 8'h40;
      sat_level = 8'hFF;
      seed_var = 25600;
      kurt_low = 0;
      kurt_high = 0;
      zero_dm_sq = 0;
      tm_base = 0;
      s1_base = 0;
      cand_base = 0;
      tm_tiles = 64;
      s1_blocks = 36;
      cand_records = 16;
      bxs_min_count = 8'h80;
      bxs_clip = 8'h30;
      out_frac = 8'h1A;
      mask_frac = 8'h80;
      delta_dm = 8;
      delta_t = 8'h10;
      storm_limit = 16;
      mem_timeout = 65535;
      bank = 1;

      chmask = new[num_channels];
      k1 = new[num_channels];
      k2 = new[num_channels / SUBBAND_CHANNELS];
      dmc = new[num_coarse];
      dmf = new[FINE_PER_COARSE * num_coarse];
      foreach (thresh[w]) thresh[w] = 0;
    endfunction

    function chl_model_cfg copy();
      chl_model_cfg twin;
      twin = new(num_channels, num_coarse);
      twin.beam_id = beam_id;
      twin.resync_limit = resync_limit;
      twin.stale_limit = stale_limit;
      twin.spectrum_period = spectrum_period;
      twin.alpha_shift = alpha_shift;
      twin.clip_sq = clip_sq;
      twin.sat_level = sat_level;
      twin.seed_var = seed_var;
      twin.kurt_low = kurt_low;
      twin.kurt_high = kurt_high;
      twin.zero_dm_sq = zero_dm_sq;
      twin.tm_base = tm_base;
      twin.s1_base = s1_base;
      twin.cand_base = cand_base;
      twin.tm_tiles = tm_tiles;
      twin.s1_blocks = s1_blocks;
      twin.cand_records = cand_records;
      twin.bxs_min_count = bxs_min_count;
      twin.bxs_clip = bxs_clip;
      twin.out_frac = out_frac;
      twin.mask_frac = mask_frac;
      twin.delta_dm = delta_dm;
      twin.delta_t = delta_t;
      twin.storm_limit = storm_limit;
      twin.mem_timeout = mem_timeout;
      twin.bank = bank;
      twin.copy_tables(this);
      return twin;
    endfunction

    function void copy_tables(chl_model_cfg from);
      foreach (chmask[c]) chmask[c] = from.chmask[c];
      foreach (k1[c]) k1[c] = from.k1[c];
      foreach (k2[s]) k2[s] = from.k2[s];
      foreach (dmc[d]) dmc[d] = from.dmc[d];
      foreach (dmf[d]) dmf[d] = from.dmf[d];
      foreach (thresh[w]) thresh[w] = from.thresh[w];
    endfunction

    function int num_subbands();
      return num_channels / SUBBAND_CHANNELS;
    endfunction

    function int num_dms();
      return FINE_PER_COARSE * num_coarse;
    endfunction

    function int num_groups();
      return num_channels / GROUP_CHANNELS;
    endfunction

    function void set_entry(int table_id, int entry, int value);
      case (table_id)
        TBL_CHMASK: if (entry < num_channels) chmask[entry] = value[0];
        TBL_K1: if (entry < num_channels) k1[entry] = value & 16'hFFFF;
        TBL_K2: if (entry < num_subbands()) k2[entry] = value & 16'hFFFF;
        TBL_DMC: if (entry < num_coarse) dmc[entry] = value & 16'hFFFF;
        TBL_DMF: if (entry < num_dms()) dmf[entry] = value & 16'hFFFF;
        TBL_THRESH: if (entry < NUM_WIDTHS) thresh[entry] = value & 16'hFFFF;
        default: begin
          $display("model: ERROR table id %0d unknown", table_id);
          table_errors++;
        end
      endcase
    endfunction

    function void load_tables(string path);
      int fd;
      int table_id;
      int entry;
      int value;
      int lines;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("model: ERROR cannot open table file %s", path);
        table_errors++;
        return;
      end
      lines = 0;
      while (!$feof(
          fd
      )) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%d %d %h", table_id, entry, value) == 3) begin
          set_entry(table_id, entry, value);
          lines++;
        end else begin
          $display("model: ERROR table line not understood: %s", line);
          table_errors++;
        end
      end
      $fclose(fd);
      $display("model: %0d table entries loaded from %s", lines, path);
    endfunction

    // Delays
    function int delta1(int channel, int coarse);
      longint unsigned product;
      product = (longint'(dmc[coarse]) * longint'(k1[channel]) + 32768) >> 16;
      if (product > DELAY1_MAX) return DELAY1_MAX;
      return int'(product);
    endfunction

    function int raw_delta2(int subband, int dm);
      longint unsigned product;
      product = (longint'(dmf[dm]) * longint'(k2[subband]) + 32768) >> 16;
      if (product > DELAY2_MAX) return DELAY2_MAX;
      return int'(product);
    endfunction

    function int delta2(int subband, int dm);
      int top;
      int low;
      int value;
      top   = raw_delta2(subband, (dm / FINE_PER_COARSE) * FINE_PER_COARSE + FINE_PER_COARSE - 1);
      low   = top - SPREAD_MAX;
      value = raw_delta2(subband, dm);
      if (value < low) value = low;
      if (value > top) value = top;
      return value;
    endfunction

    // Delay of the top channel in a DM trial
    function int sweep(int dm);
      return delta1(num_channels - 1, dm / FINE_PER_COARSE) + delta2(num_subbands() - 1, dm);
    endfunction
  endclass

  // Both table banks as the host wrote them through TBL_SEL, TBL_ADDR and TBL_DATA
  class chl_table_mirror;
    chl_model_cfg bank[2];
    int active;
    int select;
    int select_tier;
    int address;
    bit busy;
    bit delay1_written;
    bit delay2_written;
    bit switch_pending;
    bit pending_history;
    bit pending_flush;

    function new(int num_channels, int num_coarse);
      bank[0] = new(num_channels, num_coarse);
      bank[1] = new(num_channels, num_coarse);
      bank[0].bank = 0;
      bank[1].bank = 1;
      reset();
    endfunction

    // Keep the contents, because the tables are RAMs
    function void reset();
      active = 0;
      select = 0;
      select_tier = 0;
      address = 0;
      busy = 0;
      delay1_written = 0;
      delay2_written = 0;
      switch_pending = 0;
      pending_history = 0;
      pending_flush = 0;
    endfunction

    function void write_select(logic [31:0] value, logic [3:0] strobe);
      if (strobe[0]) select = value[2:0];
      if (strobe[0]) select_tier = value[5:4];
    endfunction

    function void write_address(logic [31:0] value, logic [3:0] strobe);
      logic [9:0] field;
      field = 10'(address);
      if (strobe[0]) field[7:0] = value[7:0];
      if (strobe[1]) field[9:8] = value[9:8];
      address = field;
    endfunction

    // A tier table entry goes to the tier mirror and leaves the base tables as they are
    function void write_data(logic [31:0] value);
      if (select_tier != 0) begin
        step();
        return;
      end
      bank[1-active].set_entry(select, address, value[15:0]);
      if (select == TBL_K1 || select == TBL_DMC) delay1_written = 1;
      if (select == TBL_DMF || select == TBL_K2) delay2_written = 1;
      step();
    endfunction

    function void step();
      address = (address + 1) % 1024;
    endfunction

    // Accept a swap unless one is busy. It applies to the next block that ingest starts.
    function bit swap();
      if (busy) return 0;
      active = 1 - active;
      busy = 1;
      switch_pending = 1;
      pending_history = pending_history | delay1_written;
      pending_flush = pending_flush | delay2_written;
      delay1_written = 0;
      delay2_written = 0;
      return 1;
    endfunction
  endclass

  // Internal records

  class chl_spectrum;
    longint unsigned index;
    bit fill;
    bit restart;
    byte unsigned samples[];
    bit group_present[];
    bit group_invalid[];

    function new(longint unsigned index, int num_channels);
      this.index = index;
      samples = new[num_channels];
      group_present = new[num_channels / GROUP_CHANNELS];
      group_invalid = new[num_channels / GROUP_CHANNELS];
    endfunction

    function bit any_present();
      foreach (group_present[g]) if (group_present[g]) return 1;
      return 0;
    endfunction

    function bit all_present();
      foreach (group_present[g]) if (!group_present[g]) return 0;
      return 1;
    endfunction
  endclass

  class chl_tile;
    longint unsigned number;
    longint unsigned index;
    byte unsigned data[];  // channel * 32 + spectrum
    bit seen[];
    int unseen;
    bit failed;
    bit empty;
    bit spectrum_mask[TILE_SPECTRA];

    function new(longint unsigned number, longint unsigned index, int num_channels);
      this.number = number;
      this.index = index;
      data = new[num_channels * TILE_SPECTRA];
      seen = new[num_channels];
      unseen = num_channels;
      failed = 0;
      empty = 0;
    endfunction
  endclass

  class chl_block;
    longint unsigned number;
    longint unsigned index;
    longint unsigned history_start;
    bit restart;
    chl_model_cfg tables;
    bit flush;
    bit switch_block;
    chl_tile tiles[TILES_PER_BLOCK];
    bit spectrum_mask[BLOCK_SPECTRA];

    // Stage 1
    bit s1_done;
    shortint s1[MAX_COARSE * MAX_SUBBANDS * BLOCK_SPECTRA];  // (d * subbands + s) * 256 + t
    bit s1_seen[];  // per stream beat
    int s1_unseen;
    bit s1_failed[];  // per stream
    bit s1_stale;
    bit s1_memory_fault;
    bit tm_read_failed[longint unsigned];  // tile number * channels + channel
    bit tm_poisoned[int];  // subbands whose stage-1 runs read a failed beat
    bit group_error[int];
    bit group_poisoned[];

    // Stage 2 and search
    bit dd_done;
    int dd_value[];  // dm * 256 + t
    bit dd_flag[];
    int dd_received;
    bit fault;
    bit searched;
    hit_t hits[$];
    int hit_count;

    function new(longint unsigned number, longint unsigned index);
      this.number = number;
      this.index  = index;
    endfunction
  endclass

  class chl_cluster;
    int dm_low, dm_high;
    longint time_low, time_high;
    int count;
    bit carried;
    bit fault;
    bit from_veto;
    int peak_dm;
    longint peak_time;
    int peak_code;
    int peak_snr;
    int peak_sweep;
    int sweep_high;

    function new(int dm, longint hit_time, int code, int snr, int sweep = 0, bit fault = 0);
      dm_low = dm;
      dm_high = dm;
      time_low = hit_time;
      time_high = hit_time;
      count = 1;
      carried = 0;
      from_veto = 0;
      this.fault = fault;
      peak_dm = dm;
      peak_time = hit_time;
      peak_code = code;
      peak_snr = snr;
      peak_sweep = sweep;
      sweep_high = sweep;
    endfunction

    // Tell whether a hit lies in the widened DM range, and in the sweep window of the peak or
    // within DELTA_T of the time range
    function bit covers(int dm, longint hit_time, int code, int sweep, int delta_dm, int delta_t);
      longint width;
      longint low;
      longint high;
      bit in_window;
      bit near_range;
      width = longint'(1) << (code > peak_code ? code : peak_code);
      low = peak_time - (peak_sweep > sweep ? peak_sweep - sweep : 0) - delta_t - width;
      high = peak_time + (sweep > peak_sweep ? sweep - peak_sweep : 0) + delta_t + width;
      in_window = hit_time >= low && hit_time <= high;
      near_range = hit_time >= time_low - delta_t && hit_time <= time_high + delta_t;
      return (dm >= dm_low - delta_dm) && (dm <= dm_high + delta_dm) && (in_window || near_range);
    endfunction

    // Last time at which a hit of the top trial can fall in the window, plus the widest boxcar
    function longint reach(int delta_t);
      return peak_time + (sweep_high > peak_sweep ? sweep_high - peak_sweep : 0) + delta_t + MAX_WIDTH;
    endfunction

    // Keep the first peak to arrive on a tie in S/N
    function void add(int dm, longint hit_time, int code, int snr, int sweep = 0, bit fault = 0);
      this.fault = this.fault | fault;
      if (dm < dm_low) dm_low = dm;
      if (dm > dm_high) begin
        dm_high = dm;
        sweep_high = sweep;
      end
      if (hit_time < time_low) time_low = hit_time;
      if (hit_time > time_high) time_high = hit_time;
      if (count < 16'hFFFF) count++;
      if (snr > peak_snr) begin
        peak_dm    = dm;
        peak_time  = hit_time;
        peak_code  = code;
        peak_snr   = snr;
        peak_sweep = sweep;
      end
    endfunction
  endclass

  // Build a 32-byte record
  function automatic logic [255:0] make_record(
      longint unsigned peak_index, int dm, int width, int flags, int snr, int hits, int dm_low,
      int dm_high, int time_low, int time_high, longint unsigned seq_number);
    cand_record_t record;
    record = '0;
    record.peak_index = peak_index;
    record.dm = 16'(dm);
    record.width = 8'(width);
    record.flags = 8'(flags);
    record.snr = 16'(snr);
    record.hits = 16'(hits);
    record.dm_low = 16'(dm_low);
    record.dm_high = 16'(dm_high);
    record.time_low = 16'(time_low);
    record.time_high = 16'(time_high);
    record.sequence_number = 32'(seq_number);
    return record;
  endfunction

  // Boxcar search

  class chl_bxs_model;
    int num_dms;
    longint mu[];
    longint sigma[];
    bit valid[];
    bit clip_off_next[];
    int tail_value[][];
    bit tail_flag[][];

    // Span of the last storm veto, learnt when clustering releases the vetoed block
    bit span_valid;
    longint span_end;

    function new(int num_dms);
      this.num_dms = num_dms;
      mu = new[num_dms];
      sigma = new[num_dms];
      valid = new[num_dms];
      clip_off_next = new[num_dms];
      tail_value = new[num_dms];
      tail_flag = new[num_dms];
      foreach (tail_value[d]) begin
        tail_value[d] = new[MAX_WIDTH - 1];
        tail_flag[d]  = new[MAX_WIDTH - 1];
      end
      span_valid = 0;
      span_end = 0;
      restart();
    endfunction

    // Drop the statistics in use and the veto span, as at a stream start
    function void drop_statistics();
      span_valid = 0;
      for (int d = 0; d < num_dms; d++) begin
        mu[d] = 0;
        sigma[d] = 0;
        valid[d] = 0;
        clip_off_next[d] = 0;
      end
    endfunction

    // Flag the whole history, as at start and restart
    function void restart();
      for (int d = 0; d < num_dms; d++) begin
        for (int k = 0; k < MAX_WIDTH - 1; k++) begin
          tail_flag[d][k]  = 1;
          tail_value[d][k] = 0;
        end
      end
    endfunction

    // Set the span of a storm veto when clustering releases the vetoed block
    function void span_set(longint unsigned index);
      span_valid = 1;
      span_end = longint'(index) + BLOCK_SPECTRA - 1;
    endfunction

    // Tell whether the samples of a trial with this sweep reach the last vetoed spectrum
    function bit span_reaches(longint unsigned block_index, int sweep);
      return span_valid && longint'(block_index) - sweep <= span_end;
    endfunction

    // Search one DM trial of one block and form the next statistics
    function void search_dm(int dm, ref int value[], ref bit flag[], input int offset,
                            int thresh[7], int min_count, int bxs_clip, int out_frac,
                            longint unsigned block_index, bit fault, int sweep, ref hit_t hits[$]);
      int series_value[MAX_WIDTH - 1 + BLOCK_SPECTRA];
      bit series_flag[MAX_WIDTH - 1 + BLOCK_SPECTRA];
      longint prefix[MAX_WIDTH + BLOCK_SPECTRA];
      int flagged_prefix[MAX_WIDTH + BLOCK_SPECTRA];
      longint n, n_out, sum1, sum2;
      longint block_mu, block_sigma;
      bit block_valid;
      bit clip_off;
      longint div_w[NUM_WIDTHS];
      longint th_w[NUM_WIDTHS];
      int history;
      history = MAX_WIDTH - 1;

      // Join the history and the block
      for (int k = 0; k < history; k++) begin
        series_value[k] = tail_value[dm][k];
        series_flag[k]  = tail_flag[dm][k];
      end
      for (int t = 0; t < BLOCK_SPECTRA; t++) begin
        series_value[history+t] = value[offset+t];
        series_flag[history+t]  = flag[offset+t];
      end
      prefix[0] = 0;
      flagged_prefix[0] = 0;
      for (int k = 0; k < history + BLOCK_SPECTRA; k++) begin
        prefix[k+1] = prefix[k] + series_value[k];
        flagged_prefix[k+1] = flagged_prefix[k] + series_flag[k];
      end

      // Thresholds from the statistics in use
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        div_w[w] = (sigma[dm] * BOX_RT[w]) / 4096;
        th_w[w]  = (longint'(1) << w) * mu[dm] + (longint'(thresh[w]) * div_w[w]) / 256;
      end

      clip_off = !valid[dm] || clip_off_next[dm];
      n = 0;
      n_out = 0;
      sum1 = 0;
      sum2 = 0;

      for (int t = 0; t < BLOCK_SPECTRA; t++) begin
        int position;
        int best;
        longint best_score;
        position = history + t;

        // Find the hit of this sample
        best = -1;
        best_score = 0;
        if (valid[dm]) begin
          for (int w = 0; w < NUM_WIDTHS; w++) begin
            int width;
            longint box;
            longint score;
            width = 1 << w;
            if (flagged_prefix[position+1] - flagged_prefix[position+1-width] != 0) continue;
            box = prefix[position+1] - prefix[position+1-width];
            if (256 * box <= th_w[w]) continue;
            score = (256 * box - width * mu[dm]) * BOX_IRT[w];
            if (best < 0 || score > best_score) begin
              best = w;
              best_score = score;
            end
          end
        end
        if (best >= 0) begin
          hit_t   hit;
          longint box;
          longint snr;
          box = prefix[position+1] - prefix[position+1-(1<<best)];
          snr = ((256 * box - (longint'(1) << best) * mu[dm]) * 256) / div_w[best];
          if (snr > 65535) snr = 65535;
          hit = '0;
          hit.kind = HIT_HIT;
          hit.dm = DM_W'(dm);
          hit.sweep = SWEEP_W'(sweep);
          hit.time_offset = BLOCK_W'(t);
          hit.width_code = WIDTH_CODE_W'(best);
          hit.snr = SNR_W'(snr);
          hit.block_index = block_index;
          hit.fault = fault;
          hits.push_back(hit);
        end

        // Accumulate the next statistics
        if (!series_flag[position]) begin
          longint x;
          longint distance;
          x = series_value[position];
          distance = 256 * x - mu[dm];
          if (distance < 0) distance = -distance;
          if (clip_off || 16 * distance <= longint'(bxs_clip) * sigma[dm]) begin
            n++;
            sum1 += x;
            sum2 += x * x;
          end else begin
            n_out++;
          end
        end
      end

      // Form the statistics for the next block
      clip_off_next[dm] = 256 * n_out > longint'(out_frac) * (n + n_out);
      block_valid = 0;
      block_mu = 0;
      block_sigma = 0;
      if (n > 0 && n >= min_count) begin
        longint magnitude;
        longint variance;
        magnitude = sum1 < 0 ? -sum1 : sum1;
        block_mu = (256 * magnitude + n / 2) / n;
        if (sum1 < 0) block_mu = -block_mu;
        variance    = (16 * (n * sum2 - sum1 * sum1)) / (n * n);
        block_sigma = longint'(isqrt(longint'(4096) * variance));
        block_valid = block_sigma > 0;
      end

      // Hold the next mean between zero and the mean in use, widened by sigma / 4, unless the trial reaches a
      // storm-vetoed spectrum
      if (!block_valid) begin
        mu[dm] = 0;
        sigma[dm] = 0;
      end else begin
        if (valid[dm] && !span_reaches(block_index, sweep)) begin
          longint margin;
          longint low_bound;
          longint high_bound;
          margin = sigma[dm] / 4;
          high_bound = (mu[dm] > 0 ? mu[dm] : 0) + margin;
          low_bound  = (mu[dm] < 0 ? mu[dm] : 0) - margin;
          if (block_mu < low_bound) block_mu = low_bound;
          if (block_mu > high_bound) block_mu = high_bound;
        end
        mu[dm] = block_mu;
        sigma[dm] = block_sigma;
      end
      valid[dm] = block_valid;

      // Keep the tail for the next block
      for (int k = 0; k < history; k++) begin
        tail_value[dm][k] = series_value[BLOCK_SPECTRA+k];
        tail_flag[dm][k]  = series_flag[BLOCK_SPECTRA+k];
      end
    endfunction
  endclass

  // Clustering

  class chl_clu_model;
    int delta_dm, delta_t, storm_limit;
    chl_cluster open_slot[MAX_CLUSTERS];
    chl_cluster parked[MAX_CLUSTERS];
    chl_cluster short_list[$];
    chl_cluster queue[$];
    chl_cluster queued_now[$];
    longint unsigned block_index;
    int block_hits;
    int events;
    int absorbed;
    bit run_open;
    int run_dm;
    longint run_first;
    longint run_last;
    bit narrow_seen;
    longint narrow_last;
    bit overflow;
    bit in_block;

    // Veto span: last index of the last storm-vetoed block, the absorbing blocks left and the span hits of
    // the block
    longint span_end;
    int span_blocks;
    bit span_valid;
    bit absorbing;
    int span_hits;
    bit storm;
    bit vetoed;

    function new(int delta_dm, int delta_t, int storm_limit);
      this.delta_dm = delta_dm;
      this.delta_t = delta_t;
      this.storm_limit = storm_limit;
      in_block = 0;
      absorbed = 0;
      span_end = 0;
      span_blocks = 0;
      span_valid = 0;
      absorbing = 0;
      span_hits = 0;
      storm = 0;
      vetoed = 0;
    endfunction

    // Reopen the carried clusters in their own slots, or queue them in slot order when the
    // block starts the stream or is flushed
    function void start_block(longint unsigned index, bit stream_start = 0, bit flush = 0);
      block_index = index;
      block_hits = 0;
      events = 0;
      run_open = 0;
      overflow = 0;
      storm = 0;
      vetoed = 0;
      span_hits = 0;
      if (stream_start) begin
        span_blocks = 0;
        span_valid  = 0;
      end
      absorbing = span_blocks > 0;
      queue.delete();
      queued_now.delete();
      foreach (open_slot[k]) open_slot[k] = null;
      if (stream_start) short_list.delete();
      // Leave the clusters of the stream before out of the next short list
      foreach (parked[k]) begin
        if (parked[k] != null) begin
          if (stream_start || flush) enqueue(parked[k], !stream_start);
          else open_slot[k] = parked[k];
          parked[k] = null;
        end
      end
      in_block = 1;
    endfunction

    function int open_count();
      open_count = 0;
      foreach (open_slot[k]) if (open_slot[k] != null) open_count++;
    endfunction

    // Count the clusters waiting for the next block's scan
    function int parked_count();
      parked_count = 0;
      foreach (parked[k]) if (parked[k] != null) parked_count++;
    endfunction

    function void enqueue(chl_cluster cluster, bit listed = 1);
      if (listed) queued_now.push_back(cluster);
      if (queue.size() < CAND_QUEUE_DEPTH) queue.push_back(cluster);
      else overflow = 1;
    endfunction

    // Tell whether a closing cluster's time range reaches within DELTA_T of the block end
    function bit reaches_end(chl_cluster cluster);
      return cluster.time_high + delta_t >= longint'(block_index) + BLOCK_SPECTRA;
    endfunction

    // Carry a closing cluster while its peak lies in this block and its range reaches the end
    function void close(int slot);
      chl_cluster cluster;
      cluster = open_slot[slot];
      open_slot[slot] = null;
      if (cluster.peak_time >= longint'(block_index) && reaches_end(cluster)) begin
        cluster.carried = 1;
        parked[slot] = cluster;
        return;
      end
      enqueue(cluster);
    endfunction

    // Tell whether a hit is a storm event: a narrow hit apart from the last narrow one, or a
    // hit that splits a run at the run span. A span hit starts or extends the run of its trial
    // but never splits it, is no event and is not followed by the narrow tracking.
    function bit storm_event(int dm, longint hit_time, int code, bit span = 0);
      storm_event = 0;
      if (!run_open || dm != run_dm) begin
        run_open = 1;
        run_dm = dm;
        run_first = hit_time;
        narrow_seen = 0;
      end else if (hit_time > run_last + delta_t) begin
        run_first = hit_time;
      end else if (!span && hit_time - run_first >= RUN_SPAN) begin
        run_first = hit_time;
        storm_event = 1;
      end
      run_last = hit_time;
      if (span) return 0;

      if ((1 << code) <= NARROW_WIDTH) begin
        if (narrow_seen && hit_time > narrow_last + delta_t) storm_event = 1;
        narrow_seen = 1;
        narrow_last = hit_time;
      end
    endfunction

    // Tell whether a hit of an absorbing block, or of a later block in a trial with a short sweep, has a vetoed
    // spectrum in its boxcar
    function bit span_hit(longint hit_time, int code, int sweep);
      return span_covers(absorbing, span_valid, span_end, hit_time, code, sweep);
    endfunction

    // Count an event unless its hit is absorbed or joins a carried cluster, and every hit that opens a cluster
    //
    // A span hit is followed for the run of its trial only, so a storm that goes on past the span
    // still splits its runs from their start.
    function void hit(int dm, longint hit_time, int code, int snr, int sweep = 0, bit fault = 0);
      int free_slot;
      bit is_event;
      block_hits++;
      if (span_hit(hit_time, code, sweep)) begin
        span_hits++;
        void'(storm_event(dm, hit_time, code, 1));
        return;
      end
      is_event = storm_event(dm, hit_time, code);
      foreach (open_slot[k]) begin
        if (open_slot[k] != null && open_slot[k].covers(dm, hit_time, code, sweep, delta_dm, delta_t)) begin
          if (is_event && !open_slot[k].carried) events++;
          open_slot[k].add(dm, hit_time, code, snr, sweep, fault);
          return;
        end
      end

      // Absorb into the first covering entry, which does not change
      foreach (short_list[k]) begin
        if (short_list[k].covers(dm, hit_time, code, sweep, delta_dm, delta_t)) begin
          absorbed++;
          return;
        end
      end
      // Count the hit that opens a cluster or finds no free slot, once
      events++;
      free_slot = -1;
      foreach (open_slot[k]) begin
        if (open_slot[k] == null && parked[k] == null) begin
          free_slot = k;
          break;
        end
      end
      if (free_slot < 0) overflow = 1;
      else open_slot[free_slot] = new(dm, hit_time, code, snr, sweep, fault);
    endfunction

    function void dm_end(int dm);
      foreach (open_slot[k]) begin
        if (open_slot[k] != null && dm > open_slot[k].dm_high + delta_dm) close(k);
      end
    endfunction

    // Limit a hit time relative to the peak to the record's signed 16 bits
    function int sat_offset(longint offset);
      if (offset < -32768) return -32768;
      if (offset > 32767) return 32767;
      return int'(offset);
    endfunction

    // Close the scan and return the block's records in release order
    function void block_end(bit fault, ref longint unsigned seq_number,
                            ref logic [255:0] records[$]);
      int flags;
      foreach (open_slot[k]) if (open_slot[k] != null) close(k);
      storm = events > storm_limit;
      vetoed = storm || overflow;

      // Count down the absorbing blocks, and start the span again at a storm veto
      if (span_blocks > 0) span_blocks--;
      if (storm) begin
        span_end = longint'(block_index) + BLOCK_SPECTRA - 1;
        span_blocks = SPAN_BLOCKS;
        span_valid = 1;
      end
      if (vetoed) begin
        flags = (1 << CAND_FLAG_VETO) | (int'(fault) << CAND_FLAG_FAULT) |
                (int'(storm) << CAND_FLAG_STORM) | (int'(overflow) << CAND_FLAG_OVERFLOW);
        records.push_back(make_record(
                          block_index,
                          0,
                          0,
                          flags,
                          0,
                          block_hits > 16'hFFFF ? 16'hFFFF : block_hits,
                          0,
                          0,
                          0,
                          0,
                          seq_number
                          ));
        seq_number++;
      end else begin
        foreach (queue[k]) begin
          chl_cluster c;
          c = queue[k];
          flags = (int'(c.carried) << CAND_FLAG_CARRIED) | (int'(fault || c.fault) << CAND_FLAG_FAULT);
          records.push_back(make_record(
                            c.peak_time,
                            c.peak_dm,
                            1 << c.peak_code,
                            flags,
                            c.peak_snr,
                            c.count,
                            c.dm_low,
                            c.dm_high,
                            sat_offset(c.time_low - c.peak_time),
                            sat_offset(c.time_high - c.peak_time),
                            seq_number
                            ));
          seq_number++;
        end
      end
      next_short_list(storm || overflow);
      in_block = 0;
    endfunction

    // Keep the queued clusters, the listed ones whose reach runs past the block end and, after a veto, the
    // clusters that were to be carried
    //
    // Entries from a vetoed block stay for one block only, whatever their reach.
    function void next_short_list(bit vetoed);
      chl_cluster kept[$];
      foreach (short_list[k])
        if (!short_list[k].from_veto && short_list[k].reach(delta_t) >= longint'(block_index) + BLOCK_SPECTRA)
          kept.push_back(short_list[k]);
      short_list = queued_now;
      foreach (short_list[k]) short_list[k].from_veto = vetoed;
      foreach (kept[k]) short_list.push_back(kept[k]);
      if (vetoed) begin
        foreach (parked[k]) begin
          if (parked[k] != null) begin
            parked[k].from_veto = 1;
            short_list.push_back(parked[k]);
          end
          parked[k] = null;
        end
      end
      while (short_list.size() > SHORT_LIST_MAX) void'(short_list.pop_back());
      queued_now.delete();
    endfunction
  endclass

  // One read burst in flight, with the block and item that each beat feeds
  class chl_read_burst;
    longint unsigned addr;
    int beats;
    int returned;
    longint unsigned start;
    int timeout;
    bit expired;
    ring_e ring[];
    longint unsigned block_number[];
    longint unsigned item[];  // tile number * channels + channel, or coarse group
    int tier[];  // tier of a tier ring beat, else 0
    bit tier_stage1[];
    bit outside[];  // stage-1 ring beat that holds no sample of its window

    function new(longint unsigned addr, int beats, longint unsigned start, int timeout);
      this.addr = addr;
      this.beats = beats;
      this.start = start;
      this.timeout = timeout;
      returned = 0;
      expired = 0;
      ring = new[beats];
      block_number = new[beats];
      item = new[beats];
      tier = new[beats];
      tier_stage1 = new[beats];
      outside = new[beats];
      foreach (ring[k]) ring[k] = RING_CAND;
      foreach (tier[k]) tier[k] = 0;
    endfunction
  endclass

  // Cycles in which every ID of one direction is quarantined, so that its new requests fail at once
  class chl_fail_spans;
    longint unsigned first[$];
    longint unsigned last[$];
    bit active;

    function void update(bit quarantined, longint unsigned cycle);
      if (quarantined && !active) begin
        first.push_back(cycle);
        last.push_back(cycle);
      end
      if (quarantined) last[last.size()-1] = cycle;
      active = quarantined;
    endfunction

    function bit overlaps(longint unsigned from, longint unsigned to);
      foreach (first[k]) if (first[k] <= to && last[k] >= from) return 1;
      return 0;
    endfunction

    function bit any();
      return first.size() > 0;
    endfunction
  endclass

  typedef class chl_dump;
  typedef class chl_tier_checker;

  // A hit stream record of a tier pass, with the global trial number
  typedef struct {
    hit_kind_e kind;
    int tier;
    int dm;
    int sweep;
    int time_offset;
    int width_code;
    int snr;
    longint unsigned block_index;
    bit fault;
    bit flush;
  } tier_hit_t;

  // Reference model

  class chl_ref_model;
    int checks, errors;
    chl_model_cfg cfg;

    // Event counts, by counter name
    longint unsigned count[string];

    // Ingest
    bit enabled;
    bit started;
    bit restart_pending;
    bit flushed;
    longint unsigned head;
    longint unsigned newest;
    longint unsigned history_start;
    int stale_run;
    chl_spectrum window[longint unsigned];

    // Normalizer, accumulators with ACC_FRAC bits below Q8.8 and Q16.8
    longint mean_acc[];
    longint var_acc[];
    int gain_now[];
    int warm[];
    bit seeded[];
    int tile_k[];
    longint tile_s2[];
    longint tile_s4[];
    int tile_clipped[];
    byte tile_value[];  // spectrum * channels + channel
    bit tile_spectrum_mask[TILE_SPECTRA];
    bit tile_restart;
    longint unsigned tile_index;
    int tile_fill;
    longint unsigned tiles_made;
    longint unsigned released;
    longint unsigned last_released;
    bit any_released;

    // Stage-1 input, kept fixed in size for simulation speed
    int series[MAX_CHANNELS * (S1_HISTORY_BLOCKS + 1) * BLOCK_SPECTRA];

    // Blocks and checks
    chl_block blocks[longint unsigned];
    longint unsigned blocks_made;
    chl_block open_block;
    chl_tile tm_pending[$];
    chl_block s1_pending[$];
    longint unsigned dd_block_number;
    int dd_position;
    bit dd_started;
    longint unsigned search_number;
    hit_t hw_hits[$];
    hit_t model_hits[$];

    // Reads in flight by ID
    chl_read_burst reads[RD_SLOTS];

    // Writes in flight by ID, and the spans in which a direction fails new requests at once
    bit write_open[WR_SLOTS];
    bit write_expired[WR_SLOTS];
    longint unsigned write_start[WR_SLOTS];
    chl_fail_spans read_spans;
    chl_fail_spans write_spans;
    longint unsigned now;

    // Stage-1 reads: the block being read and its beats in read order
    longint unsigned s1_read_number;
    longint unsigned tm_order[$];  // tile number * channels + channel
    bit tm_order_optional[$];
    int tm_subband_end[];
    bit tm_order_built;
    int tm_read_next;
    longint unsigned tm_read_cycle;
    longint unsigned s1_start_cycle[longint unsigned];

    // Stage-2 reads by block, group, subband and ring beat
    bit s2_read_beats[longint unsigned];
    longint unsigned s2_group_cycle;

    // Table banks
    chl_table_mirror mirror;
    chl_dump dump;
    chl_tier_checker tiers;
    chl_model_cfg tables_now;
    chl_model_cfg tables_next;
    bit block_flush_now;
    bit block_switch_now;
    longint unsigned swaps_accepted;
    longint unsigned switch_blocks;
    longint unsigned switch_indices[$];
    bit any_searched;
    longint unsigned last_searched_index;

    // Search, clustering and records
    chl_bxs_model bxs;
    chl_clu_model clu;
    longint unsigned next_sequence;
    logic [255:0] expected_record[longint unsigned];
    longint unsigned records_expected;
    longint unsigned next_written;
    longint unsigned written_count;
    longint unsigned ring_full_drops;
    int cand_slot[longint unsigned];
    logic [255:0] ring_content[int];
    logic [255:0] ring_failed_record[int];
    bit ring_write_failed[int];
    int host_slot;
    longint unsigned host_reads;
    longint unsigned next_trigger;
    longint unsigned trigger_drops;
    longint unsigned next_host;
    int messages[string];
    int bad_tiles[longint unsigned];

    // Sample flags of each searched block, kept when a test asks for them
    bit keep_flags;
    flag_row_t kept_flags[longint unsigned];

    function new(chl_model_cfg cfg, chl_table_mirror mirror = null);
      int channels;
      this.cfg = cfg;
      this.mirror = mirror;
      tables_now = cfg;
      tables_next = cfg;
      block_flush_now = 0;
      block_switch_now = 0;
      swaps_accepted = 0;
      switch_blocks = 0;
      any_searched = 0;
      channels = cfg.num_channels;
      checks = 1;
      errors = cfg.table_errors > 0;
      enabled = 0;
      started = 0;
      flushed = 0;
      mean_acc = new[channels];
      var_acc = new[channels];
      gain_now = new[channels];
      warm = new[channels];
      seeded = new[channels];
      tile_k = new[channels];
      tile_s2 = new[channels];
      tile_s4 = new[channels];
      tile_clipped = new[channels];
      tile_value = new[channels * TILE_SPECTRA];
      tile_fill = 0;
      tiles_made = 0;
      released = 0;
      any_released = 0;
      blocks_made = 0;
      open_block = null;
      dd_block_number = 0;
      dd_position = 0;
      dd_started = 0;
      search_number = 0;
      bxs = new(cfg.num_dms());
      clu = new(cfg.delta_dm, cfg.delta_t, cfg.storm_limit);
      next_sequence = 0;
      records_expected = 0;
      next_written = 0;
      written_count = 0;
      ring_full_drops = 0;
      host_reads = 0;
      next_trigger = 0;
      trigger_drops = 0;
      next_host = 0;
      host_slot = 0;
      read_spans = new();
      write_spans = new();
      now = 0;
      s1_read_number = 0;
      tm_order_built = 0;
      tm_read_next = 0;
      tm_read_cycle = 0;
      s2_group_cycle = 0;
    endfunction

    function void bump(string name, longint unsigned amount = 1);
      if (!count.exists(name)) count[name] = 0;
      count[name] += amount;
    endfunction

    function longint unsigned counter(string name);
      if (!count.exists(name)) return 0;
      return count[name];
    endfunction

    function bit pass(bit ok);
      checks++;
      return ok;
    endfunction

    function void reject(string what, string detail);
      checks++;
      fail(what, detail);
    endfunction

    function void fail(string what, string detail);
      errors++;
      if (!messages.exists(what)) messages[what] = 0;
      messages[what]++;
      if (messages[what] <= MESSAGE_LIMIT) $display("model: MISMATCH %s %s", what, detail);
      if (messages[what] == MESSAGE_LIMIT)
        $display("model: further %s mismatches are counted only", what);
    endfunction

    // Control

    function void enable();
      if (tiers != null) tiers.enable();
      foreach (seeded[c]) seeded[c] = 0;
      enabled   = 1;
      started   = 0;
      stale_run = 0;
      window.delete();
    endfunction

    function void disable_stream();
      if (started) complete_block();
      enabled = 0;
      started = 0;
      flushed = 1;
    endfunction

    // Take the bank that an accepted CTRL.SWAP made active, for the next block that ingest starts
    function void swap_request();
      if (mirror == null) begin
        reject("swap", "no table mirror attached to the model");
        return;
      end
      tables_next = cfg.copy();
      tables_next.copy_tables(mirror.bank[mirror.active]);
      tables_next.bank = mirror.active;
      swaps_accepted++;
      if (!pipeline_busy()) mirror.busy = 0;
    endfunction

    function bit pipeline_busy();
      if (started && (head % BLOCK_SPECTRA != 0 || open_block != null)) return 1;
      return dd_block_number < blocks_made || dd_position != 0;
    endfunction

    // Apply a pending swap at the first spectrum of a block, also one made before the model was attached
    function void begin_block(longint unsigned index);
      if (tiers != null) tiers.block_start(index, mirror != null && mirror.switch_pending, mirror == null ? 0 : mirror.active);
      block_flush_now  = 0;
      block_switch_now = 0;
      if (mirror == null || !mirror.switch_pending) return;
      tables_now = tables_next;
      if (mirror.pending_history) history_start = index;
      block_flush_now = mirror.pending_flush;
      block_switch_now = 1;
      $display("model: switch block at %0d, bank %0d, history start %0d, flush %0d", index, tables_now.bank,
               mirror.pending_history, mirror.pending_flush);
      if (dump != null) dump.switch_tables(index, tables_now, mirror.pending_history, mirror.pending_flush);
      mirror.switch_pending = 0;
      mirror.pending_history = 0;
      mirror.pending_flush = 0;
      switch_blocks++;
      switch_indices.push_back(index);
    endfunction

    // Ingest

    function void packet(logic [63:0] beats[$]);
      logic [47:0] index48;
      logic [47:0] distance48;
      longint diff;
      longint unsigned index;
      int first;
      int channels;
      int groups;
      bit invalid;
      bit duplicate;
      chl_spectrum spectrum;

      if (!enabled) return;

      // Check the header
      if (beats.size() < 2) begin
        bump("LENGTH_ERROR");
        return;
      end
      if (header_crc(beats[0], beats[1]) != beats[1][63:48]) begin
        bump("CRC_ERROR");
        return;
      end
      if (beats[0][63:48] != 16'(cfg.beam_id)) begin
        bump("BEAM_ERROR");
        return;
      end
      first = beats[1][15:0];
      channels = beats[1][31:16];
      invalid = beats[1][32];
      if (first % GROUP_CHANNELS != 0 || channels % GROUP_CHANNELS != 0 || channels == 0 ||
          first + channels > cfg.num_channels) begin
        bump("RANGE_ERROR");
        return;
      end
      if (beats.size() != 2 + channels / GROUP_CHANNELS) begin
        bump("LENGTH_ERROR");
        return;
      end
      index48 = beats[0][47:0];

      // Start the stream at the packet's block
      if (!started) begin
        start_stream({16'h0, index48});
      end

      distance48 = index48 - head[47:0];
      diff = {{16{distance48[47]}}, distance48};
      index = head + diff;

      // Drop stale packets, and restart at the block of the one that ends a stale run
      if (diff < 0) begin
        bump("STALE");
        stale_run++;
        if (stale_run > cfg.stale_limit) restart_stream(index);
        return;
      end else if (diff >= cfg.resync_limit) begin
        restart_stream(index);
        diff = index - head;
      end
      stale_run = 0;

      // Move the window up to the packet
      if (index > newest) newest = index;
      release_ready();

      // Admit unless a group is already present
      if (!window.exists(index)) window[index] = new(index, cfg.num_channels);
      spectrum = window[index];
      groups = channels / GROUP_CHANNELS;
      duplicate = 0;
      for (int g = 0; g < groups; g++) begin
        if (spectrum.group_present[first/GROUP_CHANNELS+g]) duplicate = 1;
      end
      if (duplicate) begin
        bump("DUPLICATE");
        if (!spectrum.any_present()) window.delete(index);
        return;
      end
      bump("PACKETS");
      for (int g = 0; g < groups; g++) begin
        int group;
        group = first / GROUP_CHANNELS + g;
        spectrum.group_present[group] = 1;
        spectrum.group_invalid[group] = invalid;
        for (int j = 0; j < GROUP_CHANNELS; j++) begin
          spectrum.samples[group*GROUP_CHANNELS+j] = beats[2+g][8*j+:8];
        end
      end
      release_ready();
    endfunction

    function void start_stream(longint unsigned index);
      started = 1;
      head = index & BLOCK_MASK;
      newest = head;
      history_start = head;
      restart_pending = 1;
      stale_run = 0;
      window.delete();
    endfunction

    function void restart_stream(longint unsigned index);
      bump("RESYNC");
      complete_block();
      start_stream(index);
    endfunction

    // Finish the block in progress with its data and fills
    //
    // A block is in progress only once one of its spectra has left. Before that the window is
    // dropped with its packets, and no fill of that block is sent.
    function void complete_block();
      if (head % BLOCK_SPECTRA != 0) begin
        do release_head(); while (head % BLOCK_SPECTRA != 0);
      end
      window.delete();
    endfunction

    function void release_ready();
      forever begin
        if (window.exists(head) && window[head].all_present()) release_head();
        else if (newest >= head + REORDER_DEPTH) release_head();
        else break;
      end
    endfunction

    // Raise the newest index by one, as one period of the pacing clock does
    function bit pace();
      if (!started || cfg.spectrum_period == 0) return 0;
      newest++;
      release_ready();
      return 1;
    endfunction

    function void release_head();
      chl_spectrum spectrum;
      if (window.exists(head)) begin
        spectrum = window[head];
        window.delete(head);
      end else begin
        spectrum = new(head, cfg.num_channels);
      end
      spectrum.fill = !spectrum.any_present();
      if (spectrum.fill) bump("MISSING");
      else if (!spectrum.all_present()) bump("INCOMPLETE");
      spectrum.restart = restart_pending;
      restart_pending  = 0;
      if (head % BLOCK_SPECTRA == 0) begin_block(head);

      // Every index once and in order, except across a restart
      if (any_released && !spectrum.restart && spectrum.index != last_released + 1)
        $display("model: ERROR release order %0d after %0d", spectrum.index, last_released);
      last_released = spectrum.index;
      any_released  = 1;
      released++;
      head++;
      normalize(spectrum);
    endfunction

    // Normalizer

    function void normalize(chl_spectrum spectrum);
      int position;
      longint zero_dm_sum;
      int zero_dm_count;
      bit spectrum_masked;
      int channels;
      channels = cfg.num_channels;
      position = spectrum.index % TILE_SPECTRA;
      if (position == 0) begin
        tile_index   = spectrum.index;
        tile_restart = spectrum.restart;
        foreach (tile_k[c]) begin
          tile_k[c] = 0;
          tile_s2[c] = 0;
          tile_s4[c] = 0;
          tile_clipped[c] = 0;
        end
      end
      zero_dm_sum   = 0;
      zero_dm_count = 0;

      for (int c = 0; c < channels; c++) begin
        int x;
        int group;
        bit flagged;
        int n;
        group = c / GROUP_CHANNELS;
        x = spectrum.samples[c];
        n = 0;
        flagged = !spectrum.group_present[group] || spectrum.group_invalid[group] ||
                  tables_now.chmask[c];
        if (!flagged && x >= cfg.sat_level) begin
          flagged = 1;
          bump("SATURATED");
        end
        if (!flagged) begin
          if (!seeded[c]) begin
            mean_acc[c] = longint'(x) << (8 + ACC_FRAC);
            var_acc[c] = longint'(cfg.seed_var) << ACC_FRAC;
            gain_now[c] = gain(cfg.seed_var);
            warm[c] = 1;
            seeded[c] = 1;
          end else begin
            longint d;
            longint r;
            longint mean_now;
            longint var_now;
            longint v_next;
            int step;
            bit clipped;
            mean_now = mean_acc[c] >> ACC_FRAC;
            var_now = var_acc[c] >> ACC_FRAC;
            d = 256 * x - mean_now;
            clipped = (warm[c] == WARM_FULL) &&
                      (4 * d * d > longint'(cfg.clip_sq) * var_now * 256);
            r = sat127(asr(d * gain_now[c] + (1 << 19), 20));
            tile_k[c]++;
            tile_s2[c] += r * r;
            tile_s4[c] += r * r * r * r;
            zero_dm_count++;
            if (clipped) begin
              bump("CLIPPED");
              tile_clipped[c]++;
            end else begin
              n = int'(r);
              step = warm_step(warm[c], cfg.alpha_shift);
              mean_acc[c] += scale_step(d, step);
              v_next = var_acc[c] + scale_step(((d * d) >> 8) - var_now, step);
              if (v_next < 0) v_next = 0;
              if (v_next > VAR_ACC_MAX) v_next = VAR_ACC_MAX;
              var_acc[c] = v_next;
              gain_now[c] = gain(longint'(v_next >> ACC_FRAC));
              if (warm[c] < WARM_FULL) warm[c]++;
            end
          end
        end
        zero_dm_sum += n;
        tile_value[position*channels+c] = byte'(n);
      end

      // Zero-DM test
      spectrum_masked = spectrum.fill;
      if (cfg.zero_dm_sq != 0 && zero_dm_sum > 0 &&
          4 * zero_dm_sum * zero_dm_sum > longint'(cfg.zero_dm_sq) * zero_dm_count * 256) begin
        spectrum_masked = 1;
        bump("ZERO_DM");
      end
      tile_spectrum_mask[position] = spectrum_masked;

      if (position == TILE_SPECTRA - 1) finish_tile();
    endfunction

    function void finish_tile();
      chl_tile tile;
      int channels;
      channels = cfg.num_channels;
      tile = new(tiles_made, tile_index, channels);
      tiles_made++;
      tile.spectrum_mask = tile_spectrum_mask;
      tile.empty = 1;
      foreach (tile_spectrum_mask[s]) if (!tile_spectrum_mask[s]) tile.empty = 0;

      for (int c = 0; c < channels; c++) begin
        bit channel_masked;
        longint moment;
        longint spread;
        moment = 16 * longint'(tile_k[c]) * tile_s4[c];
        spread = tile_s2[c] * tile_s2[c];
        channel_masked = (tile_k[c] < KURT_MIN_COUNT) ||
                         (cfg.kurt_high != 0 && moment > cfg.kurt_high * spread) ||
                         (moment < cfg.kurt_low * spread);
        if (channel_masked) bump("KURTOSIS");
        for (int s = 0; s < TILE_SPECTRA; s++) begin
          byte unsigned sample;
          sample = byte'(tile_value[s*channels+c]);
          if (channel_masked || tile_spectrum_mask[s]) sample = 0;
          tile.data[c*TILE_SPECTRA+s] = sample;
        end

        // Reseed a channel whose every sample of the tile was clipped
        if (seeded[c] && tile_k[c] >= RESEED_MIN && tile_clipped[c] == tile_k[c]) begin
          seeded[c] = 0;
          bump("RESEED");
        end
      end

      // Expect no write of an empty tile, because its samples all read as 0 and the ring keeps what the slot held
      if (tile.empty) bump("EMPTY_TILES");
      else tm_pending.push_back(tile);

      // Collect tiles into blocks
      if (tile_index % BLOCK_SPECTRA == 0) begin
        open_block = new(blocks_made, tile_index);
        open_block.restart = tile_restart;
        open_block.history_start = history_start;
        open_block.tables = tables_now;
        open_block.flush = block_flush_now;
        open_block.switch_block = block_switch_now;
      end
      if (open_block == null) begin
        $display("model: ERROR tile %0d outside a block", tile_index);
        return;
      end
      open_block.tiles[(tile_index%BLOCK_SPECTRA)/TILE_SPECTRA] = tile;
      for (int s = 0; s < TILE_SPECTRA; s++) begin
        open_block.spectrum_mask[tile_index%BLOCK_SPECTRA+s] = tile_spectrum_mask[s];
      end
      if ((tile_index % BLOCK_SPECTRA) / TILE_SPECTRA == TILES_PER_BLOCK - 1) begin
        blocks[open_block.number] = open_block;
        if (tiers != null) tiers.block_done(open_block);
        blocks_made++;
        s1_pending.push_back(open_block);
        open_block = null;
        prune();
      end
    endfunction

    // Drop data that no stage reads again
    function void prune();
      longint unsigned old[$];
      foreach (blocks[n]) if (n + MASK_REACH_BLOCKS + 2 < dd_block_number) old.push_back(n);
      foreach (old[k]) blocks.delete(old[k]);
    endfunction

    // Stage 1
    // Block of the stream that starts at an index, or null
    function chl_block block_at(chl_block block, longint unsigned index);
      longint unsigned back;
      if (index > block.index) return null;
      back = (block.index - index) / BLOCK_SPECTRA;
      if (back > block.number) return null;
      if (!blocks.exists(block.number - back)) return null;
      if (blocks[block.number-back].index != index) return null;
      return blocks[block.number-back];
    endfunction

    function void stage1(chl_block block);
      int subbands;
      int coarse;
      int channels;
      int series_length;
      int sums[BLOCK_SPECTRA];
      if (block.s1_done && !block.s1_stale) return;
      subbands = cfg.num_subbands();
      coarse = cfg.num_coarse;
      channels = cfg.num_channels;
      series_length = (S1_HISTORY_BLOCKS + 1) * BLOCK_SPECTRA;

      // Gather each channel's series of blocks N-2 to N
      for (int k = 0; k < channels * series_length; k++) series[k] = 0;
      for (int b = 0; b <= S1_HISTORY_BLOCKS; b++) begin
        chl_block source;
        longint unsigned start;
        source = window_source(block, S1_HISTORY_BLOCKS - b);
        if (source == null) continue;
        start = block.index - (S1_HISTORY_BLOCKS - b) * BLOCK_SPECTRA;
        for (int k = 0; k < TILES_PER_BLOCK; k++) begin
          chl_tile tile;
          tile = source.tiles[k];
          if (tile.failed || tile.empty) continue;
          for (int c = 0; c < channels; c++) begin
            if (block.tm_read_failed.exists(tile.number * channels + c)) continue;
            for (int s = 0; s < TILE_SPECTRA; s++) begin
              longint unsigned sample_index;
              sample_index = start + k * TILE_SPECTRA + s;
              if (sample_index < block.history_start) continue;
              series[c*series_length+b*BLOCK_SPECTRA+k*TILE_SPECTRA+s] =
                  int'($signed(tile.data[c*TILE_SPECTRA+s]));
            end
          end
        end
      end

      // Sum each subband at each coarse delay
      for (int d = 0; d < coarse; d++) begin
        for (int s = 0; s < subbands; s++) begin
          foreach (sums[t]) sums[t] = 0;
          for (int j = 0; j < SUBBAND_CHANNELS; j++) begin
            int c;
            int base;
            c = s * SUBBAND_CHANNELS + j;
            base = c * series_length + S1_HISTORY_BLOCKS * BLOCK_SPECTRA - block.tables.delta1(c, d);
            for (int t = 0; t < BLOCK_SPECTRA; t++) sums[t] += series[base+t];
          end
          for (int t = 0; t < BLOCK_SPECTRA; t++) begin
            block.s1[(d*subbands+s)*BLOCK_SPECTRA+t] = shortint'(sums[t]);
          end
        end
      end
      block.s1_stale = 0;
      if (block.s1_done) return;
      block.s1_seen   = new[coarse * subbands * (BLOCK_SPECTRA / 16)];
      block.s1_unseen = coarse * subbands * (BLOCK_SPECTRA / 16);
      block.s1_failed = new[coarse * subbands];
      block.s1_done   = 1;
    endfunction

    // Block a number of blocks back in a block's stage-1 window, or null before the stream or its
    // history start
    function chl_block window_source(chl_block block, int back);
      longint unsigned start;
      if (block.index < back * BLOCK_SPECTRA) return null;
      start = block.index - back * BLOCK_SPECTRA;
      if (start + BLOCK_SPECTRA <= block.history_start) return null;
      return block_at(block, start);
    endfunction

    // Tile of a block's stage-1 window held in a time-major slot, or null
    function chl_tile window_tile(chl_block block, int slot);
      for (int b = 0; b <= S1_HISTORY_BLOCKS; b++) begin
        chl_block source;
        source = window_source(block, b);
        if (source == null) continue;
        foreach (source.tiles[k]) begin
          if (source.tiles[k] != null && source.tiles[k].number % cfg.tm_tiles == slot)
            return source.tiles[k];
        end
      end
      return null;
    endfunction

    // A block's own failed tiles and the memory errors of its stage 1 mark its descriptor
    function bit descriptor_fault(chl_block block);
      foreach (block.tiles[k]) if (block.tiles[k] != null && block.tiles[k].failed) return 1;
      if (block.s1_memory_fault) return 1;
      foreach (block.s1_failed[q]) if (block.s1_failed[q]) return 1;
      return 0;
    endfunction

    // Tell whether a block's slot of a stage-1 stream was poisoned by a failed write or a failed time-major read
    function bit slot_poisoned(chl_block block, int stream);
      if (block.tm_poisoned.exists(stream % cfg.num_subbands())) return 1;
      return block.s1_failed.size() > stream && block.s1_failed[stream];
    endfunction

    // A trial's samples and markers carry the block's descriptor fault, a failed read of the group's windows and
    // a poisoned slot in them
    function bit trial_fault(chl_block block, int dm);
      int group;
      group = dm / FINE_PER_COARSE;
      if (block.fault || block.group_error.exists(group)) return 1;
      return block.group_poisoned.size() > group && block.group_poisoned[group];
    endfunction

    // Stage 2

    function void stage2(chl_block block);
      int subbands;
      int dms;
      int delays[];
      bit group_poisoned[];
      chl_block source[MASK_REACH_BLOCKS + 1];
      longint unsigned history;
      int mask_prefix[];
      int mask_length;
      longint mask_origin;
      if (block.dd_done) return;
      subbands = cfg.num_subbands();
      dms = cfg.num_dms();
      history = block.history_start;

      // Stage-1 blocks within reach
      for (int b = 0; b <= MASK_REACH_BLOCKS; b++) begin
        source[b] = null;
        if (block.index >= longint'(b) * BLOCK_SPECTRA)
          source[b] = block_at(block, block.index - b * BLOCK_SPECTRA);
        if (source[b] != null && b <= S2_REACH_BLOCKS) stage1(source[b]);
      end

      // Masked spectra, as a running count
      mask_length = (MASK_REACH_BLOCKS + 1) * BLOCK_SPECTRA;
      mask_origin = longint'(block.index) + BLOCK_SPECTRA - mask_length;
      mask_prefix = new[mask_length + 1];
      mask_prefix[0] = 0;
      for (int k = 0; k < mask_length; k++) begin
        int b;
        bit masked;
        b = MASK_REACH_BLOCKS - k / BLOCK_SPECTRA;
        masked = 0;
        if (source[b] != null) masked = source[b].spectrum_mask[k%BLOCK_SPECTRA];
        mask_prefix[k+1] = mask_prefix[k] + masked;
      end

      // Poisoned stage-1 slots in each group's window
      group_poisoned = new[cfg.num_coarse];
      for (int d = 0; d < cfg.num_coarse; d++) begin
        for (int s = 0; s < subbands; s++) begin
          int top;
          longint first;
          longint last;
          top   = block.tables.delta2(s, d * FINE_PER_COARSE + FINE_PER_COARSE - 1);
          first = longint'(block.index) - top;
          last  = first + S2_WINDOW_SAMPLES - 1;
          for (
              longint tau = first & ~longint'(BLOCK_SPECTRA - 1); tau <= last; tau += BLOCK_SPECTRA
          ) begin
            int b;
            b = int'((longint'(block.index) - tau) / BLOCK_SPECTRA);
            if (b < 0 || b > MASK_REACH_BLOCKS || source[b] == null) continue;
            if (slot_poisoned(source[b], d * subbands + s)) group_poisoned[d] = 1;
          end
        end
      end

      block.dd_value = new[dms * BLOCK_SPECTRA];
      block.dd_flag = new[dms * BLOCK_SPECTRA];
      delays = new[subbands];
      for (int dm = 0; dm < dms; dm++) begin
        int d;
        int span;
        int reach;
        d = dm / FINE_PER_COARSE;
        reach = 0;
        for (int s = 0; s < subbands; s++) begin
          delays[s] = block.tables.delta2(s, dm);
          if (delays[s] > reach) reach = delays[s];
        end
        span = reach;
        for (int t = 0; t < BLOCK_SPECTRA; t++) begin
          longint sum;
          longint now;
          bit flag;
          int masked;
          int mask_end;
          now = longint'(block.index) + t;
          flag = (now - reach - DELAY1_MAX < longint'(history)) || group_poisoned[d];
          mask_end = int'(now - mask_origin) + 1;
          if (mask_end - span - 1 >= 0)
            masked = mask_prefix[mask_end] - mask_prefix[mask_end-span-1];
          else masked = mask_prefix[mask_end];
          if (256 * masked > cfg.mask_frac * (span + 1)) flag = 1;
          sum = 0;
          if (!flag) begin
            for (int s = 0; s < subbands; s++) begin
              longint tau;
              int b;
              int position;
              chl_block held;
              tau = now - delays[s];
              b = int'((longint'(block.index) + BLOCK_SPECTRA - 1 - tau) / BLOCK_SPECTRA);
              position = (d * subbands + s) * BLOCK_SPECTRA + int'(tau % BLOCK_SPECTRA);
              held = source[b];
              if (held != null) sum += held.s1[position];
            end
          end
          block.dd_value[dm*BLOCK_SPECTRA+t] = int'(wrap_signed(sum, S2_SUM_W));
          block.dd_flag[dm*BLOCK_SPECTRA+t]  = flag;
        end
      end
      block.group_poisoned = group_poisoned;
      block.dd_received = 0;
      block.dd_done = 1;
    endfunction

    // Search, clustering and records

    // A stream start and a flushed switch block both flag the boxcar history
    function void search(chl_block block);
      bit stream_start;
      bit dm_fault;
      bit record_fault;
      if (block.searched) return;
      stream_start = block.restart || !any_searched ||
                     block.index != last_searched_index + BLOCK_SPECTRA;
      if (stream_start || block.flush) bxs.restart();
      if (stream_start) bxs.drop_statistics();
      block.hits.delete();
      dm_fault = 0;
      record_fault = 0;
      for (int dm = 0; dm < cfg.num_dms(); dm++) begin
        hit_t marker;
        dm_fault = trial_fault(block, dm);
        record_fault = record_fault || dm_fault;
        bxs.search_dm(dm, block.dd_value, block.dd_flag, dm * BLOCK_SPECTRA, block.tables.thresh,
                      cfg.bxs_min_count, cfg.bxs_clip, cfg.out_frac, block.index, dm_fault,
                      block.tables.sweep(dm), block.hits);
        marker = '0;
        marker.kind = HIT_DM_END;
        marker.dm = DM_W'(dm);
        marker.sweep = SWEEP_W'(block.tables.sweep(dm));
        marker.block_index = block.index;
        marker.fault = dm_fault;
        block.hits.push_back(marker);
      end
      begin
        hit_t marker;
        marker = '0;
        marker.kind = HIT_BLOCK_END;
        marker.dm = DM_W'(cfg.num_dms() - 1);
        marker.block_index = block.index;
        marker.fault = dm_fault;
        block.hits.push_back(marker);
      end
      foreach (block.hits[k]) block.hits[k].flush = block.flush;
      block.searched = 1;
      any_searched = 1;
      last_searched_index = block.index;
      if (keep_flags) kept_flags[block.index] = block.dd_flag;
      block.dd_value.delete();
      block.dd_flag.delete();

      // Cluster the block's hits
      begin
        logic [255:0] records[$];
        int absorbed_before;
        absorbed_before = clu.absorbed;
        clu.start_block(block.index, stream_start, block.flush);
        foreach (block.hits[k]) begin
          hit_t h;
          h = block.hits[k];
          if (h.kind == HIT_HIT) begin
            bump("HITS");
            clu.hit(h.dm, longint'(block.index) + h.time_offset, h.width_code, h.snr, h.sweep, h.fault);
          end else if (h.kind == HIT_DM_END) begin
            clu.dm_end(h.dm);
          end
        end
        clu.block_end(record_fault, next_sequence, records);
        bump("ABSORBED", clu.absorbed - absorbed_before);
        bump("SPAN", clu.span_hits);

        // The boxcar search learns the span when the storm-vetoed block is released
        if (clu.storm) begin
          bxs.span_set(block.index);
          if (dump != null) dump.storm(block.index);
        end
        foreach (records[k]) begin
          cand_record_t record;
          record = records[k];
          expected_record[record.sequence_number] = records[k];
          records_expected++;
          if (record.flags[CAND_FLAG_VETO]) bump("VETO");
        end
      end
      foreach (block.hits[k]) model_hits.push_back(block.hits[k]);
      compare_hits();
      bump("BLOCKS");
      if (mirror != null && !started && !pipeline_busy()) mirror.busy = 0;
    endfunction

    // Tell whether a searched sample was flagged, and whether its block was searched
    function bit sample_flagged(longint unsigned index, int dm, output bit known);
      longint unsigned block_index;
      int position;
      flag_row_t row;
      block_index = index - index % BLOCK_SPECTRA;
      position = dm * BLOCK_SPECTRA + int'(index % BLOCK_SPECTRA);
      known = kept_flags.exists(block_index);
      if (!known) return 0;
      row = kept_flags[block_index];
      return row[position];
    endfunction

    function string hit_text(hit_t h);
      return $sformatf(
          "kind %0d dm %0d sweep %0d t %0d code %0d snr %0d block %0d flush %0d fault %0d",
          h.kind,
          h.dm,
          h.sweep,
          h.time_offset,
          h.width_code,
          h.snr,
          h.block_index,
          h.flush,
          h.fault
      );
    endfunction

    function void compare_hits();
      while (hw_hits.size() > 0 && model_hits.size() > 0) begin
        hit_t seen;
        hit_t expected;
        bit   same;
        seen = hw_hits.pop_front();
        expected = model_hits.pop_front();
        // Markers carry no time, width or S/N
        same = (seen.kind == expected.kind) && (seen.block_index == expected.block_index) &&
               (seen.dm == expected.dm) && (seen.sweep == expected.sweep) &&
               (seen.flush == expected.flush) && (seen.fault == expected.fault);
        if (expected.kind == HIT_HIT)
          same = same && (seen.time_offset == expected.time_offset) &&
                 (seen.width_code == expected.width_code) && (seen.snr == expected.snr);
        if (!pass(same))
          fail("hit", $sformatf("expected %s seen %s", hit_text(expected), hit_text(seen)));
      end
    endfunction

    // Observations

    function void axi_write(longint unsigned addr, logic [255:0] data, bit error);
      bit tier_stage1;
      longint unsigned tm_size;
      longint unsigned s1_size;
      longint unsigned cand_size;
      tm_size   = longint'(cfg.tm_tiles) * cfg.num_channels * BEAT_BYTES;
      s1_size   = longint'(cfg.num_coarse) * cfg.num_subbands() * cfg.s1_blocks * 512;
      cand_size = longint'(cfg.cand_records) * BEAT_BYTES;
      if (tiers != null && tiers.ring_of(addr, tier_stage1) != 0) begin
        // Tier time-major beats carry a WSTRB, so the testbench passes them to the checker itself
        if (tier_stage1) tiers.s1_write(tiers.ring_of(addr, tier_stage1), addr, data, error);
        return;
      end
      if (addr >= cfg.tm_base && addr < cfg.tm_base + tm_size)
        tm_write(addr - cfg.tm_base, data, error);
      else if (addr >= cfg.s1_base && addr < cfg.s1_base + s1_size)
        s1_write(addr - cfg.s1_base, data, error);
      else if (addr >= cfg.cand_base && addr < cfg.cand_base + cand_size)
        cand_write(addr - cfg.cand_base, data, error);
      else reject("write address", $sformatf("0x%0h outside every ring", addr));
    endfunction

    function void tm_write(longint unsigned offset, logic [255:0] data, bit error);
      longint unsigned beat;
      int slot;
      int channel;
      chl_tile tile;
      logic [255:0] expected;
      int paced;
      beat = offset / BEAT_BYTES;
      slot = int'(beat / cfg.num_channels);
      channel = int'(beat % cfg.num_channels);

      // Find the oldest tile of this slot still missing the channel
      tile = null;
      paced = 0;
      forever begin
        foreach (tm_pending[k]) begin
          if (tm_pending[k].number % cfg.tm_tiles == slot && !tm_pending[k].seen[channel]) begin
            tile = tm_pending[k];
            break;
          end
        end
        if (tile != null || paced > cfg.tm_tiles * TILE_SPECTRA || !pace()) break;
        paced++;
      end
      if (tile == null) begin
        reject("tm write", $sformatf("slot %0d channel %0d not expected", slot, channel));
        return;
      end

      for (int s = 0; s < TILE_SPECTRA; s++) expected[8*s+:8] = tile.data[channel*TILE_SPECTRA+s];
      if (data != expected) begin
        if (!bad_tiles.exists(tile.index)) bad_tiles[tile.index] = 0;
        bad_tiles[tile.index]++;
      end
      if (!pass(data == expected))
        fail("tm beat", $sformatf(
             "tile %0d (index %0d) channel %0d expected %h seen %h",
             tile.number,
             tile.index,
             channel,
             expected,
             data
             ));
      tile.seen[channel] = 1;
      tile.unseen--;
      if (error) tile.failed = 1;
      if (tile.unseen == 0) begin
        foreach (tm_pending[k]) begin
          if (tm_pending[k] == tile) begin
            tm_pending.delete(k);
            break;
          end
        end
      end
    endfunction

    function bit pace_to_blocks(longint unsigned needed);
      while (blocks_made < needed) if (!pace()) return 0;
      return 1;
    endfunction

    function void s1_write(longint unsigned offset, logic [255:0] data, bit error);
      longint unsigned stream_size;
      int stream;
      int slot;
      int beat;
      chl_block block;
      logic [255:0] expected;
      int paced;
      stream_size = longint'(cfg.s1_blocks) * 512;
      stream = int'(offset / stream_size);
      slot = int'((offset % stream_size) / 512);
      beat = int'((offset % 512) / BEAT_BYTES);

      block = null;
      paced = 0;
      forever begin
        foreach (s1_pending[k]) begin
          if (s1_pending[k].number % cfg.s1_blocks == slot &&
              (!s1_pending[k].s1_done || !s1_pending[k].s1_seen[stream*16+beat])) begin
            block = s1_pending[k];
            break;
          end
        end
        if (block != null || paced > cfg.s1_blocks * BLOCK_SPECTRA || !pace()) break;
        paced++;
      end
      if (block == null) begin
        reject("s1 write", $sformatf("stream %0d slot %0d beat %0d not expected", stream, slot, beat
               ));
        return;
      end
      settle_tm_reads(block.number, stream % cfg.num_subbands());
      stage1(block);

      for (int j = 0; j < 16; j++) expected[16*j+:16] = block.s1[stream*BLOCK_SPECTRA+16*beat+j];
      if (!pass(data == expected))
        fail("s1 beat", $sformatf(
             "block %0d stream %0d (d %0d s %0d) beat %0d expected %h seen %h",
             block.index,
             stream,
             stream / cfg.num_subbands(),
             stream % cfg.num_subbands(),
             beat,
             expected,
             data
             ));
      block.s1_seen[stream*16+beat] = 1;
      block.s1_unseen--;
      if (error) block.s1_failed[stream] = 1;
      if (block.s1_unseen == 0) begin
        foreach (s1_pending[k]) begin
          if (s1_pending[k] == block) begin
            s1_pending.delete(k);
            break;
          end
        end
      end
    endfunction

    function string dd_text(int dm, int t, int value, bit flag);
      return $sformatf("dm %0d t %0d value %0d flag %0d", dm, t, value, flag);
    endfunction

    function void dd_sample(dd_sample_t s);
      if (s.tier != 0) begin
        if (tiers == null) reject("dd tier", $sformatf("tier %0d sample with no tier checker", s.tier));
        else tiers.dd_sample(int'(s.tier), tiers.tiers[int'(s.tier)-1].first_dm + int'(s.dm), int'(s.time_offset),
                             int'(s.value), s.flag, s.fault);
        return;
      end
      base_dd_sample(s);
    endfunction

    function void base_dd_sample(dd_sample_t s);
      chl_block block;
      int dm;
      int t;
      int expected_value;
      bit expected_flag;
      bit expected_fault;
      bit group_error;
      int seen_value;

      // Find the block, pacing the window when the model lags
      if (!blocks.exists(dd_block_number) || dd_block_number >= blocks_made)
        void'(pace_to_blocks(dd_block_number + 1));
      if (!blocks.exists(dd_block_number)) begin
        reject("dd block", $sformatf("block %0d unknown to the model", s.block_index));
        return;
      end
      block = blocks[dd_block_number];
      if (dd_position == 0) begin
        if (!pass(block.index == s.block_index))
          fail("dd block", $sformatf("expected index %0d seen %0d", block.index, s.block_index));
        settle_s1_writes(block.number);
        stage2(block);
        block.fault = descriptor_fault(block);
        if (block.switch_block && mirror != null) mirror.busy = 0;
      end
      dm = dd_position / BLOCK_SPECTRA;
      t = dd_position % BLOCK_SPECTRA;
      seen_value = int'(s.value);

      if (!pass(
              s.dm == dm && s.time_offset == t && s.block_index == block.index &&
            s.dm_first == (t == 0) && s.dm_last == (t == BLOCK_SPECTRA - 1) &&
            s.block_last == (dd_position == cfg.num_dms() * BLOCK_SPECTRA - 1)
          ))
        fail("dd order", $sformatf(
             "expected dm %0d t %0d block %0d seen dm %0d t %0d block %0d marks %b%b%b",
             dm,
             t,
             block.index,
             s.dm,
             s.time_offset,
             s.block_index,
             s.dm_first,
             s.dm_last,
             s.block_last
             ));

      // Sweep of the trial, from the tables of the block's bank
      if (!pass(int'(s.sweep) == block.tables.sweep(dm)))
        fail("dd sweep", $sformatf("block %0d dm %0d t %0d expected sweep %0d seen %0d", block.index, dm, t,
                                   block.tables.sweep(dm), s.sweep));

      // Bank and flush of the block
      if (!pass(s.bank == 1'(block.tables.bank) && s.flush == block.flush))
        fail("dd bank", $sformatf(
             "block %0d dm %0d t %0d expected bank %0d flush %0d seen bank %0d flush %0d",
             block.index,
             dm,
             t,
             block.tables.bank,
             block.flush,
             s.bank,
             s.flush
             ));

      // A failed read of the trial's coarse-group window flags it for the search as well
      if (dd_position % (FINE_PER_COARSE * BLOCK_SPECTRA) == 0)
        settle_group_reads(block, dd_position / (FINE_PER_COARSE * BLOCK_SPECTRA));
      group_error = block.group_error.exists(dm / FINE_PER_COARSE);
      if (group_error && !block.dd_flag[dd_position]) begin
        bump("DD_READ_FLAGGED");
        block.dd_flag[dd_position]  = 1;
        block.dd_value[dd_position] = 0;
      end
      expected_value = block.dd_value[dd_position];
      expected_flag  = block.dd_flag[dd_position];
      expected_fault = trial_fault(block, dm);
      if (expected_flag) expected_value = 0;
      if (!pass(seen_value == expected_value && s.flag == expected_flag))
        fail("dd sample", $sformatf(
             "block %0d expected %s seen %s",
             block.index,
             dd_text(
                 dm, t, expected_value, expected_flag
             ),
             dd_text(
                 s.dm, s.time_offset, seen_value, s.flag
             )
             ));
      if (!pass(s.fault == expected_fault))
        fail("dd fault", $sformatf(
             "block %0d dm %0d t %0d expected fault %0d seen %0d",
             block.index,
             dm,
             t,
             expected_fault,
             s.fault
             ));

      dd_position++;
      if (dd_position == cfg.num_dms() * BLOCK_SPECTRA) begin
        search(block);
        dd_position = 0;
        dd_block_number++;
        prune();
      end
    endfunction

    function void hit(hit_t h);
      tier_hit_t seen;
      if (h.tier != 0) begin
        if (tiers == null) begin
          reject("hit tier", $sformatf("tier %0d hit with no tier checker", h.tier));
          return;
        end
        seen.kind = h.kind;
        seen.tier = int'(h.tier);
        seen.dm = tiers.tiers[int'(h.tier)-1].first_dm + int'(h.dm);
        seen.sweep = int'(h.sweep);
        seen.time_offset = int'(h.time_offset);
        seen.width_code = int'(h.width_code);
        seen.snr = int'(h.snr);
        seen.block_index = h.block_index;
        seen.fault = h.fault;
        seen.flush = h.flush;
        tiers.hit(seen);
        return;
      end
      hw_hits.push_back(h);
      compare_hits();
    endfunction

    // Memory port

    // Tie each beat of a read request to the block and item that it feeds
    function void read_request(int id, longint unsigned addr, int beats, longint unsigned cycle);
      chl_read_burst burst;
      now = cycle;
      if (!pass(reads[id] == null))
        fail("read id", $sformatf("ID %0d requested at 0x%0h while open or quarantined", id, addr));
      burst = new(addr, beats, cycle, cfg.mem_timeout);
      for (int k = 0; k < beats; k++) place_read(burst, k, addr + longint'(k) * BEAT_BYTES);
      reads[id] = burst;
    endfunction

    function void place_read(chl_read_burst burst, int k, longint unsigned addr);
      bit tier_stage1;
      longint unsigned tm_size;
      longint unsigned s1_size;
      tm_size = longint'(cfg.tm_tiles) * cfg.num_channels * BEAT_BYTES;
      s1_size = longint'(cfg.num_coarse) * cfg.num_subbands() * cfg.s1_blocks * 512;
      if (tiers != null && tiers.ring_of(addr, tier_stage1) != 0) begin
        burst.tier[k] = tiers.ring_of(addr, tier_stage1);
        burst.tier_stage1[k] = tier_stage1;
        burst.item[k] = addr;
        if (!tier_stage1) tiers.tm_read(burst.tier[k], addr);
        return;
      end
      if (addr >= cfg.tm_base && addr < cfg.tm_base + tm_size) begin
        longint unsigned beat;
        longint unsigned number;
        longint unsigned item;
        int slot;
        int channel;
        beat = (addr - cfg.tm_base) / BEAT_BYTES;
        slot = int'(beat / cfg.num_channels);
        channel = int'(beat % cfg.num_channels);
        if (!pass(place_tm_read(slot, channel, number, item))) begin
          fail("tm read", $sformatf("slot %0d channel %0d outside the window of stage-1 block %0d",
                                    slot, channel, s1_read_number));
          return;
        end
        burst.ring[k] = RING_TM;
        burst.block_number[k] = number;
        burst.item[k] = item;
      end else if (addr >= cfg.s1_base && addr < cfg.s1_base + s1_size) begin
        longint unsigned stream_size;
        longint unsigned number;
        longint first;
        longint position;
        int stream;
        int slot;
        int coarse;
        int back;
        int beat;
        stream_size = longint'(cfg.s1_blocks) * 512;
        stream = int'((addr - cfg.s1_base) / stream_size);
        slot = int'(((addr - cfg.s1_base) % stream_size) / 512);
        coarse = stream / cfg.num_subbands();

        // Stage 2 reads a group's windows before its samples leave, and one block ahead at most
        number = dd_block_number;
        if (dd_position > 0 && dd_position / (FINE_PER_COARSE * BLOCK_SPECTRA) >= coarse) number++;
        void'(pace_to_blocks(number + 1));
        // A window can run one slot past its block and before the stream, where its data is unused
        back = int'((number % cfg.s1_blocks + cfg.s1_blocks - slot) % cfg.s1_blocks);
        if (!pass(blocks.exists(number) && (back <= S2_REACH_BLOCKS || back == cfg.s1_blocks - 1))) begin
          fail("s1 read", $sformatf("stream %0d slot %0d outside the reach of block %0d", stream,
                                    slot, number));
          return;
        end
        burst.ring[k] = RING_S1;
        burst.block_number[k] = number;
        burst.item[k] = coarse;
        beat = int'(((addr - cfg.s1_base) % 512) / BEAT_BYTES);
        s2_read_beats[s2_beat_key(number, stream, slot, beat)] = 1;

        // Note a beat that holds none of the 384 samples of its subband's window, such as the beat after a
        // window that starts on a beat boundary
        first = longint'(blocks[number].index) -
            blocks[number].tables.delta2(stream % cfg.num_subbands(), coarse * FINE_PER_COARSE + FINE_PER_COARSE - 1);
        if (back == cfg.s1_blocks - 1) position = longint'(blocks[number].index) + BLOCK_SPECTRA;
        else position = longint'(blocks[number].index) - longint'(back) * BLOCK_SPECTRA;
        position += 16 * beat;
        burst.outside[k] = position + 15 < first || position >= first + S2_WINDOW_SAMPLES;
      end else begin
        reject("read address", $sformatf("0x%0h outside the rings that the block reads", addr));
      end
    endfunction

    // Beats are counted by ID, and a late response to a timed-out burst is discarded
    function void read_beat(int id, logic [1:0] resp);
      chl_read_burst burst;
      burst = reads[id];
      if (burst == null) return;
      if (!burst.expired && resp != 2'b00) read_failed(burst, burst.returned);
      burst.returned++;
      if (burst.returned >= burst.beats) reads[id] = null;
    endfunction

    // An ID has one write burst at a time and stays quarantined after a timeout until its late response
    function void write_request(int id, longint unsigned cycle);
      now = cycle;
      if (!pass(!write_open[id]))
        fail("write id", $sformatf("ID %0d requested while open or quarantined", id));
      write_open[id] = 1;
      write_expired[id] = 0;
      write_start[id] = cycle;
    endfunction

    function void write_response(int id);
      write_open[id] = 0;
    endfunction

    // Time out bursts outstanding for more than MEM_TIMEOUT cycles, and note when a direction is all quarantined
    function void read_tick(longint unsigned cycle);
      bit all_reads;
      bit all_writes;
      now = cycle;
      foreach (reads[id]) begin
        chl_read_burst burst;
        burst = reads[id];
        if (burst == null || burst.expired || burst.timeout == 0) continue;
        if (cycle - burst.start <= longint'(burst.timeout)) continue;
        for (int k = burst.returned; k < burst.beats; k++) read_failed(burst, k);
        burst.expired = 1;
        bump("READ_TIMEOUT");
      end
      foreach (write_open[id]) begin
        if (!write_open[id] || write_expired[id] || cfg.mem_timeout == 0) continue;
        if (cycle - write_start[id] <= longint'(cfg.mem_timeout)) continue;
        write_expired[id] = 1;
        bump("WRITE_TIMEOUT");
      end

      all_reads = 1;
      foreach (reads[id]) if (reads[id] == null || !reads[id].expired) all_reads = 0;
      all_writes = 1;
      foreach (write_open[id]) if (!write_open[id] || !write_expired[id]) all_writes = 0;
      if (all_reads && !read_spans.active) $display("model: every read ID quarantined from cycle %0d", cycle);
      if (!all_reads && read_spans.active) $display("model: read ID released at cycle %0d", cycle);
      if (all_writes && !write_spans.active) $display("model: every write ID quarantined from cycle %0d", cycle);
      if (!all_writes && write_spans.active) $display("model: write ID released at cycle %0d", cycle);
      read_spans.update(all_reads, cycle);
      write_spans.update(all_writes, cycle);
    endfunction

    function void read_failed(chl_read_burst burst, int k);
      chl_block block;
      if (burst.tier[k] != 0) begin
        tiers.read_failed(burst.tier[k], burst.tier_stage1[k], burst.item[k]);
        return;
      end
      if (burst.ring[k] == RING_CAND || !blocks.exists(burst.block_number[k])) return;
      block = blocks[burst.block_number[k]];
      if (burst.ring[k] == RING_TM) begin
        tm_read_lost(block, burst.item[k]);
      end else if (burst.outside[k]) begin
        bump("S1_READ_FAILED_OUTSIDE");
        $display("model: stage-1 ring beat outside the window of block %0d, coarse group %0d failed, nothing flagged",
                 block.index, burst.item[k]);
      end else begin
        bump("S1_READ_FAILED");
        if (!block.group_error.exists(int'(burst.item[k])))
          $display("model: stage-1 ring read failed for block %0d, coarse group %0d", block.index,
                   burst.item[k]);
        block.group_error[int'(burst.item[k])] = 1;
      end
    endfunction

    // A failed beat reads as zero in the block's sums and poisons the block's slots of its subband
    function void tm_read_lost(chl_block block, longint unsigned item);
      bump("TM_READ_FAILED");
      block.tm_read_failed[item] = 1;
      block.tm_poisoned[int'(item % cfg.num_channels) / SUBBAND_CHANNELS] = 1;
      block.s1_memory_fault = 1;
      if (block.s1_done) block.s1_stale = 1;
      $display("model: time-major read failed for stage-1 block %0d, tile %0d channel %0d", block.index,
               item / cfg.num_channels, item % cfg.num_channels);
    endfunction

    // Stage-1 reads in order: subband by subband, each channel of the tiles of blocks N-2 to N from the oldest
    //
    // Tiles before the history start and empty tiles are not read. A tile whose write failed reads as zero, so
    // its beats may be skipped.
    function bit build_tm_order(longint unsigned number, bit settle, output longint unsigned order[$],
                                output bit optional[$], output int subband_end[]);
      chl_block block;
      order.delete();
      optional.delete();
      void'(pace_to_blocks(number + 1));
      if (!blocks.exists(number)) return 0;
      block = blocks[number];
      if (settle) settle_tm_writes(number);
      subband_end = new[cfg.num_subbands()];
      for (int s = 0; s < cfg.num_subbands(); s++) begin
        for (int b = S1_HISTORY_BLOCKS; b >= 0; b--) begin
          chl_block source;
          source = window_source(block, b);
          if (source == null) continue;
          foreach (source.tiles[k]) begin
            if (source.tiles[k] == null || source.tiles[k].empty) continue;
            for (int j = 0; j < SUBBAND_CHANNELS; j++) begin
              order.push_back(source.tiles[k].number * cfg.num_channels + s * SUBBAND_CHANNELS + j);
              optional.push_back(source.tiles[k].failed);
            end
          end
        end
        subband_end[s] = order.size();
      end
      return 1;
    endfunction

    function bit tm_item_at(longint unsigned item, int slot, int channel);
      return (item / cfg.num_channels) % cfg.tm_tiles == slot && item % cfg.num_channels == channel;
    endfunction

    function bit start_tm_block();
      if (tm_order_built) return 1;
      if (!build_tm_order(s1_read_number, 1, tm_order, tm_order_optional, tm_subband_end)) return 0;
      tm_order_built = 1;
      tm_read_next = 0;
      if (!s1_start_cycle.exists(s1_read_number)) s1_start_cycle[s1_read_number] = now;
      return 1;
    endfunction

    function void next_tm_block();
      s1_read_number++;
      tm_order_built = 0;
      tm_read_next = 0;
      tm_order.delete();
      tm_order_optional.delete();
    endfunction

    // Find a time-major read in the block being read or in the next one, which starts when none is left
    function bit place_tm_read(int slot, int channel, output longint unsigned number,
                               output longint unsigned item);
      longint unsigned order[$];
      bit optional[$];
      int ends[];
      if (!start_tm_block()) return 0;
      for (int j = tm_read_next; j < tm_order.size(); j++) begin
        if (tm_item_at(tm_order[j], slot, channel)) begin
          skip_tm_reads(j);
          tm_read_next = j + 1;
          tm_read_cycle = now;
          number = s1_read_number;
          item = tm_order[j];
          return 1;
        end
      end
      if (!build_tm_order(s1_read_number + 1, 0, order, optional, ends)) return 0;
      foreach (order[j]) begin
        if (tm_item_at(order[j], slot, channel)) begin
          skip_tm_reads(tm_order.size());
          next_tm_block();
          return place_tm_read(slot, channel, number, item);
        end
      end
      return 0;
    endfunction

    // Beats passed over in the read order failed at once when every read ID was quarantined meanwhile
    function void skip_tm_reads(int position);
      int skipped;
      skipped = 0;
      for (int j = tm_read_next; j < position; j++) begin
        if (tm_order_optional[j]) continue;
        if (read_spans.overlaps(tm_read_cycle, now)) begin
          bump("TM_READ_QUARANTINED");
          tm_read_lost(blocks[s1_read_number], tm_order[j]);
        end else begin
          skipped++;
        end
      end
      if (skipped > 0) begin
        bump("TM_READ_SKIPPED", skipped);
        $display("model: stage-1 block %0d passed over %0d time-major beats with no quarantine",
                 blocks[s1_read_number].index, skipped);
      end
    endfunction

    // Stage 1 writes a subband's sums once it has read the subband
    function void settle_tm_reads(longint unsigned number, int subband);
      while (s1_read_number < number) begin
        if (!start_tm_block()) return;
        skip_tm_reads(tm_order.size());
        next_tm_block();
      end
      if (s1_read_number != number || !start_tm_block()) return;
      if (tm_read_next < tm_subband_end[subband]) begin
        skip_tm_reads(tm_subband_end[subband]);
        tm_read_next = tm_subband_end[subband];
      end
    endfunction

    // Stage 1 starts a block once its tiles are acknowledged, so a tile still unwritten then failed at once
    function void settle_tm_writes(longint unsigned number);
      longint unsigned from;
      chl_tile left[$];
      from = 0;
      if (number >= S1_HISTORY_BLOCKS && s1_start_cycle.exists(number - S1_HISTORY_BLOCKS))
        from = s1_start_cycle[number-S1_HISTORY_BLOCKS];
      foreach (tm_pending[k]) begin
        chl_tile tile;
        tile = tm_pending[k];
        if (tile.number / TILES_PER_BLOCK > number || !write_spans.overlaps(from, now)) begin
          left.push_back(tile);
          continue;
        end
        $display("model: time-major write of tile %0d (index %0d) failed at once for %0d channels",
                 tile.number, tile.index, tile.unseen);
        bump("TM_WRITE_QUARANTINED", tile.unseen);
        foreach (tile.seen[c]) tile.seen[c] = 1;
        tile.unseen = 0;
        tile.failed = 1;
      end
      tm_pending = left;
    endfunction

    // Stage 2 starts a block once stage 1 has written it, so stage-1 beats still unwritten then failed at once
    function void settle_s1_writes(longint unsigned number);
      chl_block left[$];
      foreach (s1_pending[k]) begin
        chl_block block;
        longint unsigned from;
        int lost;
        block = s1_pending[k];
        from = 0;
        if (s1_start_cycle.exists(block.number)) from = s1_start_cycle[block.number];
        if (block.number > number || !write_spans.overlaps(from, now)) begin
          left.push_back(block);
          continue;
        end
        stage1(block);
        lost = 0;
        foreach (block.s1_seen[b]) begin
          if (block.s1_seen[b]) continue;
          block.s1_seen[b] = 1;
          block.s1_failed[b/16] = 1;
          lost++;
        end
        block.s1_unseen = 0;
        $display("model: %0d stage-1 beats of block %0d failed at once", lost, block.index);
        bump("S1_WRITE_QUARANTINED", lost);
      end
      s1_pending = left;
    endfunction

    function longint unsigned s2_beat_key(longint unsigned number, int stream, int slot, int beat);
      return ((number * cfg.num_coarse * cfg.num_subbands() + stream) * cfg.s1_blocks + slot) * 16 + beat;
    endfunction

    // Every beat of a group's windows is read before its samples leave, so a missing one failed at once
    function void settle_group_reads(chl_block block, int group);
      int missing;
      missing = 0;
      for (int s = 0; s < cfg.num_subbands(); s++) begin
        longint first;
        longint position;
        int stream;
        stream = group * cfg.num_subbands() + s;
        first = longint'(block.index) - block.tables.delta2(s, group * FINE_PER_COARSE + FINE_PER_COARSE - 1);
        position = first - (first % 16 + 16) % 16;
        while (position < first + S2_WINDOW_SAMPLES) begin
          longint offset;
          longint back;
          longint unsigned key;
          int slot;
          offset = (position % BLOCK_SPECTRA + BLOCK_SPECTRA) % BLOCK_SPECTRA;
          back = (longint'(block.index) - (position - offset)) / BLOCK_SPECTRA;
          slot = int'(((longint'(block.number) - back) % cfg.s1_blocks + cfg.s1_blocks) % cfg.s1_blocks);
          key = s2_beat_key(block.number, stream, slot, int'(offset / 16));
          if (s2_read_beats.exists(key)) s2_read_beats.delete(key);
          else missing++;
          position += 16;
        end
      end
      if (missing > 0 && read_spans.overlaps(s2_group_cycle, now)) begin
        bump("S1_READ_QUARANTINED", missing);
        $display("model: %0d stage-1 ring beats of block %0d, coarse group %0d failed at once", missing,
                 block.index, group);
        block.group_error[group] = 1;
      end else if (missing > 0) begin
        bump("S1_READ_SKIPPED", missing);
        $display("model: block %0d, coarse group %0d read without %0d window beats and no quarantine",
                 block.index, group, missing);
      end
      s2_group_cycle = now;
    endfunction

    // Records

    function string record_text(logic [255:0] data);
      cand_record_t r;
      r = data;
      return $sformatf(
          "seq %0d peak %0d dm %0d width %0d flags %02h snr %0d hits %0d dm %0d..%0d time %0d..%0d",
          r.sequence_number,
          r.peak_index,
          r.dm,
          r.width,
          r.flags,
          r.snr,
          r.hits,
          r.dm_low,
          r.dm_high,
          $signed(
              r.time_low
          ),
          $signed(
              r.time_high
          )
      );
    endfunction

    function void cand_write(longint unsigned offset, logic [255:0] data, bit error);
      cand_record_t seen;
      longint unsigned number;
      seen   = data;
      number = seen.sequence_number;
      if (!expected_record.exists(number) || cand_slot.exists(number)) begin
        reject("record", $sformatf("unexpected or repeated %s", record_text(data)));
        return;
      end
      if (!pass(data == expected_record[number]))
        fail("record", $sformatf(
             "expected %s seen %s", record_text(expected_record[number]), record_text(data)));
      cand_slot[number] = int'(offset / BEAT_BYTES);
      if (error) begin
        ring_write_failed[cand_slot[number]] = 1;
        ring_failed_record[cand_slot[number]] = data;
      end else begin
        ring_write_failed.delete(cand_slot[number]);
        ring_content[cand_slot[number]] = data;
      end
      settle_records(0);
    endfunction

    // Follow the write index in record order, because write responses may return out of order
    function void settle_records(bit at_end);
      longint unsigned last_written;
      bit any_written;
      any_written = cand_slot.last(last_written);
      while (next_written < next_sequence) begin
        if (cand_slot.exists(next_written)) begin
          if (!pass(cand_slot[next_written] == written_count % cfg.cand_records))
            fail("record slot", $sformatf(
                 "seq %0d expected slot %0d seen %0d",
                 next_written,
                 written_count % cfg.cand_records,
                 cand_slot[next_written]
                 ));
          written_count++;
        end else if (at_end && ((any_written && next_written < last_written) || flushed)) begin
          ring_full_drops++;
          if (!pass(written_count >= cfg.cand_records - 1))
            fail("ring full", $sformatf(
                 "record %0d dropped after only %0d writes", next_written, written_count));
        end else begin
          break;
        end
        next_written++;
      end
    endfunction

    // Ring slot contents before the engine writes them
    function void ring_initial(int slot, logic [255:0] data);
      ring_content[slot] = data;
    endfunction

    // The host reads its ring in order, and a slot whose write failed holds what it held before
    function void record(logic [255:0] rec);
      cand_record_t seen;
      int slot;
      bit late;
      seen = rec;
      slot = host_slot;
      host_slot = (host_slot + 1) % cfg.cand_records;
      host_reads++;
      settle_record_slot(slot);
      if (ring_write_failed.exists(slot)) begin
        // A timed-out write can still reach memory after the engine has given up on it
        late = counter("WRITE_TIMEOUT") > 0 && ring_failed_record.exists(slot) && rec == ring_failed_record[slot];
        if (!pass((ring_content.exists(slot) && rec == ring_content[slot]) || late))
          fail("host record", $sformatf("slot %0d after a failed write expected %s seen %s", slot,
                                        ring_content.exists(slot) ? record_text(ring_content[slot]) :
                                        "unknown contents", record_text(rec)));
        return;
      end
      if (!pass(
              expected_record.exists(
                  seen.sequence_number) && rec == expected_record[seen.sequence_number] &&
              (!ring_content.exists(slot) || rec == ring_content[slot])
          ))
        fail("host record", $sformatf("slot %0d read %s", slot, record_text(rec)));
      if (!pass(seen.sequence_number >= next_host))
        fail("host record order", $sformatf("seq %0d after %0d", seen.sequence_number, next_host));
      next_host = seen.sequence_number + 1;
    endfunction

    // A record that took the slot without an AXI write failed at once while every write ID was quarantined
    function void settle_record_slot(int slot);
      longint unsigned later;
      if (!write_spans.any() || next_written >= next_sequence || cand_slot.exists(next_written)) return;
      if (slot != written_count % cfg.cand_records) return;
      later = next_written;
      while (later < next_sequence && !cand_slot.exists(later)) later++;
      if (later < next_sequence && cand_slot[later] == slot) return;
      $display("model: record %0d failed at once in slot %0d", next_written, slot);
      bump("RECORD_WRITE_QUARANTINED");
      ring_write_failed[slot] = 1;
      ring_failed_record.delete(slot);
      written_count++;
      next_written++;
      settle_records(0);
    endfunction

    function void trigger(logic [63:0] beat0, logic [63:0] beat1);
      cand_record_t expected;
      logic [63:0] expected_beat1;
      longint unsigned match;

      // Records skipped here found the trigger FIFO full
      match = next_trigger;
      while (match < next_sequence && expected_record[match][207:192] != beat1[63:48]) match++;
      if (match == next_sequence) begin
        reject("trigger", $sformatf("unexpected peak %0d beat1 %h", beat0, beat1));
        return;
      end
      trigger_drops += match - next_trigger;
      next_trigger = match;
      expected = expected_record[next_trigger];
      expected_beat1 = {
        expected.sequence_number[15:0], expected.snr, expected.flags, expected.width, expected.dm
      };
      if (!pass(beat0 == expected.peak_index && beat1 == expected_beat1))
        fail("trigger", $sformatf(
             "seq %0d expected %h %h seen %h %h",
             next_trigger,
             expected.peak_index,
             expected_beat1,
             beat0,
             beat1
             ));
      next_trigger++;
    endfunction

    // End of test

    function void final_check();
      int tm_left;
      int s1_left;
      longint unsigned records_left;
      tm_left = 0;
      foreach (tm_pending[k]) tm_left += tm_pending[k].unseen;
      s1_left = 0;
      foreach (s1_pending[k]) begin
        s1_left += s1_pending[k].s1_done ? s1_pending[k].s1_unseen :
            cfg.num_coarse * cfg.num_subbands() * 16;
      end
      settle_records(1);
      records_left = next_sequence - next_written;

      // Everything of the stream must have left once it was disabled and drained
      if (flushed) begin
        if (!pass(tm_left == 0))
          fail("final tm", $sformatf("%0d time-major beats never written", tm_left));
        if (!pass(s1_left == 0))
          fail("final s1", $sformatf("%0d stage-1 beats never written", s1_left));
        if (!pass(dd_block_number == blocks_made && dd_position == 0))
          fail("final dd", $sformatf("%0d of %0d blocks dedispersed", dd_block_number, blocks_made
               ));
        if (!pass(model_hits.size() == 0))
          fail("final hits", $sformatf("%0d hits never seen", model_hits.size()));
        if (!pass(records_left == 0))
          fail("final records", $sformatf("%0d records never written", records_left));
      end else begin
        $display("model: stream not drained, %0d tm beats, %0d s1 beats, %0d records pending",
                 tm_left, s1_left, records_left);
      end
      if (!pass(hw_hits.size() == 0))
        fail("final hits", $sformatf("%0d hits not expected", hw_hits.size()));
      if (tiers != null && flushed) tiers.final_check();

      $display("model: %0d spectra released, %0d tiles, %0d blocks, %0d searched", released,
               tiles_made, blocks_made, dd_block_number);
      $display("model: %0d records expected, %0d written, %0d ring-full drops, %0d host reads",
               next_sequence, written_count, ring_full_drops, host_reads);
      $display("model: %0d triggers checked, %0d trigger drops", next_trigger - trigger_drops,
               trigger_drops);
      $display("model: %0d table swaps accepted, %0d switch blocks", swaps_accepted, switch_blocks);
      foreach (count[name]) $display("model: count %s = %0d", name, count[name]);
      foreach (messages[what]) $display("model: %0d %s mismatches", messages[what], what);
      foreach (bad_tiles[index])
      $display("model: tile at index %0d has %0d channels that differ", index, bad_tiles[index]);
      $display("model: %0d checks, %0d errors", checks, errors);
    endfunction
  endclass

  // Data dump for the floating-point model

  class chl_dump;
    int spectra_fd;
    int pulse_fd;
    int cand_fd;
    int lost_fd;
    string dir;
    int swaps_written;
    int swaps_fd;
    int storms_fd;
    longint unsigned indices[$];

    function new(string dir);
      this.dir = dir;
      spectra_fd = $fopen({dir, "/spectra.txt"}, "w");
      pulse_fd = $fopen({dir, "/pulses.txt"}, "w");
      cand_fd = $fopen({dir, "/candidates.txt"}, "w");
      lost_fd = $fopen({dir, "/lost.txt"}, "w");
      swaps_written = 0;
      swaps_fd = $fopen({dir, "/swaps.txt"}, "w");
      storms_fd = $fopen({dir, "/storms.txt"}, "w");
      if (spectra_fd == 0 || pulse_fd == 0 || cand_fd == 0)
        $display("dump: ERROR cannot write to %s", dir);
    endfunction

    // Write the settings and tables that the float model needs
    function void settings(chl_model_cfg cfg);
      int fd;
      fd = $fopen({dir, "/settings.txt"}, "w");
      if (fd == 0) return;
      $fwrite(fd, "num_channels %0d\nnum_coarse %0d\n", cfg.num_channels, cfg.num_coarse);
      $fwrite(fd, "alpha_shift %0d\nclip_sq %0d\nsat_level %0d\nseed_var %0d\n", cfg.alpha_shift,
              cfg.clip_sq, cfg.sat_level, cfg.seed_var);
      $fwrite(fd, "kurt_low %0d\nkurt_high %0d\nzero_dm_sq %0d\n", cfg.kurt_low, cfg.kurt_high,
              cfg.zero_dm_sq);
      $fwrite(fd, "bxs_min_count %0d\nbxs_clip %0d\nout_frac %0d\nmask_frac %0d\n",
              cfg.bxs_min_count, cfg.bxs_clip, cfg.out_frac, cfg.mask_frac);
      write_tables(fd, cfg);
      $fclose(fd);
    endfunction

    function void write_tables(int fd, chl_model_cfg cfg);
      foreach (cfg.chmask[c]) $fwrite(fd, "table 0 %0d %0h\n", c, cfg.chmask[c]);
      foreach (cfg.k1[c]) $fwrite(fd, "table 1 %0d %0h\n", c, cfg.k1[c]);
      foreach (cfg.k2[s]) $fwrite(fd, "table 2 %0d %0h\n", s, cfg.k2[s]);
      foreach (cfg.dmc[d]) $fwrite(fd, "table 3 %0d %0h\n", d, cfg.dmc[d]);
      foreach (cfg.dmf[d]) $fwrite(fd, "table 4 %0d %0h\n", d, cfg.dmf[d]);
      foreach (cfg.thresh[w]) $fwrite(fd, "table 5 %0d %0h\n", w, cfg.thresh[w]);
    endfunction

    // Append a switch block and the tables in force from it on
    function void switch_tables(longint unsigned index, chl_model_cfg tables, bit history, bit flush);
      if (swaps_fd == 0) begin
        $display("dump: ERROR cannot write %s/swaps.txt", dir);
        return;
      end
      $fwrite(swaps_fd, "switch %0d %0d %0d\n", index, history, flush);
      write_tables(swaps_fd, tables);
      swaps_written++;
    endfunction

    function void spectrum(longint unsigned index, byte unsigned samples[]);
      if (spectra_fd == 0) return;
      indices.push_back(index);
      $fwrite(spectra_fd, "%0d ", index);
      foreach (samples[c]) $fwrite(spectra_fd, "%02h", samples[c]);
      $fwrite(spectra_fd, "\n");
    endfunction

    function void pulse(longint unsigned index_lowest, int dm_trial, int width, real amplitude);
      if (pulse_fd == 0) return;
      $fwrite(pulse_fd, "%0d %0d %0d %0.6f\n", index_lowest, dm_trial, width, amplitude);
    endfunction

    // A run of channels that never reached the block, such as a lost packet
    function void lost(longint unsigned index, int first_channel, int count);
      if (lost_fd == 0) return;
      $fwrite(lost_fd, "%0d %0d %0d\n", index, first_channel, count);
    endfunction

    // Append a block that the reference model vetoes for a storm
    function void storm(longint unsigned index);
      if (storms_fd == 0) begin
        $display("dump: ERROR cannot write %s/storms.txt", dir);
        return;
      end
      $fwrite(storms_fd, "%0d\n", index);
    endfunction

    function void candidate(logic [255:0] rec);
      if (cand_fd == 0) return;
      $fwrite(cand_fd, "%064h\n", rec);
    endfunction

    function void close();
      if (spectra_fd != 0) $fclose(spectra_fd);
      if (pulse_fd != 0) $fclose(pulse_fd);
      if (cand_fd != 0) $fclose(cand_fd);
      if (lost_fd != 0) $fclose(lost_fd);
      if (swaps_fd != 0) $fclose(swaps_fd);
      if (storms_fd != 0) $fclose(storms_fd);
      swaps_fd = 0;
      storms_fd = 0;
      spectra_fd = 0;
      pulse_fd = 0;
      cand_fd = 0;
      lost_fd = 0;
    endfunction
  endclass

  // Downsampling tiers

  localparam int NUM_TIERS = 3;
  localparam int TIER_LEAD = 64;
  localparam int TIER_TILE_SAMPLES = 32;
  localparam int TIER_S1_REACH = 512;
  localparam int TIER_SUPER_BLOCK = 256;
  localparam int TIER_S1_SLOT = 256;
  localparam int TIER_BURST_BEATS = 8;
  localparam int TIER_SELECT_SHIFT = 4;
  localparam int TIER_FLAG_SHIFT = 5;
  localparam int TIER_COUNTER_BASE = 29;
  localparam int TIER_COUNTERS = 6;
  localparam int TIER_S1_MIN_BLOCKS = 36;

  // Tier factor D, rounding shift r and tier samples per block L
  function automatic int tier_factor(int tier);
    return 1 << tier;
  endfunction

  function automatic int tier_shift(int tier);
    return (tier == 3) ? 2 : 1;
  endfunction

  function automatic int tier_length(int tier);
    return BLOCK_SPECTRA >> tier;
  endfunction

  // Global number of the first trial of a tier
  function automatic int tier_first_dm(int num_coarse, int tier);
    return FINE_PER_COARSE * num_coarse + FINE_PER_COARSE / 2 * num_coarse * (tier - 1);
  endfunction

  // Reset value of TIERk_TM_TILES
  function automatic int tier_default_tiles(int tier);
    return 16 + (8 / tier_factor(tier)) * (64 / TILES_PER_BLOCK - 2);
  endfunction

  // Round and limit the sum of D base samples to one tier sample
  function automatic int tier_sample(longint sum, int tier);
    int shift;
    shift = tier_shift(tier);
    return sat127(asr(sum + (longint'(1) << (shift - 1)), shift));
  endfunction

  // Counter name of a tier counter n, and its index in COUNT
  function automatic string tier_counter_name(int tier, int n);
    string names[TIER_COUNTERS] = '{"HITS", "ABSORBED", "VETO", "CANDIDATES", "BLOCKS", "TABLE_CLAMP"};
    return $sformatf("TIER%0d_%s", tier, names[n]);
  endfunction

  function automatic int tier_counter_index(int tier, int n);
    return TIER_COUNTER_BASE + TIER_COUNTERS * (tier - 1) + n;
  endfunction

  // One tier's DMC, DMF and thresholds in one bank
  class chl_tier_tables;
    int tier;
    int num_coarse;
    int dmc[];
    int dmf[];
    int thresh[NUM_WIDTHS];

    function new(int tier, int num_coarse);
      this.tier = tier;
      this.num_coarse = num_coarse;
      dmc = new[num_coarse / 2];
      dmf = new[FINE_PER_COARSE / 2 * num_coarse];
      foreach (thresh[w]) thresh[w] = 0;
    endfunction

    function chl_tier_tables copy();
      chl_tier_tables twin;
      twin = new(tier, num_coarse);
      foreach (dmc[d]) twin.dmc[d] = dmc[d];
      foreach (dmf[d]) twin.dmf[d] = dmf[d];
      foreach (thresh[w]) twin.thresh[w] = thresh[w];
      return twin;
    endfunction

    function int num_trials();
      return dmf.size();
    endfunction

    function int num_groups();
      return dmc.size();
    endfunction

    // Refuse tables other than DMC, DMF and thresholds and entries out of range, as PSLVERR does
    function bit set_entry(int table_id, int entry, int value);
      case (table_id)
        TBL_DMC: if (entry < dmc.size()) begin
          dmc[entry] = value & 16'hFFFF;
          return 1;
        end
        TBL_DMF: if (entry < dmf.size()) begin
          dmf[entry] = value & 16'hFFFF;
          return 1;
        end
        TBL_THRESH: if (entry < NUM_WIDTHS) begin
          thresh[entry] = value & 16'hFFFF;
          return 1;
        end
        default: return 0;
      endcase
      return 0;
    endfunction

    // Delays in tier samples, on the base K1 and K2 of the same bank
    function int raw_delta1(chl_model_cfg base, int channel, int coarse);
      return int'((longint'(dmc[coarse]) * longint'(base.k1[channel]) + 32768) >> 16);
    endfunction

    function int delta1(chl_model_cfg base, int channel, int coarse);
      int value;
      value = raw_delta1(base, channel, coarse);
      return (value > DELAY1_MAX) ? DELAY1_MAX : value;
    endfunction

    function int raw_u(chl_model_cfg base, int subband, int trial);
      return int'((longint'(dmf[trial]) * longint'(base.k2[subband]) + 32768) >> 16);
    endfunction

    function int u(chl_model_cfg base, int subband, int trial);
      int value;
      value = raw_u(base, subband, trial);
      return (value > DELAY2_MAX) ? DELAY2_MAX : value;
    endfunction

    function int top(chl_model_cfg base, int subband, int coarse);
      return u(base, subband, FINE_PER_COARSE * coarse + FINE_PER_COARSE - 1);
    endfunction

    function int delta2(chl_model_cfg base, int subband, int trial);
      int high;
      int value;
      high  = top(base, subband, trial / FINE_PER_COARSE);
      value = u(base, subband, trial);
      if (value < high - SPREAD_MAX) value = high - SPREAD_MAX;
      if (value > high) value = high;
      return value;
    endfunction

    function int sweep(chl_model_cfg base, int trial);
      return delta1(base, base.num_channels - 1, trial / FINE_PER_COARSE) +
          delta2(base, base.num_subbands() - 1, trial);
    endfunction

    // Tell whether stage 1 or stage 2 clamps one of its terms, once per pass
    function bit stage1_clamps(chl_model_cfg base);
      for (int d = 0; d < num_groups(); d++)
        for (int c = 0; c < base.num_channels; c++)
          if (raw_delta1(base, c, d) > DELAY1_MAX) return 1;
      return 0;
    endfunction

    function bit stage2_clamps(chl_model_cfg base);
      for (int s = 0; s < base.num_subbands(); s++) begin
        for (int t = 0; t < num_trials(); t++) begin
          int high;
          int value;
          if (raw_u(base, s, t) > DELAY2_MAX) return 1;
          high  = top(base, s, t / FINE_PER_COARSE);
          value = u(base, s, t);
          if (value < high - SPREAD_MAX || value > high) return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // Read the tier tables of a table file: TBL_SEL with the tier in bits 5:4, entry and value
  function automatic int load_tier_tables(string path, chl_tier_tables tables[NUM_TIERS]);
    int fd;
    int select;
    int entry;
    int value;
    int lines;
    int errors;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("model: ERROR cannot open tier table file %s", path);
      return -1;
    end
    lines  = 0;
    errors = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%d %d %h", select, entry, value) == 3 && (select >> TIER_SELECT_SHIFT) >= 1 &&
          (select >> TIER_SELECT_SHIFT) <= NUM_TIERS &&
          tables[(select>>TIER_SELECT_SHIFT)-1].set_entry(select & 7, entry, value)) begin
        lines++;
      end else begin
        $display("model: ERROR tier table line not understood: %s", line);
        errors++;
      end
    end
    $fclose(fd);
    $display("model: %0d tier table entries loaded from %s", lines, path);
    return errors > 0 ? -1 : lines;
  endfunction

  // Tier tables of both banks as the host wrote them with TBL_SEL.TIER not 0
  //
  // The base mirror keeps the channel mask, K1 and K2 that the tiers share. The testbench passes
  // every accepted access and swap to both mirrors. This one notes K1 and K2 writes, and each tier's
  // own DMC and DMF writes, since the last swap.
  class chl_tier_mirror;
    chl_tier_tables bank[2][NUM_TIERS];
    int select_tier;
    int select_table;
    bit k1_written;
    bit k2_written;
    bit dmc_written[NUM_TIERS];
    bit dmf_written[NUM_TIERS];
    bit pending_history[NUM_TIERS];
    bit pending_flush[NUM_TIERS];

    function new(int num_coarse);
      for (int b = 0; b < 2; b++)
        for (int k = 0; k < NUM_TIERS; k++) bank[b][k] = new(k + 1, num_coarse);
      reset();
    endfunction

    function void reset();
      select_tier  = 0;
      select_table = 0;
      k1_written = 0;
      k2_written = 0;
      for (int k = 0; k < NUM_TIERS; k++) begin
        dmc_written[k] = 0;
        dmf_written[k] = 0;
        pending_history[k] = 0;
        pending_flush[k] = 0;
      end
    endfunction

    function void write_select(logic [31:0] value, logic [3:0] strobe);
      if (!strobe[0]) return;
      select_table = value[2:0];
      select_tier  = value[5:4];
    endfunction

    // Tell whether a TBL_DATA access with this selection completes without PSLVERR
    function bit accepts(int address);
      if (select_tier == 0) return 1;
      case (select_table)
        TBL_DMC: return address < bank[0][0].num_groups();
        TBL_DMF: return address < bank[0][0].num_trials();
        TBL_THRESH: return address < NUM_WIDTHS;
        default: return 0;
      endcase
    endfunction

    // Write an entry of the inactive bank, which the base mirror names
    function void write_data(int inactive, int address, logic [31:0] value);
      int k;
      if (select_tier == 0) begin
        if (select_table == TBL_K1) k1_written = 1;
        if (select_table == TBL_K2) k2_written = 1;
        return;
      end
      k = select_tier - 1;
      void'(bank[inactive][k].set_entry(select_table, address, value[15:0]));
      if (select_table == TBL_DMC) dmc_written[k] = 1;
      if (select_table == TBL_DMF) dmf_written[k] = 1;
    endfunction

    // Take the history start and flush of each tier at an accepted swap
    function void swap();
      for (int k = 0; k < NUM_TIERS; k++) begin
        pending_history[k] |= dmc_written[k] | k1_written;
        pending_flush[k] |= dmf_written[k] | k2_written;
        dmc_written[k] = 0;
        dmf_written[k] = 0;
      end
      k1_written = 0;
      k2_written = 0;
    endfunction
  endclass

  // One base block as a tier sees it, with the events that the tier's passes meet
  class chl_tier_block;
    longint unsigned number;
    longint unsigned index;
    bit stream_start;
    bit enabled;
    bit history_move;
    bit flush;
    bit base_storm;
    chl_model_cfg base;
    chl_tier_tables tables;
    byte unsigned readout[];  // channel * 256 + t, with tile and spectrum masks applied
    bit spectrum_mask[BLOCK_SPECTRA];
    bit tm_write_failed[TILES_PER_BLOCK];  // a tier write burst of the base tile's part failed
    bit tm_read_failed[longint unsigned];  // tier tile number * channels + channel
    bit s1_write_failed[int];  // stream
    bit group_read_failed[int];  // coarse group

    function new(longint unsigned number, longint unsigned index, chl_model_cfg base,
                 chl_tier_tables tables);
      this.number = number;
      this.index = index;
      this.base = base;
      this.tables = tables;
      readout = new[base.num_channels * BLOCK_SPECTRA];
      foreach (spectrum_mask[t]) spectrum_mask[t] = 0;
      foreach (tm_write_failed[t]) tm_write_failed[t] = 0;
      stream_start = 0;
      enabled = 1;
      history_move = 0;
      flush = 0;
      base_storm = 0;
    endfunction
  endclass

  // One beat that a tier writes: byte address, data and the bytes it sets
  typedef struct {
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
    longint number;
  } tier_beat_t;


  // What one tier pass gives: ring writes, sums, dedispersed samples, hits and records
  class chl_tier_pass;
    int tier;
    longint unsigned number;
    longint unsigned index;
    longint first;  // J, the first tier time of the block
    longint unsigned position;  // P, the stage-1 ring position at the start of the pass, counted from reset
    longint history;  // Hk
    bit stream_start;
    bit flush;
    bit fault;
    bit stage1_clamp;
    bit stage2_clamp;
    tier_beat_t tm_beats[$];
    tier_beat_t s1_beats[$];
    int s1_value[];  // stream * L + t
    int dd_value[];  // trial * (64 + L) + 64 + t
    bit dd_flag[];
    bit trial_fault[];
    bit group_poisoned[];
    tier_hit_t hits[$];
    logic [255:0] records[$];
    bit storm;
    bit vetoed;
    int hit_count;
    int absorbed;
    int span_hits;
    int empty_tiles;

    function new(int tier, longint unsigned number, longint unsigned index);
      this.tier = tier;
      this.number = number;
      this.index = index;
      first = longint'(index >> tier);
      fault = 0;
      storm = 0;
      vetoed = 0;
      hit_count = 0;
      absorbed = 0;
      span_hits = 0;
      empty_tiles = 0;
    endfunction

    function int length();
      return tier_length(tier);
    endfunction

    function int samples();
      return TIER_LEAD + tier_length(tier);
    endfunction
  endclass

  // Tier boxcar search
  //
  // The lead-in of every pass is the boxcar history. Statistics are accumulated over a super-block
  // of 256 tier samples and are in use for the whole super-block after it.
  class chl_tier_bxs_model;
    int tier;
    int num_trials;
    longint mu[];
    longint sigma[];
    bit valid[];
    bit clip_off_next[];
    longint n[];
    longint n_out[];
    longint sum1[];
    longint sum2[];

    // Span of the tier's last storm veto, in tier samples
    bit span_valid;
    longint span_end;

    function new(int tier, int num_trials);
      this.tier = tier;
      this.num_trials = num_trials;
      mu = new[num_trials];
      sigma = new[num_trials];
      valid = new[num_trials];
      clip_off_next = new[num_trials];
      n = new[num_trials];
      n_out = new[num_trials];
      sum1 = new[num_trials];
      sum2 = new[num_trials];
      stream_start();
    endfunction

    // Drop the statistics in use, the accumulation and the span, as the tier starts its stream
    function void stream_start();
      span_valid = 0;
      span_end = 0;
      for (int d = 0; d < num_trials; d++) begin
        mu[d] = 0;
        sigma[d] = 0;
        valid[d] = 0;
        clip_off_next[d] = 0;
        n[d] = 0;
        n_out[d] = 0;
        sum1[d] = 0;
        sum2[d] = 0;
      end
    endfunction

    function void span_set(longint last);
      span_valid = 1;
      span_end = last;
    endfunction

    // Search one trial of a pass, lead-in first, and form the next statistics after the super-block's last pass
    function void search_trial(int trial, int global_dm, chl_tier_pass pass, int thresh[NUM_WIDTHS],
                               int min_count, int bxs_clip, int out_frac, int sweep);
      int samples;
      int base;
      longint prefix[];
      int flagged_prefix[];
      longint div_w[NUM_WIDTHS];
      longint th_w[NUM_WIDTHS];
      bit clip_off;
      bit fault;
      samples = pass.samples();
      base = trial * samples;
      fault = pass.trial_fault[trial];
      prefix = new[samples + 1];
      flagged_prefix = new[samples + 1];
      prefix[0] = 0;
      flagged_prefix[0] = 0;
      for (int k = 0; k < samples; k++) begin
        prefix[k+1] = prefix[k] + pass.dd_value[base+k];
        flagged_prefix[k+1] = flagged_prefix[k] + pass.dd_flag[base+k];
      end
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        div_w[w] = (sigma[trial] * BOX_RT[w]) / 4096;
        th_w[w]  = (longint'(1) << w) * mu[trial] + (longint'(thresh[w]) * div_w[w]) / 256;
      end
      clip_off = !valid[trial] || clip_off_next[trial];

      for (int position = TIER_LEAD; position < samples; position++) begin
        int best;
        longint best_score;

        // Find the hit of this sample
        best = -1;
        best_score = 0;
        if (valid[trial]) begin
          for (int w = 0; w < NUM_WIDTHS; w++) begin
            int width;
            longint box;
            longint score;
            width = 1 << w;
            if (flagged_prefix[position+1] - flagged_prefix[position+1-width] != 0) continue;
            box = prefix[position+1] - prefix[position+1-width];
            if (256 * box <= th_w[w]) continue;
            score = (256 * box - width * mu[trial]) * BOX_IRT[w];
            if (best < 0 || score > best_score) begin
              best = w;
              best_score = score;
            end
          end
        end
        if (best >= 0) begin
          tier_hit_t hit;
          longint box;
          longint snr;
          box = prefix[position+1] - prefix[position+1-(1<<best)];
          snr = ((256 * box - (longint'(1) << best) * mu[trial]) * 256) / div_w[best];
          if (snr > 65535) snr = 65535;
          hit.kind = HIT_HIT;
          hit.tier = tier;
          hit.dm = global_dm;
          hit.sweep = sweep;
          hit.time_offset = position;
          hit.width_code = best;
          hit.snr = int'(snr);
          hit.block_index = pass.index;
          hit.fault = fault;
          hit.flush = pass.flush;
          pass.hits.push_back(hit);
        end

        // Accumulate the next statistics
        if (!pass.dd_flag[base+position]) begin
          longint x;
          longint distance;
          x = pass.dd_value[base+position];
          distance = 256 * x - mu[trial];
          if (distance < 0) distance = -distance;
          if (clip_off || 16 * distance <= longint'(bxs_clip) * sigma[trial]) begin
            n[trial]++;
            sum1[trial] += x;
            sum2[trial] += x * x;
          end else begin
            n_out[trial]++;
          end
        end
      end

      if ((pass.first + pass.length()) % TIER_SUPER_BLOCK == 0)
        finish_super_block(trial, min_count, out_frac, pass.first + pass.length() - TIER_SUPER_BLOCK, sweep);
    endfunction

    // Form the statistics of the next super-block, which starts at tier time start + 256
    function void finish_super_block(int trial, int min_count, int out_frac, longint start, int sweep);
      longint block_mu;
      longint block_sigma;
      bit block_valid;
      clip_off_next[trial] = 256 * n_out[trial] > longint'(out_frac) * (n[trial] + n_out[trial]);
      block_valid = 0;
      block_mu = 0;
      block_sigma = 0;
      if (n[trial] > 0 && n[trial] >= min_count) begin
        longint magnitude;
        longint variance;
        magnitude = sum1[trial] < 0 ? -sum1[trial] : sum1[trial];
        block_mu = (256 * magnitude + n[trial] / 2) / n[trial];
        if (sum1[trial] < 0) block_mu = -block_mu;
        variance = (16 * (n[trial] * sum2[trial] - sum1[trial] * sum1[trial])) / (n[trial] * n[trial]);
        block_sigma = longint'(isqrt(longint'(4096) * variance));
        block_valid = block_sigma > 0;
      end
      if (!block_valid) begin
        mu[trial] = 0;
        sigma[trial] = 0;
      end else begin
        if (valid[trial] && !(span_valid && start - sweep <= span_end)) begin
          longint margin;
          longint low_bound;
          longint high_bound;
          margin = sigma[trial] / 4;
          high_bound = (mu[trial] > 0 ? mu[trial] : 0) + margin;
          low_bound  = (mu[trial] < 0 ? mu[trial] : 0) - margin;
          if (block_mu < low_bound) block_mu = low_bound;
          if (block_mu > high_bound) block_mu = high_bound;
        end
        mu[trial] = block_mu;
        sigma[trial] = block_sigma;
      end
      valid[trial] = block_valid;
      n[trial] = 0;
      n_out[trial] = 0;
      sum1[trial] = 0;
      sum2[trial] = 0;
    endfunction
  endclass

  // Tier clustering, one pass at a time, with times in tier samples and trials by global number
  //
  // The carried clusters and the short list form the tier's context. It is saved at the end of a
  // pass, stamped for the next block that ingest starts, and dropped at the start of any other pass.
  class chl_tier_clu_model;
    int tier;
    int delta_dm, delta_t, storm_limit;
    int length;
    int run_span;
    chl_cluster open_slot[MAX_CLUSTERS];
    chl_cluster parked[MAX_CLUSTERS];
    chl_cluster short_list[$];
    chl_cluster queue[$];
    chl_cluster queued_now[$];
    longint first;
    longint unsigned block_index;
    int block_hits;
    int events;
    int absorbed;
    bit run_open;
    int run_dm;
    longint run_first;
    longint run_last;
    bit narrow_seen;
    longint narrow_last;
    bit overflow;
    bit storm;
    bit vetoed;

    // Saved context
    bit context_valid;
    longint unsigned context_stamp;

    // Veto span in tier samples, the absorbing passes left, and whether a span is set in the stream
    longint span_end;
    int span_passes;
    bit span_valid;
    bit absorbing;
    int span_hits;

    function new(int tier, int delta_dm, int delta_t, int storm_limit);
      this.tier = tier;
      this.delta_dm = delta_dm;
      this.delta_t = delta_t;
      this.storm_limit = storm_limit;
      length = tier_length(tier);
      run_span = RUN_SPAN / tier_factor(tier);
      context_valid = 0;
      context_stamp = 0;
      span_end = 0;
      span_passes = 0;
      span_valid = 0;
      absorbed = 0;
    endfunction

    // Invalidate the context, as reset, the rise of CTRL.ENABLE and the enable of the tier do
    function void drop_context();
      context_valid = 0;
      foreach (parked[k]) parked[k] = null;
      short_list.delete();
    endfunction

    // Set the span from a storm veto of the base pass or of a tier pass
    function void span_set(longint last);
      span_end = last;
      span_passes = SPAN_BLOCKS;
      span_valid = 1;
    endfunction

    // Restore or drop the context, then reopen or queue the carried clusters
    function void start_pass(longint unsigned number, longint unsigned index, bit stream_start, bit flush);
      if (!context_valid || context_stamp != number) begin
        foreach (parked[k]) parked[k] = null;
        short_list.delete();
      end
      context_valid = 0;
      block_index = index;
      first = longint'(index >> tier);
      block_hits = 0;
      events = 0;
      run_open = 0;
      overflow = 0;
      storm = 0;
      vetoed = 0;
      span_hits = 0;
      if (stream_start) begin
        span_passes = 0;
        span_valid  = 0;
      end
      absorbing = span_passes > 0;
      queue.delete();
      queued_now.delete();
      foreach (open_slot[k]) open_slot[k] = null;
      if (stream_start) short_list.delete();
      foreach (parked[k]) begin
        if (parked[k] != null) begin
          if (stream_start || flush) enqueue(parked[k], !stream_start);
          else open_slot[k] = parked[k];
          parked[k] = null;
        end
      end
    endfunction

    function void enqueue(chl_cluster cluster, bit listed = 1);
      if (listed) queued_now.push_back(cluster);
      if (queue.size() < CAND_QUEUE_DEPTH) queue.push_back(cluster);
      else overflow = 1;
    endfunction

    function void close(int slot);
      chl_cluster cluster;
      cluster = open_slot[slot];
      open_slot[slot] = null;
      if (cluster.peak_time >= first && cluster.time_high + delta_t >= first + length) begin
        cluster.carried = 1;
        parked[slot] = cluster;
        return;
      end
      enqueue(cluster);
    endfunction

    // Storm events as in the base, with the run span of the tier
    function bit storm_event(int dm, longint hit_time, int code, bit span = 0);
      storm_event = 0;
      if (!run_open || dm != run_dm) begin
        run_open = 1;
        run_dm = dm;
        run_first = hit_time;
        narrow_seen = 0;
      end else if (hit_time > run_last + delta_t) begin
        run_first = hit_time;
      end else if (!span && hit_time - run_first >= run_span) begin
        run_first = hit_time;
        storm_event = 1;
      end
      run_last = hit_time;
      if (span) return 0;
      if ((1 << code) <= NARROW_WIDTH) begin
        if (narrow_seen && hit_time > narrow_last + delta_t) storm_event = 1;
        narrow_seen = 1;
        narrow_last = hit_time;
      end
    endfunction

    function void hit(int dm, longint hit_time, int code, int snr, int sweep, bit fault);
      int free_slot;
      bit is_event;
      block_hits++;
      if (span_covers(absorbing, span_valid, span_end, hit_time, code, sweep)) begin
        span_hits++;
        void'(storm_event(dm, hit_time, code, 1));
        return;
      end
      is_event = storm_event(dm, hit_time, code);
      foreach (open_slot[k]) begin
        if (open_slot[k] != null && open_slot[k].covers(dm, hit_time, code, sweep, delta_dm, delta_t)) begin
          if (is_event && !open_slot[k].carried) events++;
          open_slot[k].add(dm, hit_time, code, snr, sweep, fault);
          return;
        end
      end
      foreach (short_list[k]) begin
        if (short_list[k].covers(dm, hit_time, code, sweep, delta_dm, delta_t)) begin
          absorbed++;
          return;
        end
      end
      events++;
      free_slot = -1;
      foreach (open_slot[k]) begin
        if (open_slot[k] == null && parked[k] == null) begin
          free_slot = k;
          break;
        end
      end
      if (free_slot < 0) overflow = 1;
      else open_slot[free_slot] = new(dm, hit_time, code, snr, sweep, fault);
    endfunction

    function void dm_end(int dm);
      foreach (open_slot[k]) begin
        if (open_slot[k] != null && dm > open_slot[k].dm_high + delta_dm) close(k);
      end
    endfunction

    // A tier time difference in base spectra, limited to the record's signed 16 bits
    function int base_offset(longint offset);
      longint spectra;
      spectra = offset * tier_factor(tier);
      if (spectra < -32768) return -32768;
      if (spectra > 32767) return 32767;
      return int'(spectra);
    endfunction

    // Close the pass, give its records in release order and save the context for the next block
    function void end_pass(bit fault, longint unsigned next_number, ref longint unsigned seq_number,
                           ref logic [255:0] records[$]);
      int flags;
      int tier_flags;
      foreach (open_slot[k]) if (open_slot[k] != null) close(k);
      storm = events > storm_limit;
      vetoed = storm || overflow;
      tier_flags = tier << TIER_FLAG_SHIFT;
      if (span_passes > 0) span_passes--;
      if (storm) span_set(first + length - 1);
      if (vetoed) begin
        flags = tier_flags | (1 << CAND_FLAG_VETO) | (int'(fault) << CAND_FLAG_FAULT) |
            (int'(storm) << CAND_FLAG_STORM) | (int'(overflow) << CAND_FLAG_OVERFLOW);
        records.push_back(make_record(
                          block_index,
                          0,
                          0,
                          flags,
                          0,
                          block_hits > 16'hFFFF ? 16'hFFFF : block_hits,
                          0,
                          0,
                          0,
                          0,
                          seq_number
                          ));
        seq_number++;
      end else begin
        foreach (queue[k]) begin
          chl_cluster c;
          c = queue[k];
          flags = tier_flags | (int'(c.carried) << CAND_FLAG_CARRIED) |
              (int'(fault || c.fault) << CAND_FLAG_FAULT);
          records.push_back(make_record(
                            longint'(tier_factor(tier)) * c.peak_time + tier_factor(tier) - 1,
                            c.peak_dm,
                            1 << c.peak_code,
                            flags,
                            c.peak_snr,
                            c.count,
                            c.dm_low,
                            c.dm_high,
                            base_offset(c.time_low - c.peak_time),
                            base_offset(c.time_high - c.peak_time),
                            seq_number
                            ));
          seq_number++;
        end
      end
      next_short_list(vetoed);
      context_valid = 1;
      context_stamp = next_number;
    endfunction

    function void next_short_list(bit vetoed);
      chl_cluster kept[$];
      foreach (short_list[k])
        if (!short_list[k].from_veto && short_list[k].reach(delta_t) >= first + length)
          kept.push_back(short_list[k]);
      short_list = queued_now;
      foreach (short_list[k]) short_list[k].from_veto = vetoed;
      foreach (kept[k]) short_list.push_back(kept[k]);
      if (vetoed) begin
        foreach (parked[k]) begin
          if (parked[k] != null) begin
            parked[k].from_veto = 1;
            short_list.push_back(parked[k]);
          end
          parked[k] = null;
        end
      end
      while (short_list.size() > SHORT_LIST_MAX) void'(short_list.pop_back());
      queued_now.delete();
    endfunction
  endclass

  // One tier: its rings, history start, stage-1 and stage-2 passes, search and clustering
  //
  // The caller hands over every base block in the order ingest started them, with the block's bank
  // and the events that the tier meets, and gets the pass of each block for which the tier is enabled.
  class chl_tier_model;
    int tier;
    int factor;
    int length;
    int num_channels;
    int num_subbands;
    int num_groups;
    int num_trials;
    int first_dm;

    // Tier ring registers
    longint unsigned tm_base;
    int tm_tiles;
    longint unsigned s1_base;
    int s1_blocks;

    // Search settings
    int bxs_min_count, bxs_clip, out_frac, mask_frac;

    // Tier time-major ring
    //
    // Tier tiles are kept by number, so the model does not depend on how far the corner turn runs
    // ahead. The poison of a slot is that of the tile in it, because claiming the block of the next
    // tile in the slot clears it.
    byte unsigned tile_data[longint][];  // tile number, channel * 32 + sample
    bit tile_poison[longint];
    bit tile_empty[longint];  // no part held data, so nothing was written
    longint unsigned tiles_made;
    longint tile_of_time[longint];

    // Tier stage-1 ring
    shortint s1_ring[];  // stream * ring length + position
    bit s1_poison[];  // stream * S1 blocks + slot
    longint unsigned position;

    // Stream state
    bit enabled_before;
    bit any_block;
    longint history;
    bit tier_masked[longint];

    chl_tier_bxs_model bxs;
    chl_tier_clu_model clu;
    longint unsigned count[string];
    int errors;

    function new(chl_model_cfg cfg, int tier);
      this.tier = tier;
      factor = tier_factor(tier);
      length = tier_length(tier);
      num_channels = cfg.num_channels;
      num_subbands = cfg.num_subbands();
      num_groups = cfg.num_coarse / 2;
      num_trials = FINE_PER_COARSE * num_groups;
      first_dm = tier_first_dm(cfg.num_coarse, tier);
      tm_base = 0;
      tm_tiles = tier_default_tiles(tier);
      s1_base = 0;
      s1_blocks = TIER_S1_MIN_BLOCKS;
      bxs_min_count = cfg.bxs_min_count;
      bxs_clip = cfg.bxs_clip;
      out_frac = cfg.out_frac;
      mask_frac = cfg.mask_frac;
      bxs = new(tier, num_trials);
      clu = new(tier, cfg.delta_dm, cfg.delta_t, cfg.storm_limit);
      tiles_made = 0;
      position = 0;
      enabled_before = 0;
      any_block = 0;
      history = 0;
      errors = 0;
      size_rings();
    endfunction

    // Allocate the rings once the ring registers are set, as they are only while the block is idle
    function void size_rings();
      s1_ring = new[num_groups * num_subbands * ring_length()];
      s1_poison = new[num_groups * num_subbands * s1_blocks];
      tile_of_time.delete();
    endfunction

    function int ring_length();
      return TIER_S1_SLOT * s1_blocks;
    endfunction

    function void bump(string name, longint unsigned amount = 1);
      if (!count.exists(name)) count[name] = 0;
      count[name] += amount;
    endfunction

    function longint unsigned counter(int n);
      string name;
      name = tier_counter_name(tier, n);
      return count.exists(name) ? count[name] : 0;
    endfunction

    function void model_error(string text);
      errors++;
      if (errors <= MESSAGE_LIMIT) $display("model: ERROR tier %0d %s", tier, text);
    endfunction

    // Drop the context, as the rise of CTRL.ENABLE does
    function void enable();
      clu.drop_context();
    endfunction

    // Tier sample j of a channel from the block's masked readout
    function int sample_of(chl_tier_block block, int channel, longint j);
      longint sum;
      longint start;
      sum = 0;
      start = longint'(j) * factor - longint'(block.index);
      for (int i = 0; i < factor; i++) begin
        int place;
        place = channel * BLOCK_SPECTRA + int'(start) + i;
        sum += int'($signed(block.readout[place]));
      end
      return tier_sample(sum, tier);
    endfunction

    // A base tile whose 32 spectra are all masked, which gives its part of the tier tile only zeros
    function bit base_tile_empty(chl_tier_block block, int base_tile);
      for (int s = 0; s < TILE_SPECTRA; s++) if (!block.spectrum_mask[base_tile*TILE_SPECTRA+s]) return 0;
      return 1;
    endfunction

    // Tier samples, tier spectrum masks and the partial beats of the block's tier tiles
    //
    // The part of an empty base tile is not written on its own. Its zeros go out with the next data
    // part, or with the last part when that is empty, so each write strobes the parts from the first
    // unwritten one up to its own. A tier tile with no data part writes nothing and is empty.
    function void write_tiles(chl_tier_block block, chl_tier_pass pass);
      int part_bytes;
      longint unsigned first_tile;
      part_bytes = TIER_TILE_SAMPLES / factor;
      first_tile = tiles_made;
      for (int t = 0; t < length; t++) begin
        bit masked;
        masked = 1;
        for (int i = 0; i < factor; i++) masked &= block.spectrum_mask[t*factor+i];
        tier_masked[pass.first+t] = masked;
      end
      for (int m = 0; m < TILES_PER_BLOCK / factor; m++) begin
        longint unsigned number;
        longint tile_key;
        int slot;
        int unwritten;
        number = first_tile + m;
        slot = int'(number % tm_tiles);
        tile_data[number] = new[num_channels * TIER_TILE_SAMPLES];
        tile_poison[number] = 0;
        tile_key = (pass.first + m * TIER_TILE_SAMPLES) / TIER_TILE_SAMPLES;
        tile_of_time[tile_key] = longint'(number);

        // Form the tier samples of the tile
        for (int c = 0; c < num_channels; c++) begin
          for (int s = 0; s < TIER_TILE_SAMPLES; s++) begin
            longint j;
            j = pass.first + m * TIER_TILE_SAMPLES + s;
            tile_data[number][c*TIER_TILE_SAMPLES+s] = byte'(sample_of(block, c, j));
          end
        end

        // Write each data part, and an empty last part after data, from the first unwritten part
        unwritten = 0;
        for (int part = 0; part < factor; part++) begin
          int base_tile;
          bit empty_part;
          base_tile = m * factor + part;
          empty_part = base_tile_empty(block, base_tile);
          if (empty_part && (part < factor - 1 || unwritten == 0)) begin
            if (block.tm_write_failed[base_tile])
              model_error($sformatf("failed write given for base tile %0d of block %0d, which writes nothing",
                                    base_tile, block.index));
            continue;
          end
          for (int c = 0; c < num_channels; c++) begin
            tier_beat_t beat;
            beat.addr = tm_base + 32 * (longint'(slot) * num_channels + c);
            beat.data = '0;
            beat.strobe = '0;
            beat.number = longint'(number);
            for (int s = unwritten * part_bytes; s < (part + 1) * part_bytes; s++) beat.strobe[s] = 1'b1;
            if (!empty_part)
              for (int s = part * part_bytes; s < (part + 1) * part_bytes; s++)
                beat.data[8*s+:8] = tile_data[number][c*TIER_TILE_SAMPLES+s];
            pass.tm_beats.push_back(beat);
          end
          if (block.tm_write_failed[base_tile]) tile_poison[number] = 1;
          unwritten = part + 1;
        end
        tile_empty[number] = unwritten == 0;
        if (unwritten == 0) begin
          pass.empty_tiles++;
          bump("EMPTY_TIER_TILES");
        end
      end
      tiles_made = first_tile + TILES_PER_BLOCK / factor;
    endfunction

    // Forget the tier tiles that no later stage-1 pass reads, and the tier spectra that no later window reaches
    function void prune_tiles(chl_tier_pass pass);
      longint old[$];
      foreach (tile_of_time[key]) begin
        if ((key + 1) * TIER_TILE_SAMPLES <= pass.first + length - TIER_S1_REACH) begin
          old.push_back(key);
          tile_data.delete(tile_of_time[key]);
          tile_poison.delete(tile_of_time[key]);
          tile_empty.delete(tile_of_time[key]);
        end
      end
      foreach (old[k]) tile_of_time.delete(old[k]);
    endfunction

    function void prune_masks(chl_tier_pass pass);
      longint old[$];
      foreach (tier_masked[j]) if (j < pass.first - DELAY2_MAX - TIER_LEAD) old.push_back(j);
      foreach (old[k]) tier_masked.delete(old[k]);
    endfunction

    // Ring place of a position, which lies before position 0 only for sums that no pass wrote
    function int ring_index(int stream, longint pos);
      longint place;
      place = pos % ring_length();
      if (place < 0) place += ring_length();
      return stream * ring_length() + int'(place);
    endfunction

    // Stage 1 of a pass: sums, the ring writes at P + t and the slot poison
    function void stage1(chl_tier_block block, chl_tier_pass pass);
      bit subband_failed[];
      int delays[];
      int streams;
      int span;
      int window[];
      streams = num_groups * num_subbands;
      subband_failed = new[num_subbands];
      delays = new[num_channels];
      pass.s1_value = new[streams * length];
      pass.stage1_clamp = block.tables.stage1_clamps(block.base);

      // Read the 512 + L tier samples before and in the block, zero before Hk
      //
      // An empty tier tile reads as 0 without a read or a fault. A poisoned tier tile reads as 0 in
      // every pass whose window reaches it, but faults only the pass of its own block. A failed read
      // of a channel faults the pass and poisons the pass's slots of its subband, whether or not a
      // delay reaches the tile.
      span = TIER_S1_REACH + length;
      window = new[num_channels * span];
      for (int k = 0; k < span; k += TIER_TILE_SAMPLES) begin
        longint key;
        longint number;
        int slot;
        key = (pass.first - TIER_S1_REACH + k) / TIER_TILE_SAMPLES;
        if (pass.first - TIER_S1_REACH + k < pass.history) continue;
        if (!tile_of_time.exists(key)) begin
          model_error($sformatf("tier time %0d read by the pass at %0d was never written", key * TIER_TILE_SAMPLES,
                                pass.index));
          continue;
        end
        number = tile_of_time[key];
        if (tile_empty[number]) begin
          for (int c = 0; c < num_channels; c++)
            if (block.tm_read_failed.exists(longint'(number) * num_channels + c))
              model_error($sformatf("failed read given for empty tier tile %0d", number));
          continue;
        end
        if (tile_poison[number]) begin
          if (key * TIER_TILE_SAMPLES >= pass.first) pass.fault = 1;
          continue;
        end
        for (int c = 0; c < num_channels; c++) begin
          if (block.tm_read_failed.exists(longint'(number) * num_channels + c)) begin
            pass.fault = 1;
            subband_failed[c/SUBBAND_CHANNELS] = 1;
            continue;
          end
          for (int u = 0; u < TIER_TILE_SAMPLES; u++)
            window[c*span+k+u] = int'($signed(tile_data[number][c*TIER_TILE_SAMPLES+u]));
        end
      end

      // Sum each subband at each coarse delay
      for (int d = 0; d < num_groups; d++) begin
        for (int c = 0; c < num_channels; c++) delays[c] = block.tables.delta1(block.base, c, d);
        for (int s = 0; s < num_subbands; s++) begin
          int stream;
          stream = d * num_subbands + s;
          for (int t = 0; t < length; t++) begin
            int sum;
            sum = 0;
            for (int k = 0; k < SUBBAND_CHANNELS; k++) begin
              int c;
              c = s * SUBBAND_CHANNELS + k;
              sum += window[c*span+TIER_S1_REACH+t-delays[c]];
            end
            pass.s1_value[stream*length+t] = int'(wrap_signed(sum, S1_SUM_W));
          end
        end
      end

      // Write every stream, and clear the poison of a slot that the pass starts
      for (int stream = 0; stream < streams; stream++) begin
        int slot;
        slot = int'((pass.position % ring_length()) / TIER_S1_SLOT);
        if (pass.position % TIER_S1_SLOT == 0) s1_poison[stream*s1_blocks+slot] = 0;
        for (int t = 0; t < length; t++) begin
          int place;
          place = ring_index(stream, pass.position + t);
          s1_ring[place] = shortint'(pass.s1_value[stream*length+t]);
        end
        for (int b = 0; b < length / 16; b++) begin
          tier_beat_t beat;
          longint beat_number;
          beat_number = ((pass.position + 16 * b) % ring_length()) / 16;
          beat.addr = s1_base + 512 * longint'(stream) * s1_blocks + 32 * beat_number;
          beat.strobe = '1;
          beat.number = stream;
          for (int j = 0; j < 16; j++) beat.data[16*j+:16] = 16'(pass.s1_value[stream*length+16*b+j]);
          pass.s1_beats.push_back(beat);
        end
        if (block.s1_write_failed.exists(stream) || subband_failed[stream%num_subbands]) begin
          s1_poison[stream*s1_blocks+slot] = 1;
          if (block.s1_write_failed.exists(stream)) pass.fault = 1;
        end
      end
    endfunction

    // Stage 2 of a pass, lead-in first, from the stage-1 ring
    function void stage2(chl_tier_block block, chl_tier_pass pass);
      int samples;
      int delays[];
      int mask_prefix[];
      longint mask_origin;
      samples = pass.samples();
      pass.dd_value = new[num_trials * samples];
      pass.dd_flag = new[num_trials * samples];
      pass.trial_fault = new[num_trials];
      pass.group_poisoned = new[num_groups];
      pass.stage2_clamp = block.tables.stage2_clamps(block.base);
      delays = new[num_subbands];

      // Masked tier spectra from the history start on, as a running count
      mask_origin = pass.first - TIER_LEAD - DELAY2_MAX;
      mask_prefix = new[TIER_LEAD + DELAY2_MAX + length + 1];
      mask_prefix[0] = 0;
      for (int k = 0; k < mask_prefix.size() - 1; k++) begin
        longint j;
        bit masked;
        j = mask_origin + k;
        masked = j >= pass.history && tier_masked.exists(j) && tier_masked[j];
        mask_prefix[k+1] = mask_prefix[k] + masked;
      end

      // Poisoned slots in each group's windows, up to the newest sum written
      for (int d = 0; d < num_groups; d++) begin
        for (int s = 0; s < num_subbands; s++) begin
          int high;
          longint low_time;
          longint high_time;
          int stream;
          high = block.tables.top(block.base, s, d);
          stream = d * num_subbands + s;
          low_time = pass.first - TIER_LEAD - high;
          high_time = pass.first + length + 127 - high;
          if (high_time > pass.first + length - 1) high_time = pass.first + length - 1;
          for (longint x = low_time; x <= high_time; x++) begin
            longint pos;
            int slot;
            pos = longint'(pass.position) + x - pass.first;
            if (pos < 0) continue;
            slot = int'((pos % ring_length()) / TIER_S1_SLOT);
            if (s1_poison[stream*s1_blocks+slot]) pass.group_poisoned[d] = 1;
          end
        end
      end

      for (int trial = 0; trial < num_trials; trial++) begin
        int d;
        int reach;
        d = trial / FINE_PER_COARSE;
        reach = 0;
        for (int s = 0; s < num_subbands; s++) begin
          delays[s] = block.tables.delta2(block.base, s, trial);
          if (delays[s] > reach) reach = delays[s];
        end
        pass.trial_fault[trial] = pass.fault || pass.group_poisoned[d] || block.group_read_failed.exists(d);
        for (int t = -TIER_LEAD; t < length; t++) begin
          longint now;
          bit flag;
          int masked;
          int mask_end;
          longint sum;
          now = pass.first + t;
          flag = (now - reach - DELAY1_MAX < pass.history) || pass.group_poisoned[d] ||
              block.group_read_failed.exists(d);
          mask_end = int'(now - mask_origin) + 1;
          masked = mask_prefix[mask_end] - mask_prefix[mask_end-reach-1];
          if (256 * masked > mask_frac * (reach + 1)) flag = 1;
          sum = 0;
          if (!flag) begin
            for (int s = 0; s < num_subbands; s++) begin
              longint pos;
              int place;
              pos = longint'(pass.position) + (now - delays[s]) - pass.first;
              place = ring_index(d * num_subbands + s, pos);
              sum += s1_ring[place];
            end
          end
          pass.dd_value[trial*samples+TIER_LEAD+t] = int'(wrap_signed(sum, S2_SUM_W));
          pass.dd_flag[trial*samples+TIER_LEAD+t]  = flag;
        end
      end
    endfunction

    // Search and cluster a pass, and give its records
    function void search(chl_tier_block block, chl_tier_pass pass, bit stream_start,
                         ref longint unsigned seq_number);
      bit record_fault;
      int absorbed_before;
      if (stream_start) bxs.stream_start();
      if (block.base_storm) bxs.span_set(pass.first + length - 1);
      clu.start_pass(block.number, block.index, stream_start, block.flush);
      if (block.base_storm) clu.span_set(pass.first + length - 1);
      clu.absorbing = clu.span_passes > 0;
      absorbed_before = clu.absorbed;
      record_fault = 0;
      for (int trial = 0; trial < num_trials; trial++) begin
        int sweep;
        int first_hit;
        tier_hit_t marker;
        sweep = block.tables.sweep(block.base, trial);
        first_hit = pass.hits.size();
        bxs.search_trial(trial, first_dm + trial, pass, block.tables.thresh, bxs_min_count, bxs_clip, out_frac,
                         sweep);
        for (int k = first_hit; k < pass.hits.size(); k++) begin
          tier_hit_t h;
          h = pass.hits[k];
          bump(tier_counter_name(tier, 0));
          clu.hit(h.dm, pass.first - TIER_LEAD + h.time_offset, h.width_code, h.snr, h.sweep, h.fault);
        end
        marker.kind = HIT_DM_END;
        marker.tier = tier;
        marker.dm = first_dm + trial;
        marker.sweep = sweep;
        marker.time_offset = 0;
        marker.width_code = 0;
        marker.snr = 0;
        marker.block_index = block.index;
        marker.fault = pass.trial_fault[trial];
        marker.flush = block.flush;
        pass.hits.push_back(marker);
        clu.dm_end(first_dm + trial);
        record_fault |= pass.trial_fault[trial];
      end
      begin
        tier_hit_t marker;
        marker.kind = HIT_BLOCK_END;
        marker.tier = tier;
        marker.dm = first_dm + num_trials - 1;
        marker.sweep = 0;
        marker.time_offset = 0;
        marker.width_code = 0;
        marker.snr = 0;
        marker.block_index = block.index;
        marker.fault = pass.trial_fault[num_trials-1];
        marker.flush = block.flush;
        pass.hits.push_back(marker);
      end
      clu.end_pass(record_fault, block.number + 1, seq_number, pass.records);
      pass.storm = clu.storm;
      pass.vetoed = clu.vetoed;
      pass.hit_count = clu.block_hits;
      pass.absorbed = clu.absorbed - absorbed_before;
      pass.span_hits = clu.span_hits;
      bump(tier_counter_name(tier, 1), pass.absorbed);
      bump(tier_counter_name(tier, 2), pass.vetoed);
      bump(tier_counter_name(tier, 3), pass.records.size());
      bump(tier_counter_name(tier, 4));
      bump("SPAN", pass.span_hits);
      if (clu.storm) bxs.span_set(pass.first + length - 1);
    endfunction

    // Start the pass of a base block when the tier is enabled for it, or give null: history start and tier tiles
    //
    // The tier starts its stream at a base stream start and at its first enabled block after one
    // that was not. A switch block that wrote K1 or the tier's DMC moves the history start only.
    function chl_tier_pass open_pass(chl_tier_block block);
      chl_tier_pass pass;
      bit newly_enabled;
      newly_enabled = block.enabled && (!enabled_before || !any_block);
      enabled_before = block.enabled;
      any_block = 1;
      if (!block.enabled) return null;
      pass = new(tier, block.number, block.index);
      pass.stream_start = block.stream_start || newly_enabled;
      if (newly_enabled) clu.drop_context();
      if (pass.stream_start || block.history_move) history = pass.first;
      pass.history = history;
      pass.flush = block.flush;
      write_tiles(block, pass);
      return pass;
    endfunction

    // Stage 1 of a pass, once its tier tiles are acknowledged, at the next stage-1 ring position
    function void run_stage1(chl_tier_block block, chl_tier_pass pass);
      pass.position = position;
      position += length;
      stage1(block, pass);
      prune_tiles(pass);
      if (pass.stage1_clamp) bump(tier_counter_name(tier, 5));
    endfunction

    // Stage 2, the search and clustering of a pass
    function void run_stage2(chl_tier_block block, chl_tier_pass pass, ref longint unsigned seq_number,
                             input bit search_pass = 1);
      stage2(block, pass);
      prune_masks(pass);
      if (pass.stage2_clamp) bump(tier_counter_name(tier, 5));
      if (search_pass) search(block, pass, pass.stream_start, seq_number);
    endfunction

    // Take one base block and run its whole pass, or give null when the tier is disabled for it
    function chl_tier_pass take_block(chl_tier_block block, ref longint unsigned seq_number, input bit search_pass = 1);
      chl_tier_pass pass;
      pass = open_pass(block);
      if (pass == null) return null;
      run_stage1(block, pass);
      run_stage2(block, pass, seq_number, search_pass);
      return pass;
    endfunction
  endclass

  // Tier part of a top-level run
  //
  // The testbench creates it on the reference model and the tier mirror and passes every tier
  // observation to it. The reference model tells it when ingest starts a block and when the corner
  // turn completes one. Tier records take their sequence numbers after the base pass's, so they are
  // entered into the reference model's expected records, which checks the ring and trigger records.
  class chl_tier_checker;
    chl_ref_model ref_model;
    chl_tier_mirror mirror;
    chl_tier_model tiers[NUM_TIERS];
    chl_tier_tables tables_now[NUM_TIERS];
    int enable_now;
    int active;

    // Enables, history moves and flushes of each block, taken when ingest starts it
    int block_enables[longint unsigned];
    int block_history[longint unsigned];
    int block_flush[longint unsigned];
    chl_tier_tables block_tables[longint unsigned][NUM_TIERS];

    // Passes waiting for stage 1, for stage 2 and for their samples and hits, per tier
    chl_tier_block stage1_blocks[NUM_TIERS][$];
    chl_tier_pass stage1_passes[NUM_TIERS][$];
    bit reading_empty[NUM_TIERS][int];  // slots read by the pass whose stage 1 the model started last
    chl_tier_block stage2_blocks[NUM_TIERS][$];
    chl_tier_pass stage2_passes[NUM_TIERS][$];
    chl_tier_pass dd_passes[NUM_TIERS][$];
    int dd_next[NUM_TIERS];
    int hit_next[NUM_TIERS];
    chl_tier_pass hit_passes[NUM_TIERS][$];
    tier_beat_t tm_expected[NUM_TIERS][longint unsigned][$];
    tier_beat_t tm_early[NUM_TIERS][$];  // seen before the model completed the beat's block
    bit tm_early_error[NUM_TIERS][$];
    logic [AXI_DATA_W-1:0] s1_expected[NUM_TIERS][longint unsigned];

    function new(chl_ref_model ref_model, chl_tier_mirror mirror);
      this.ref_model = ref_model;
      this.mirror = mirror;
      for (int k = 0; k < NUM_TIERS; k++) begin
        tiers[k] = new(ref_model.cfg, k + 1);
        tables_now[k] = mirror.bank[ref_model.mirror == null ? 0 : ref_model.mirror.active][k].copy();
        dd_next[k] = 0;
        hit_next[k] = 0;
      end
      enable_now = 0;
      active = 0;
    endfunction

    // Ring registers of a tier, written while the block is idle
    function void rings(int tier, longint unsigned tm_base, int tm_tiles, longint unsigned s1_base, int s1_blocks);
      tiers[tier-1].tm_base = tm_base;
      tiers[tier-1].tm_tiles = tm_tiles;
      tiers[tier-1].s1_base = s1_base;
      tiers[tier-1].s1_blocks = s1_blocks;
      tiers[tier-1].size_rings();
    endfunction

    // Tier whose time-major or stage-1 ring holds an address, else 0
    function int ring_of(longint unsigned addr, output bit stage1);
      stage1 = 0;
      for (int k = 0; k < NUM_TIERS; k++) begin
        chl_tier_model model;
        model = tiers[k];
        if (addr >= model.tm_base && addr < model.tm_base + 32 * longint'(model.tm_tiles) * model.num_channels)
          return k + 1;
        if (addr >= model.s1_base &&
            addr < model.s1_base + 512 * longint'(model.s1_blocks) * model.num_groups * model.num_subbands) begin
          stage1 = 1;
          return k + 1;
        end
      end
      return 0;
    endfunction

    // A failed tier read beat
    //
    // A stage-1 ring beat fails its coarse group in the oldest pass whose stage 2 has not started. A
    // time-major beat zeroes its channel of the tier tile in the oldest pass whose stage 1 has not
    // started. The samples of a pass are formed at its first sample, so a window read that fails
    // after that is reported as not modelled.
    function void read_failed(int tier, bit stage1, longint unsigned addr);
      chl_tier_model model;
      int k;
      k = tier - 1;
      model = tiers[k];
      if (stage1) begin
        int stream;
        int group;
        stream = int'((addr - model.s1_base) / (512 * longint'(model.s1_blocks)));
        group = stream / model.num_subbands;
        while (stage2_blocks[k].size() == 0 && stage1_passes[k].size() > 0) start_stage1(k);
        if (stage2_blocks[k].size() == 0) begin
          ref_model.reject($sformatf("tier %0d stage-1 read", tier),
                           $sformatf("failed at 0x%0h with no pass waiting for stage 2 (not modelled)", addr));
          return;
        end
        $display("model: tier %0d stage-1 ring read failed for block %0d, coarse group %0d", tier,
                 stage2_blocks[k][0].index, group);
        stage2_blocks[k][0].group_read_failed[group] = 1;
      end else begin
        longint unsigned beat;
        longint number;
        int slot;
        int channel;
        beat = (addr - model.tm_base) / 32;
        slot = int'(beat / model.num_channels);
        channel = int'(beat % model.num_channels);
        if (stage1_blocks[k].size() == 0) begin
          ref_model.reject($sformatf("tier %0d time-major read", tier),
                           $sformatf("failed at 0x%0h with no pass waiting for stage 1 (not modelled)", addr));
          return;
        end

        number = tile_in_window(k, stage1_blocks[k][0], slot);
        if (number < 0) begin
          ref_model.reject($sformatf("tier %0d time-major read", tier),
                           $sformatf("slot %0d outside the window of the pass at %0d", slot, stage1_blocks[k][0].index));
          return;
        end
        if (model.tile_empty[number]) begin
          ref_model.reject($sformatf("tier %0d time-major read", tier),
                           $sformatf("failed at 0x%0h, channel %0d of empty tier tile %0d", addr, channel, number));
          return;
        end
        $display("model: tier %0d time-major read failed for block %0d, tier tile %0d channel %0d", tier,
                 stage1_blocks[k][0].index, number, channel);
        stage1_blocks[k][0].tm_read_failed[longint'(number) * model.num_channels + channel] = 1;
      end
    endfunction

    // Newest tier tile in a slot within the stage-1 read window of a block, or -1
    function longint tile_in_window(int k, chl_tier_block block, int slot);
      chl_tier_model model;
      longint first;
      model = tiers[k];
      first = longint'(block.index >> (k + 1)) - TIER_S1_REACH;
      for (longint key = (first + TIER_S1_REACH + tier_length(k + 1) - 1) / TIER_TILE_SAMPLES;
           key >= 0 && key * TIER_TILE_SAMPLES + TIER_TILE_SAMPLES > first; key--) begin
        if (model.tile_of_time.exists(key) && model.tile_of_time[key] % model.tm_tiles == slot)
          return model.tile_of_time[key];
      end
      return -1;
    endfunction

    // Note the slots of a block's stage-1 read window that hold empty tier tiles, before stage 1 drops the oldest
    function void note_window(int k, chl_tier_block block);
      chl_tier_model model;
      longint first;
      longint last;
      model = tiers[k];
      first = longint'(block.index >> (k + 1)) - TIER_S1_REACH;
      last = first + TIER_S1_REACH + tier_length(k + 1) - 1;
      reading_empty[k].delete();
      for (longint key = first / TIER_TILE_SAMPLES; key <= last / TIER_TILE_SAMPLES; key++) begin
        longint number;
        if (!model.tile_of_time.exists(key)) continue;
        number = model.tile_of_time[key];
        reading_empty[k][int'(number % model.tm_tiles)] = model.tile_empty[number];
      end
    endfunction

    // A tier time-major read request, which must not be of an empty tier tile
    //
    // The model cannot tell whether a read belongs to the pass whose stage 1 it started last or to
    // the oldest pass still waiting. A read is reported only when its slot holds an empty tier tile
    // in the window of one of them and a tile with data in neither.
    function void tm_read(int tier, longint unsigned addr);
      chl_tier_model model;
      longint unsigned beat;
      longint number;
      bit empty;
      bit data;
      int k;
      int slot;
      int channel;
      k = tier - 1;
      model = tiers[k];
      beat = (addr - model.tm_base) / 32;
      slot = int'(beat / model.num_channels);
      channel = int'(beat % model.num_channels);
      empty = 0;
      data = 0;
      if (reading_empty[k].exists(slot)) begin
        if (reading_empty[k][slot]) empty = 1;
        else data = 1;
      end
      if (stage1_blocks[k].size() > 0) begin
        number = tile_in_window(k, stage1_blocks[k][0], slot);
        if (number >= 0 && model.tile_empty[number]) empty = 1;
        if (number >= 0 && !model.tile_empty[number]) data = 1;
      end
      if (!ref_model.pass(data || !empty))
        ref_model.fail($sformatf("tier %0d time-major read", tier),
                       $sformatf("at 0x%0h, channel %0d of the empty tier tile in slot %0d", addr, channel, slot));
    endfunction

    // TIER_CTRL write and the rise of CTRL.ENABLE
    function void tier_ctrl(logic [31:0] value, logic [3:0] strobe);
      if (strobe[0]) enable_now = value[2:0];
    endfunction

    function void enable();
      foreach (tiers[k]) tiers[k].enable();
    endfunction

    // Ingest starts a block: take the enables, and the tier tables and their effects at a switch block
    function void block_start(longint unsigned index, bit switch_block, int bank);
      int history;
      int flush;
      history = 0;
      flush = 0;
      if (switch_block) begin
        for (int k = 0; k < NUM_TIERS; k++) begin
          tables_now[k] = mirror.bank[bank][k].copy();
          history |= int'(mirror.pending_history[k]) << k;
          flush |= int'(mirror.pending_flush[k]) << k;
          mirror.pending_history[k] = 0;
          mirror.pending_flush[k] = 0;
        end
      end
      active = enable_now;
      block_enables[index] = enable_now;
      block_history[index] = history;
      block_flush[index] = flush;
      for (int k = 0; k < NUM_TIERS; k++) block_tables[index][k] = tables_now[k];
    endfunction

    // The corner turn completes a block: form its tier samples and the beats of its tier tiles
    function void block_done(chl_block block);
      if (!block_enables.exists(block.index)) begin
        ref_model.reject("tier block", $sformatf("block at %0d completed without a start", block.index));
        return;
      end
      for (int k = 0; k < NUM_TIERS; k++) begin
        chl_tier_block input_block;
        chl_tier_pass pass;
        input_block = new(block.number, block.index, block.tables, block_tables[block.index][k]);
        input_block.stream_start = block.restart;
        input_block.enabled = block_enables[block.index][k];
        input_block.history_move = block_history[block.index][k];
        input_block.flush = block_flush[block.index][k];
        input_block.spectrum_mask = block.spectrum_mask;
        foreach (block.tiles[t]) begin
          for (int c = 0; c < ref_model.cfg.num_channels; c++)
            for (int s = 0; s < TILE_SPECTRA; s++)
              input_block.readout[c*BLOCK_SPECTRA+t*TILE_SPECTRA+s] = block.tiles[t].data[c*TILE_SPECTRA+s];
        end
        pass = tiers[k].open_pass(input_block);
        if (pass == null) continue;
        ref_model.bump("EMPTY_TIER_TILES", pass.empty_tiles);
        foreach (pass.tm_beats[b]) tm_expected[k][{pass.tm_beats[b].addr[31:0], pass.tm_beats[b].strobe}].push_back(
              pass.tm_beats[b]);
        stage1_blocks[k].push_back(input_block);
        stage1_passes[k].push_back(pass);
        replay_early(k);
      end
      block_enables.delete(block.index);
      block_history.delete(block.index);
      block_flush.delete(block.index);
      block_tables.delete(block.index);
    endfunction

    // A tier time-major write burst at its address handshake: 8 beats of 8 channels, 256 bytes aligned,
    // inside the tier's ring
    function void tm_burst(int tier, longint unsigned addr, int beats);
      chl_tier_model model;
      model = tiers[tier-1];
      if (!ref_model.pass(beats == TIER_BURST_BEATS && addr % (TIER_BURST_BEATS * 32) == 0 && addr >= model.tm_base &&
                          addr + TIER_BURST_BEATS * 32 <= model.tm_base + 32 * longint'(model.tm_tiles) * model.num_channels))
        ref_model.fail($sformatf("tier %0d ring burst", tier), $sformatf("%0d beats at 0x%0h", beats, addr));
    endfunction

    // A tier time-major beat at its write response: the strobed bytes, and the poison of a failed write
    //
    // The corner turn writes the part of a base tile as soon as it reads the tile out, which is before
    // the model has the block's last tile. A beat that no completed block expects waits for the next
    // block that the model completes.
    function void tm_write(int tier, longint unsigned addr, logic [AXI_DATA_W-1:0] data,
                           logic [AXI_STRB_W-1:0] strobe, bit error);
      tier_beat_t early;
      int k;
      k = tier - 1;
      if (!tm_expected[k].exists({addr[31:0], strobe})) begin
        early.addr = addr;
        early.data = data;
        early.strobe = strobe;
        early.number = 0;
        tm_early[k].push_back(early);
        tm_early_error[k].push_back(error);
        return;
      end
      tm_compare(tier, addr, data, strobe, error);
    endfunction

    // Take the waiting beats that a newly completed block expects, in the order they were written
    function void replay_early(int k);
      tier_beat_t early[$];
      bit early_error[$];
      early = tm_early[k];
      early_error = tm_early_error[k];
      tm_early[k].delete();
      tm_early_error[k].delete();
      foreach (early[b]) tm_write(k + 1, early[b].addr, early[b].data, early[b].strobe, early_error[b]);
    endfunction

    function void tm_compare(int tier, longint unsigned addr, logic [AXI_DATA_W-1:0] data,
                             logic [AXI_STRB_W-1:0] strobe, bit error);
      longint unsigned key;
      tier_beat_t expected;
      bit same;
      int k;
      k = tier - 1;
      key = {addr[31:0], strobe};
      expected = tm_expected[k][key].pop_front();
      if (tm_expected[k][key].size() == 0) tm_expected[k].delete(key);
      same = 1;
      for (int b = 0; b < AXI_STRB_W; b++) if (strobe[b] && data[8*b+:8] != expected.data[8*b+:8]) same = 0;
      if (!ref_model.pass(same))
        ref_model.fail($sformatf("tier %0d ring beat", tier),
                       $sformatf("at 0x%0h strobe %08h: %064h, expected %064h", addr, strobe, data, expected.data));
      if (error) tiers[k].tile_poison[expected.number] = 1;
    endfunction

    // Run stage 1 of the oldest waiting pass, as its first stage-1 beat shows that it started
    function void start_stage1(int k);
      chl_tier_pass pass;
      chl_tier_block input_block;
      pass = stage1_passes[k].pop_front();
      input_block = stage1_blocks[k].pop_front();
      note_window(k, input_block);
      tiers[k].run_stage1(input_block, pass);
      foreach (pass.s1_beats[b]) s1_expected[k][pass.s1_beats[b].addr] = pass.s1_beats[b].data;
      stage2_blocks[k].push_back(input_block);
      stage2_passes[k].push_back(pass);
    endfunction

    // A tier stage-1 beat: the sums, and the poison of its slot when the write failed
    function void s1_write(int tier, longint unsigned addr, logic [AXI_DATA_W-1:0] data, bit error);
      int k;
      int stream;
      int slot;
      chl_tier_pass pass;
      k = tier - 1;
      if (!s1_expected[k].exists(addr)) begin
        if (stage1_passes[k].size() == 0) begin
          ref_model.reject($sformatf("tier %0d stage-1 beat", tier), $sformatf("at 0x%0h with no pass waiting", addr));
          return;
        end
        start_stage1(k);
      end
      if (!s1_expected[k].exists(addr)) begin
        ref_model.reject($sformatf("tier %0d stage-1 beat", tier), $sformatf("unexpected address 0x%0h", addr));
        return;
      end
      if (!ref_model.pass(data == s1_expected[k][addr]))
        ref_model.fail($sformatf("tier %0d stage-1 beat", tier),
                       $sformatf("at 0x%0h: %064h, expected %064h", addr, data, s1_expected[k][addr]));
      s1_expected[k].delete(addr);
      if (!error) return;
      stream = int'((addr - tiers[k].s1_base) / (512 * longint'(tiers[k].s1_blocks)));
      slot = int'(((addr - tiers[k].s1_base) / 32) % (16 * tiers[k].s1_blocks) / 16);
      tiers[k].s1_poison[stream*tiers[k].s1_blocks+slot] = 1;
      pass = stage2_passes[k][stage2_passes[k].size()-1];
      pass.fault = 1;
    endfunction

    // Stage 2, search and clustering of the oldest pass at its first sample, with the records after the base's
    function void start_stage2(int k);
      chl_tier_pass pass;
      chl_tier_block input_block;
      while (stage2_passes[k].size() == 0 && stage1_passes[k].size() > 0) start_stage1(k);
      pass = stage2_passes[k].pop_front();
      input_block = stage2_blocks[k].pop_front();
      input_block.base_storm = ref_model.any_searched && ref_model.last_searched_index == input_block.index &&
          ref_model.clu.storm;
      tiers[k].run_stage2(input_block, pass, ref_model.next_sequence);
      foreach (pass.records[r]) begin
        cand_record_t record;
        record = pass.records[r];
        ref_model.expected_record[record.sequence_number] = pass.records[r];
        ref_model.records_expected++;
      end
      ref_model.bump("SPAN", pass.span_hits);
      dd_passes[k].push_back(pass);
      hit_passes[k].push_back(pass);
    endfunction

    // A dedispersed sample of a tier pass: global trial, offset from the first lead-in sample, value, flag, fault
    function void dd_sample(int tier, int dm, int time_offset, int value, bit flag, bit fault);
      chl_tier_pass pass;
      int k;
      int samples;
      int place;
      int trial;
      k = tier - 1;
      if (dd_passes[k].size() == 0 || dd_next[k] == 0) begin
        if (dd_passes[k].size() == 0) begin
          if (stage2_passes[k].size() == 0 && stage1_passes[k].size() == 0) begin
            ref_model.reject($sformatf("tier %0d sample", tier), "with no pass waiting");
            return;
          end
          start_stage2(k);
        end
      end
      pass = dd_passes[k][0];
      samples = pass.samples();
      place = dd_next[k];
      trial = place / samples;
      if (!ref_model.pass(dm == tiers[k].first_dm + trial && time_offset == place % samples &&
                          flag == pass.dd_flag[place] && value == pass.dd_value[place] &&
                          fault == pass.trial_fault[trial]))
        ref_model.fail($sformatf("tier %0d sample", tier),
                       $sformatf("block %0d: dm %0d offset %0d value %0d flag %0d fault %0d, expected dm %0d offset %0d value %0d flag %0d fault %0d",
                                 pass.index, dm, time_offset, value, flag, fault, tiers[k].first_dm + trial,
                                 place % samples, pass.dd_value[place], pass.dd_flag[place], pass.trial_fault[trial]));
      dd_next[k]++;
      if (dd_next[k] == pass.dd_flag.size()) begin
        void'(dd_passes[k].pop_front());
        dd_next[k] = 0;
      end
    endfunction

    // A hit stream record of a tier pass, markers included
    function void hit(tier_hit_t h);
      chl_tier_pass pass;
      tier_hit_t expected;
      int k;
      k = h.tier - 1;
      if (h.tier < 1 || h.tier > NUM_TIERS || hit_passes[k].size() == 0) begin
        ref_model.reject("tier hit", $sformatf("tier %0d dm %0d with no pass searched", h.tier, h.dm));
        return;
      end
      pass = hit_passes[k][0];
      expected = pass.hits[hit_next[k]];
      if (!ref_model.pass(h == expected))
        ref_model.fail($sformatf("tier %0d hit", h.tier),
                       $sformatf("block %0d: kind %0d dm %0d offset %0d width %0d snr %0d fault %0d, expected kind %0d dm %0d offset %0d width %0d snr %0d fault %0d",
                                 pass.index, h.kind, h.dm, h.time_offset, h.width_code, h.snr, h.fault, expected.kind,
                                 expected.dm, expected.time_offset, expected.width_code, expected.snr, expected.fault));
      hit_next[k]++;
      if (hit_next[k] == pass.hits.size()) begin
        void'(hit_passes[k].pop_front());
        hit_next[k] = 0;
      end
    endfunction

    // Every expected tier beat, sample and hit seen, once the block is idle
    function void final_check();
      for (int k = 0; k < NUM_TIERS; k++) begin
        int beats;
        beats = 0;
        foreach (tm_expected[k][key]) beats += tm_expected[k][key].size();
        foreach (tm_early[k][b])
          ref_model.reject($sformatf("tier %0d ring beat", k + 1),
                           $sformatf("unexpected at 0x%0h with strobe %08h", tm_early[k][b].addr, tm_early[k][b].strobe));
        void'(ref_model.pass(beats == 0 && s1_expected[k].size() == 0 && stage1_passes[k].size() == 0 &&
                             stage2_passes[k].size() == 0 && dd_passes[k].size() == 0 && hit_passes[k].size() == 0));
        if (beats != 0 || s1_expected[k].size() != 0 || stage1_passes[k].size() != 0 || stage2_passes[k].size() != 0 ||
            dd_passes[k].size() != 0 || hit_passes[k].size() != 0)
          ref_model.fail($sformatf("tier %0d missing", k + 1),
                         $sformatf("%0d ring beats, %0d stage-1 beats, %0d passes before stage 2, %0d passes with samples or hits left",
                                   beats, s1_expected[k].size(), stage1_passes[k].size() + stage2_passes[k].size(),
                                   dd_passes[k].size() + hit_passes[k].size()));
        if (tiers[k].errors != 0) ref_model.reject($sformatf("tier %0d model", k + 1),
                                                   $sformatf("%0d internal errors", tiers[k].errors));
      end
    endfunction

    function longint unsigned counter(int tier, int n);
      return tiers[tier-1].counter(n);
    endfunction
  endclass

endpackage

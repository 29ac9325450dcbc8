// Tier target measurements

localparam string TARGET_TIER_TABLES = "dv/tests/cases/tables_tiers_full.txt";
localparam string TARGET_REDUCED_TABLES = "dv/tests/cases/tables_reduced.txt";
localparam string TARGET_REDUCED_TIER_TABLES = "dv/tests/cases/tables_tiers_reduced.txt";
localparam int TARGET_TIERS = 3;
localparam int TARGET_TIER_GROUPS = NUM_COARSE / 2;
localparam int TARGET_TIER_TRIALS = FINE_PER_COARSE * TARGET_TIER_GROUPS;
localparam int TARGET_TIER_SELECT_SHIFT = 4;
localparam int TARGET_CONFIG_TIERS = 24;
localparam bit [15:0] TARGET_TIER_CTRL = 16'h08C;
localparam int TARGET_TIER_ACTIVE_SHIFT = 8;
localparam int TARGET_TIER_TM_TILES_RESET[TARGET_TIERS] = '{40, 28, 22};
localparam int TARGET_TIER_S1_BLOCKS = 36;
localparam int TARGET_TIER_COUNT_FIRST = 29;
localparam int TARGET_TIER_COUNT_STRIDE = 6;
localparam int TARGET_TIER_COUNT_VETO = 2;
localparam int TARGET_TIER_COUNT_CANDIDATES = 3;
localparam int TARGET_TIER_COUNT_BLOCKS = 4;
localparam int TARGET_TIER_COUNT_CLAMP = 5;
localparam int TARGET_TIER_FLAG = 5;
localparam int TARGET_TIER_PULSES = 30;
localparam int TARGET_TIER_WINDOW_BLOCKS = 64;
localparam int TARGET_TIER_TAIL_BLOCKS = 8;

// Tier tables as loaded, on the base K1 and K2
int target_tier_dmc[TARGET_TIERS][];
int target_tier_dmf[TARGET_TIERS][];
int target_tier_thresh[TARGET_TIERS][NUM_WIDTHS];

// Tier rings as programmed
longint unsigned target_tier_tm_base[TARGET_TIERS];
int target_tier_tm_tiles[TARGET_TIERS];
longint unsigned target_tier_s1_base[TARGET_TIERS];

// Read the tier lines of a generated table file, whose TBL_SEL carries the tier in bits 5:4
function automatic bit target_tier_load(string path);
  int fd;
  string line;
  int select;
  int index;
  int value;
  int tier;

  for (int k = 0; k < TARGET_TIERS; k++) begin
    target_tier_dmc[k] = new[TARGET_TIER_GROUPS];
    target_tier_dmf[k] = new[TARGET_TIER_TRIALS];
    foreach (target_tier_dmc[k][i]) target_tier_dmc[k][i] = 0;
    foreach (target_tier_dmf[k][i]) target_tier_dmf[k][i] = 0;
    foreach (target_tier_thresh[k][w]) target_tier_thresh[k][w] = 0;
  end
  fd = $fopen(path, "r");
  if (fd == 0) return 0;
  while ($fgets(line, fd) > 0) begin
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%d %d %h", select, index, value) != 3) continue;
    tier = select >> TARGET_TIER_SELECT_SHIFT;
    if (tier < 1 || tier > TARGET_TIERS || index < 0) continue;
    case (select & 7)
      TBL_DMC: if (index < TARGET_TIER_GROUPS) target_tier_dmc[tier-1][index] = value & 'hFFFF;
      TBL_DMF: if (index < TARGET_TIER_TRIALS) target_tier_dmf[tier-1][index] = value & 'hFFFF;
      TBL_THRESH: if (index < NUM_WIDTHS) target_tier_thresh[tier-1][index] = value & 'hFFFF;
      default: ;
    endcase
  end
  $fclose(fd);

  // Every tier needs its top trial and thresholds
  for (int k = 0; k < TARGET_TIERS; k++)
    if (target_tier_dmf[k][TARGET_TIER_TRIALS-1] == 0 || target_tier_thresh[k][0] == 0) return 0;
  return 1;
endfunction

// Tier delays in tier samples, by the base formulas with the tier's DMC and DMF
function automatic int target_tier_delta1(int tier, int channel, int group);
  longint value = (longint'(target_tier_dmc[tier-1][group]) * longint'(tables.k1[channel]) + 64'd32768) >>> 16;
  return int'(value > DELAY1_MAX ? DELAY1_MAX : value);
endfunction

function automatic int target_tier_raw2(int tier, int subband, int trial);
  longint value = (longint'(target_tier_dmf[tier-1][trial]) * longint'(tables.k2[subband]) + 64'd32768) >>> 16;
  return int'(value > DELAY2_MAX ? DELAY2_MAX : value);
endfunction

function automatic int target_tier_delta2(int tier, int subband, int trial);
  int top = target_tier_raw2(tier, subband, FINE_PER_COARSE * (trial / FINE_PER_COARSE) + FINE_PER_COARSE - 1);
  int value = target_tier_raw2(tier, subband, trial);
  if (value < top - SPREAD_MAX) value = top - SPREAD_MAX;
  if (value > top) value = top;
  return value;
endfunction

function automatic int target_tier_delay(int tier, int channel, int trial);
  return target_tier_delta1(tier, channel, trial / FINE_PER_COARSE) +
         target_tier_delta2(tier, channel / SUBBAND_CHANNELS, trial);
endfunction

function automatic int target_tier_reach(int tier, int trial);
  int reach = 0;
  for (int s = 0; s < NUM_SUBBANDS; s++)
    if (target_tier_delta2(tier, s, trial) > reach) reach = target_tier_delta2(tier, s, trial);
  return reach;
endfunction

function automatic int target_tier_sweep(int tier, int trial);
  int sweep = 0;
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (target_tier_delay(tier, c, trial) > sweep) sweep = target_tier_delay(tier, c, trial);
  return sweep;
endfunction

// Global trial numbers: the base trials, then each tier's trials in turn
function automatic int target_tier_of(int dm);
  return dm < NUM_DMS ? 0 : 1 + (dm - NUM_DMS) / TARGET_TIER_TRIALS;
endfunction

function automatic int target_tier_trial(int dm);
  return dm < NUM_DMS ? dm : (dm - NUM_DMS) % TARGET_TIER_TRIALS;
endfunction

function automatic int target_global_trial(int tier, int trial);
  return tier == 0 ? trial : NUM_DMS + TARGET_TIER_TRIALS * (tier - 1) + trial;
endfunction

// Sweep of a global trial in base spectra
function automatic int target_global_sweep(int dm);
  int tier = target_tier_of(dm);
  if (tier == 0) return tables.max_delay(dm);
  return target_tier_sweep(tier, target_tier_trial(dm)) << tier;
endfunction

// First base index whose search has unflagged samples and valid statistics in a global trial
//
// A tier sample is unflagged from tier time max_s delta2k + 511 on, counted from the history start at 0, and
// the statistics in use come from the super-block before, which must be unflagged throughout.
function automatic longint target_tier_first_index(int dm);
  int tier = target_tier_of(dm);
  int super_blocks;
  if (tier == 0) return longint'(target_first_block(dm)) * BLOCK_SPECTRA;
  super_blocks = (target_tier_reach(tier, target_tier_trial(dm)) + DELAY1_MAX + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 1;
  return longint'(super_blocks) * BLOCK_SPECTRA << tier;
endfunction

function automatic void target_tier_plan(longint unsigned index, int dm, int width, real snr);
  target_index.push_back(index);
  target_dm.push_back(dm);
  target_width.push_back(width);
  target_snr.push_back(snr);
  target_sweep_start.push_back(longint'(index) - longint'(target_global_sweep(dm)));
  $display("tb: planned pulse %0d at %0d (block %0d + %0d), tier %0d, global trial %0d, width %0d spectra, S/N %0.1f",
           target_index.size() - 1, index, index / BLOCK_SPECTRA, index % BLOCK_SPECTRA, target_tier_of(dm), dm,
           width, snr);
endfunction

// Hand a planned pulse to the source, a tier pulse with its tier delays in base spectra
task automatic target_tier_inject(int p);
  int tier = target_tier_of(target_dm[p]);
  int trial = target_tier_trial(target_dm[p]);
  real snr = target_snr[p] / target_normalizer_gain(target_width[p]);
  chl_pulse pulse;

  if (tier == 0) begin
    add_pulse(target_index[p], target_dm[p], target_width[p], snr, 0);
    return;
  end
  pulse = new();
  pulse.index_lowest = target_index[p];
  pulse.dm = target_dm[p];
  pulse.width = target_width[p];
  pulse.amplitude = snr * source.sigma[0] / $sqrt(real'(NUM_CHANNELS * target_width[p]));
  pulse.delays = new[NUM_CHANNELS];
  foreach (pulse.delays[c]) pulse.delays[c] = target_tier_delay(tier, c, trial) << tier;
  source.pulses.push_back(pulse);
`ifndef CHL_NO_MODEL
  if (source.dump != null) source.dump.pulse(pulse.index_lowest, pulse.dm, pulse.width, pulse.amplitude);
`endif
  $display("tb: tier %0d pulse at %0d, global trial %0d, width %0d spectra, S/N %0.1f, %0.3f per sample", tier,
           pulse.index_lowest, pulse.dm, pulse.width, target_snr[p], pulse.amplitude);
endtask

// Feed every planned pulse just before its sweep starts, and drop it once it has left the lowest channel
task automatic target_tier_feed_pulses();
  int order[$];
  int next = 0;
  longint unsigned last_index = 0;

  // Sort by sweep start
  for (int p = 0; p < target_index.size(); p++) begin
    int position = 0;
    while (position < order.size() && target_sweep_start[order[position]] <= target_sweep_start[p]) position++;
    order.insert(position, p);
  end

  forever begin
    while (next < order.size() &&
           longint'(source.next_index) + TARGET_FEED_LEAD >= target_sweep_start[order[next]]) begin
      target_tier_inject(order[next]);
      next++;
    end

    if (source.next_index != last_index) begin
      last_index = source.next_index;
      for (int i = source.pulses.size() - 1; i >= 0; i--)
        if (source.pulses[i].index_lowest + source.pulses[i].width + TARGET_FEED_LEAD < source.next_index)
          source.pulses.delete(i);
    end
    @(posedge clk);
  end
endtask

// Common set-up of the tier targets
//
// A run at the reduced size is allowed with +reduced_check, to try the test itself. Its figures are not
// target figures, and it says so.
task automatic target_tier_prepare(output bit ready);
  string path = NUM_CHANNELS == MAX_CHANNELS ? TARGET_TIER_TABLES : TARGET_REDUCED_TIER_TABLES;

  if (NUM_CHANNELS == MAX_CHANNELS || !$test$plusargs("reduced_check")) target_prepare(ready);
  else begin
    $display("tb: reduced-size check run of %s, which gives no target figure", test_name);
    prepare(254);
    if (!$test$plusargs("tables=")) begin
      check(tables.load(TARGET_REDUCED_TABLES), $sformatf("cannot read the table file %s", TARGET_REDUCED_TABLES));
      $display("tb: tables from %s", TARGET_REDUCED_TABLES);
    end
    void'($value$plusargs("storm_limit=%d", settings.storm_limit));
    target_rng = new(longint'(seed) * 17 + 6);
    target_source_done = 0;
    ready = 1;
  end
  if (!ready) return;

  void'($value$plusargs("tier_tables=%s", path));
  ready = target_tier_load(path);
  check(ready, $sformatf("cannot read the tier tables of every tier from %s", path));
  if (ready) $display("tb: tier tables from %s", path);
endtask

// Place each tier's rings after the base rings, each tier time-major ring at its reset size or the
// smallest size that the base ring allows, whichever is larger
function automatic void target_tier_place_rings();
  longint unsigned next = settings.align(settings.cand_base + longint'(settings.cand_records) * BEAT_BYTES + 64'h1000);
  for (int k = 0; k < TARGET_TIERS; k++) begin
    int smallest = 16 + (8 >> (k + 1)) * (settings.tm_tiles / 8 - 2);
    target_tier_tm_tiles[k] = smallest > TARGET_TIER_TM_TILES_RESET[k] ? smallest : TARGET_TIER_TM_TILES_RESET[k];
    target_tier_tm_base[k] = next;
    next = settings.align(next + longint'(target_tier_tm_tiles[k]) * NUM_CHANNELS * BEAT_BYTES + 64'h1000);
    target_tier_s1_base[k] = next;
    next = settings.align(next + longint'(TARGET_TIER_GROUPS) * NUM_SUBBANDS * 512 * TARGET_TIER_S1_BLOCKS + 64'h1000);
  end
endfunction

task automatic target_tier_load_tables();
  bit [31:0] data;
  int entries[3] = '{TARGET_TIER_GROUPS, TARGET_TIER_TRIALS, NUM_WIDTHS};
  int kinds[3] = '{TBL_DMC, TBL_DMF, TBL_THRESH};

  for (int k = 0; k < TARGET_TIERS; k++) begin
    foreach (kinds[i]) begin
      host.write_ok(REG_TBL_SEL, ((k + 1) << TARGET_TIER_SELECT_SHIFT) | kinds[i]);
      host.write_ok(REG_TBL_ADDR, 0);
      for (int e = 0; e < entries[i]; e++) host.write_ok(REG_TBL_DATA, target_tier_entry(k, kinds[i], e));
      host.write_ok(REG_TBL_ADDR, 0);
      for (int e = 0; e < entries[i]; e++) begin
        host.read_ok(REG_TBL_DATA, data);
        check(data[15:0] == 16'(target_tier_entry(k, kinds[i], e)), $sformatf(
              "tier %0d table %0d entry %0d: expected 0x%04h, seen 0x%04h", k + 1, kinds[i], e,
              target_tier_entry(k, kinds[i], e), data[15:0]));
      end
    end
  end
  host.write_ok(REG_TBL_SEL, 0);
endtask

function automatic int target_tier_entry(int k, int kind, int entry);
  case (kind)
    TBL_DMC: return target_tier_dmc[k][entry];
    TBL_DMF: return target_tier_dmf[k][entry];
    default: return target_tier_thresh[k][entry];
  endcase
endfunction

// Registers, base and tier tables and the tier rings, with every tier enabled, then the swap
//
// The rings are also given to the tier checker's routing of the memory port.
task automatic target_tier_configure();
  bit [31:0] config_value;
  bit [31:0] control;

  target_tier_place_rings();
  host.reset_state();
  host.program_registers(settings);
  for (int k = 0; k < TARGET_TIERS; k++) begin
    case_tm_base[k] = target_tier_tm_base[k];
    case_tm_tiles[k] = target_tier_tm_tiles[k];
    case_s1_base[k] = target_tier_s1_base[k];
    case_s1_blocks[k] = TARGET_TIER_S1_BLOCKS;
    $display("tb: tier %0d rings: time-major at 0x%0h, %0d tiles, stage 1 at 0x%0h, %0d blocks", k + 1,
             target_tier_tm_base[k], target_tier_tm_tiles[k], target_tier_s1_base[k], TARGET_TIER_S1_BLOCKS);
  end
  tier_program_rings();
  host.load_tables(tables);
  target_tier_load_tables();
  tier_write_ctrl((1 << TARGET_TIERS) - 1);
  host.swap_tables();

  host.read_ok(REG_CONFIG, config_value);
  check(config_value[TARGET_CONFIG_TIERS], "CONFIG.TIERS reads 0, so the block is built without the tiers");
  host.read_ok(TARGET_TIER_CTRL, control);
  check(control[TARGET_TIERS-1:0] == 3'b111, $sformatf("TIER_CTRL.ENABLE reads %03b after writing 111",
                                                      control[TARGET_TIERS-1:0]));
  $display("[%0d] tb: registers, tables and tier rings loaded, TIER_CTRL 0x%08h, CONFIG.TIERS %0d", cycle, control,
           config_value[TARGET_CONFIG_TIERS]);
endtask

// Attach the reference model with the tier checker and enable the stream with every tier
task automatic target_tier_start();
  start_tier_stream((1 << TARGET_TIERS) - 1);
endtask

// Every tier searched every block that the base searched, with the default tables unclamped
task automatic target_tier_check_passes();
  bit [31:0] control;
  bit [31:0] base_blocks;
  bit [31:0] value;
  int passes[CASE_TIERS];

  host.read_ok(TARGET_TIER_CTRL, control);
  check(control[TARGET_TIER_ACTIVE_SHIFT+:TARGET_TIERS] == 3'b111, $sformatf(
        "TIER_CTRL.ACTIVE reads %03b, every tier expected", control[TARGET_TIER_ACTIVE_SHIFT+:TARGET_TIERS]));
  host.read_counter(EV_BLOCKS, base_blocks);
  for (int k = 0; k < TARGET_TIERS; k++) begin
    int first = TARGET_TIER_COUNT_FIRST + TARGET_TIER_COUNT_STRIDE * k;
    host.read_counter(first + TARGET_TIER_COUNT_BLOCKS, value);
    $display("[%0d] tb: tier %0d searched %0d passes, the base %0d blocks", cycle, k + 1, value, base_blocks);
    check(base_blocks > 0 && value == base_blocks, $sformatf("tier %0d: %0d passes for %0d base blocks", k + 1,
                                                             value, base_blocks));
    host.read_counter(first + TARGET_TIER_COUNT_CLAMP, value);
    check(value == 0, $sformatf("tier %0d: TABLE_CLAMP %0d with the default tables", k + 1, value));
  end

  // Counters, then every record and trigger, base and tier, against the model
  check_base_counters();
  foreach (passes[k]) passes[k] = int'(base_blocks);
  tier_check_run(passes);
  tier_close();
endtask

// Tier of a record, from flag bits 6:5
function automatic int target_record_tier(cand_record_t record);
  return int'(record.flags[TARGET_TIER_FLAG+:2]);
endfunction

// Trials whose extra sweep stays within half the pulse width, plus two, and the pulse's time window
function automatic bit target_tier_near(int p, longint unsigned peak, int dm);
  int tier = target_tier_of(target_dm[p]);
  int factor = 1 << tier;
  int trials = tier == 0 ? NUM_DMS : TARGET_TIER_TRIALS;
  int top = target_global_sweep(target_global_trial(tier, trials - 1));
  int tolerance = 2 + target_width[p] * (trials - 1) / (2 * top);
  return dm >= target_dm[p] - tolerance && dm <= target_dm[p] + tolerance &&
         peak + target_width[p] >= target_index[p] && peak <= target_index[p] + 2 * target_width[p] + factor - 1;
endfunction

// Place the detection pulses of one tier where their own super-block and the one before are unflagged
//
// Pulses of a tier that lie closer than two blocks of its tier samples must be 64 trials apart, or a quarter of
// the tier's trials at the reduced size, so that no two share a cluster. A tier pulse starts on a tier sample,
// and its width is a whole number of tier samples.
task automatic target_tier_place(int tier, int count, longint unsigned window_end, int min_snr_x10, int max_snr_x10);
  int factor = 1 << tier;
  int apart = TARGET_TIER_TRIALS / 4 < 64 ? TARGET_TIER_TRIALS / 4 : 64;
  int placed = 0;
  int attempts = 0;

  while (placed < count && attempts < 100_000) begin
    int trial = target_rng.range(0, TARGET_TIER_TRIALS - 1);
    int dm = target_global_trial(tier, trial);
    longint first = target_tier_first_index(dm);
    int width = factor << target_rng.range(0, NUM_WIDTHS - 1);
    longint unsigned index;
    bit clear = 1;

    attempts++;
    if (first + BLOCK_SPECTRA > longint'(window_end)) continue;
    index = longint'(target_rng.range(int'(first / factor), int'((window_end - BLOCK_SPECTRA) / factor))) * factor;
    foreach (target_index[p]) begin
      longint distance = longint'(index) - longint'(target_index[p]);
      if (target_tier_of(target_dm[p]) == tier && distance < 2 * BLOCK_SPECTRA * factor &&
          distance > -2 * BLOCK_SPECTRA * factor && dm - target_dm[p] < apart && target_dm[p] - dm < apart)
        clear = 0;
    end
    if (!clear) continue;
    target_tier_plan(index, dm, width, real'(target_rng.range(min_snr_x10, max_snr_x10)) / 10.0);
    placed++;
  end
  check(placed == count, $sformatf("tier %0d: only %0d of %0d pulses placed", tier, placed, count));
endtask

// Detection in every tier with the impairments of the base detection target, judged by the float model
task automatic target_tier_detect();
  int per_tier = TARGET_TIER_PULSES;
  int window = TARGET_TIER_WINDOW_BLOCKS;
  longint last_first = 0;
  longint unsigned window_end;
  int total_blocks;
  bit [31:0] duplicates;
  bit [31:0] stale;
  bit ready;

  target_tier_prepare(ready);
  if (!ready) return;
  void'($value$plusargs("tier_pulses=%d", per_tier));
  void'($value$plusargs("tier_window=%d", window));

  // Impair the stream as the base detection target does
  source.packet_channels = 128;
  source.reorder_depth = 4;
  source.duplicate_rate = 0.005;
  source.loss_rate = 0.01;
  source.impulse_rate = 0.01;
  for (int c = 7; c < NUM_CHANNELS; c += 20) source.rfi_channels.push_back(c);

  // Pulses of every tier end within the window after the last tier's latest first block
  for (int tier = 1; tier <= TARGET_TIERS; tier++) begin
    longint first = target_tier_first_index(target_global_trial(tier, TARGET_TIER_TRIALS - 1));
    if (first > last_first) last_first = first;
  end
  window_end = longint'(last_first) + longint'(window) * BLOCK_SPECTRA;
  total_blocks = int'(window_end / BLOCK_SPECTRA) + TARGET_TIER_TAIL_BLOCKS;
  $display("tb: tier detection run, %0d blocks at %0d cycles per spectrum, pulses up to block %0d, tones in %0d channels",
           total_blocks, source_period, window_end / BLOCK_SPECTRA, source.rfi_channels.size());
  // Plan tier pulses at S/N 15 to 22, because narrow tier pulses kept only about 76% of the planned S/N in the
  // float model at the reduced size, and every pulse must reach float S/N 10
  for (int tier = 1; tier <= TARGET_TIERS; tier++) target_tier_place(tier, per_tier, window_end, 150, 220);

  apply_reset(8);
  target_tier_configure();
  fork
    target_tier_feed_pulses();
  join_none

  target_tier_start();
  target_send(0, total_blocks * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  host.read_counter(EV_DUPLICATE, duplicates);
  host.read_counter(EV_STALE, stale);
  check(duplicates + stale == source.duplicates_sent, $sformatf(
        "%0d repeated packets sent, DUPLICATE %0d and STALE %0d", source.duplicates_sent, duplicates, stale));
  target_tier_check_passes();
  for (int tier = 0; tier <= TARGET_TIERS; tier++) begin
    int records = 0;
    foreach (records_seen[r]) begin
      cand_record_t record = cand_record_t'(records_seen[r]);
      if (!record.flags[CAND_FLAG_VETO] && target_record_tier(record) == tier) records++;
    end
    $display("[%0d] tb: %0d records of %s", cycle, records, tier == 0 ? "the base" : $sformatf("tier %0d", tier));
  end
  $display("[%0d] tb: %0d records, %0d triggers, detection is judged by the float model", cycle,
           records_seen.size(), triggers_seen);
  detach_model(1);
endtask

// Latency of base and tier records from each pulse's lowest-frequency end
//
// Each tier gets a pulse on the first tier sample of a block and one that ends with the block's last tier sample,
// as the tier latency rule is stated for both. The base gets one pulse, to show that its latency is unchanged.
task automatic target_tier_latency();
  int widths[2] = '{2, 8};
  int worst = 0;
  int vetoes = 0;
  int unrelated = 0;
  int warm_blocks = 0;
  longint last_first = 0;
  int start_block;
  int total_blocks;
  bit ready;

  target_tier_prepare(ready);
  if (!ready) return;

  // Trials of the second group in each tier, whose history is short, and a base trial in mid range
  for (int tier = 1; tier <= TARGET_TIERS; tier++) begin
    longint first = target_tier_first_index(target_global_trial(tier, FINE_PER_COARSE + FINE_PER_COARSE / 2));
    if (first > last_first) last_first = first;
  end
  start_block = int'((last_first + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA);
  if (start_block < target_first_block(NUM_DMS / 2)) start_block = target_first_block(NUM_DMS / 2);
  target_tier_plan(longint'(start_block) * BLOCK_SPECTRA + 64, NUM_DMS / 2, 16, 15.0);
  for (int tier = 1; tier <= TARGET_TIERS; tier++) begin
    int factor = 1 << tier;
    int dm = target_global_trial(tier, FINE_PER_COARSE + FINE_PER_COARSE / 2 + 5 * (tier - 1));
    int block = start_block + 3 * tier;
    target_tier_plan(longint'(block) * BLOCK_SPECTRA, dm, widths[0] * factor, 15.0);
    target_tier_plan(longint'(block + 2) * BLOCK_SPECTRA - widths[1] * factor, dm + 32 < NUM_DMS +
                     TARGET_TIER_TRIALS * tier ? dm + 32 : dm - 32, widths[1] * factor, 15.0);
  end
  total_blocks = start_block + 3 * TARGET_TIERS + 2 + (TARGET_LATENCY_LIMIT + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA + 2;
  void'($value$plusargs("warm_blocks=%d", warm_blocks));
  $display("tb: tier latency run, %0d blocks, the first %0d at %0d cycles per spectrum and the rest at %0d",
           total_blocks, warm_blocks, TARGET_FAST_PERIOD, source_period);

  apply_reset(8);
  target_tier_configure();
  fork
    target_tier_feed_pulses();
    target_watch_outputs();
  join_none

  target_tier_start();
  target_send(warm_blocks * BLOCK_SPECTRA, total_blocks * BLOCK_SPECTRA);
  $display("[%0d] tb: source done at spectrum %0d", cycle, source.next_index - 1);
  stop_stream();
  check_delivery(0);
  target_tier_check_passes();

  // Every record near a pulse, of the pulse's own tier, and its trigger, within the limit
  foreach (target_index[p]) begin
    int tier = target_tier_of(target_dm[p]);
    int records = 0;
    int triggers = 0;
    longint pulse_worst = -1;

    foreach (records_seen[r]) begin
      cand_record_t record = cand_record_t'(records_seen[r]);
      longint latency;
      if (record.flags[CAND_FLAG_VETO] || !target_tier_near(p, record.peak_index, int'(record.dm))) continue;
      latency = r >= target_record_newest.size() || target_record_newest[r] < 0 ?
                longint'(TARGET_LATENCY_LIMIT) + 1 : target_record_newest[r] - longint'(target_index[p]);
      records++;
      check(target_record_tier(record) == tier, $sformatf("pulse %0d: record %0d of tier %0d, tier %0d expected", p,
                                                          record.sequence_number, target_record_tier(record), tier));
      check(latency <= TARGET_LATENCY_LIMIT, $sformatf("pulse %0d: record %0d after %0d spectra, limit %0d", p,
                                                       record.sequence_number, latency, TARGET_LATENCY_LIMIT));
      if (latency > pulse_worst) pulse_worst = latency;
    end
    foreach (target_triggers[t]) begin
      logic [63:0] peak = target_triggers[t][63:0];
      logic [63:0] fields = target_triggers[t][127:64];
      longint latency;
      if (fields[24+CAND_FLAG_VETO] || !target_tier_near(p, peak, int'(fields[15:0]))) continue;
      latency = target_trigger_newest[t] < 0 ? longint'(TARGET_LATENCY_LIMIT) + 1 :
                target_trigger_newest[t] - longint'(target_index[p]);
      triggers++;
      check(latency <= TARGET_LATENCY_LIMIT, $sformatf("pulse %0d: trigger after %0d spectra, limit %0d", p, latency,
                                                       TARGET_LATENCY_LIMIT));
      if (latency > pulse_worst) pulse_worst = latency;
    end
    $display("tb: pulse %0d at %0d, tier %0d, global trial %0d, width %0d spectra: %0d records, %0d triggers, worst %0d spectra",
             p, target_index[p], tier, target_dm[p], target_width[p], records, triggers, pulse_worst);
    check(records > 0, $sformatf("no record for pulse %0d (tier %0d) at %0d", p, tier, target_index[p]));
    check(triggers > 0, $sformatf("no trigger for pulse %0d (tier %0d) at %0d", p, tier, target_index[p]));
    if (pulse_worst > worst) worst = int'(pulse_worst);
  end

  // Records that belong to no pulse are listed
  foreach (records_seen[r]) begin
    cand_record_t record = cand_record_t'(records_seen[r]);
    bit near = 0;
    if (record.flags[CAND_FLAG_VETO]) vetoes++;
    foreach (target_index[p]) if (target_tier_near(p, record.peak_index, int'(record.dm))) near = 1;
    if (!near && !record.flags[CAND_FLAG_VETO]) unrelated++;
    $display("tb: record %0d: tier %0d, peak %0d, global trial %0d (%0d to %0d), width %0d, flags 0x%02h, S/N %0.2f%s",
             record.sequence_number, target_record_tier(record), record.peak_index, record.dm, record.dm_low,
             record.dm_high, record.width, record.flags, real'(record.snr) / 256.0, near ? "" : ", near no pulse");
  end
  check(vetoes == 0, $sformatf("%0d veto records", vetoes));
  check(triggers_seen == records_seen.size(), $sformatf("%0d triggers for %0d records", triggers_seen,
                                                       records_seen.size()));
  $display("[%0d] tb: worst latency %0d spectra, limit %0d, %0d records near no pulse", cycle, worst,
           TARGET_LATENCY_LIMIT, unrelated);
  detach_model(1);
endtask

// Run a tier target measurement by name, or report that the name is not one
task automatic run_tier_target_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "target_tier_detect": target_tier_detect();
    "target_tier_latency": target_tier_latency();
    default: known = 1'b0;
  endcase
endtask

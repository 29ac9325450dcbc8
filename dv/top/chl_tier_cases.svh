// Downsampling tier tests

localparam bit [15:0] TIER_REG_CTRL = 16'h08C;
localparam bit [15:0] TIER_REG_RINGS = 16'h090;
localparam int TIER_REG_STRIDE = 'h18;
localparam bit [15:0] TIER_REG_COUNT = 16'h174;
localparam int TIER_CONFIG_BIT = 24;
localparam int TIER_COUNTERS_EACH = 6;
localparam int TIER_TRIALS = FINE_PER_COARSE / 2 * NUM_COARSE;
localparam int TIER_GROUPS = NUM_COARSE / 2;
localparam int TIER_THRESHOLDS = 7;
localparam int TIER_FLAG_LOW = 5;
localparam int TIER_LEAD_IN = 64;
localparam int TIER_S1_SLOT_SUMS = 256;

// Tier DMs in base table units over D: the base sweep is TIER_BASE_SWEEP samples and each tier covers
// TIER_BASE_SWEEP / 2 to TIER_BASE_SWEEP tier samples, so the tiers follow on from the base and from
// each other. The small sweep lets tier 3 form valid statistics by its third super-block.
localparam int TIER_BASE_SWEEP = 112;
localparam int TIER_PERIOD = 300;
localparam int TIER_WIDTH = 4;
localparam real TIER_SNR = 15.0;

// The tier-2 pulses of tier_dms fall in the super-block that forms tier 3's first statistics, and the one near
// tier 3's trial 0 raises their sigma, so the float model gives the first tier-3 pulses 9 to 10 at S/N 15
localparam real TIER3_SNR = 20.0;

// Tier tables of the run
int tier_dmc[CASE_TIERS][TIER_GROUPS];
int tier_dmf[CASE_TIERS][TIER_TRIALS];
int tier_thresh[CASE_TIERS][TIER_THRESHOLDS];

// Pulses of a tier test, with the tier (0 for the base) and the global trial
typedef struct {
  longint unsigned index;
  int tier;
  int trial;
  int width;
  bit boundary;
  bit once;
  bit absent;
} tier_pulse_t;
tier_pulse_t tier_pulses[$];

// Tier samples seen per tier and block: all, flagged, with the fault bit
int tier_dd_count[CASE_TIERS + 1][longint unsigned];
int tier_dd_flagged[CASE_TIERS + 1][longint unsigned];
int tier_dd_fault[CASE_TIERS + 1][longint unsigned];
int tier_group0_flagged[CASE_TIERS + 1][longint unsigned];

function automatic int tier_factor_of(int tier);
  return 1 << tier;
endfunction

function automatic int tier_global(int tier, int trial);
  return (tier == 0) ? trial : NUM_DMS + TIER_TRIALS * (tier - 1) + trial;
endfunction

// Delays of tier k in tier samples, as the specification forms them from the tier's DMC and DMF and the base K1 and K2
function automatic int tier_delta1(int tier, int channel, int coarse);
  longint value = (longint'(tier_dmc[tier-1][coarse]) * longint'(tables.k1[channel]) + 32768) >>> 16;
  return int'(value > DELAY1_MAX ? DELAY1_MAX : value);
endfunction

function automatic int tier_u(int tier, int subband, int trial);
  longint value = (longint'(tier_dmf[tier-1][trial]) * longint'(tables.k2[subband]) + 32768) >>> 16;
  return int'(value > DELAY2_MAX ? DELAY2_MAX : value);
endfunction

function automatic int tier_delta2(int tier, int subband, int trial);
  int top = tier_u(tier, subband, FINE_PER_COARSE * (trial / FINE_PER_COARSE) + FINE_PER_COARSE - 1);
  int value = tier_u(tier, subband, trial);
  if (value < top - SPREAD_MAX) value = top - SPREAD_MAX;
  if (value > top) value = top;
  return value;
endfunction

function automatic int tier_delay(int tier, int channel, int trial);
  return tier_delta1(tier, channel, trial / FINE_PER_COARSE) + tier_delta2(tier, channel / SUBBAND_CHANNELS, trial);
endfunction

function automatic int tier_sweep(int tier, int trial);
  return tier_delay(tier, NUM_CHANNELS - 1, trial);
endfunction

// Fill every tier's tables: DMF from TIER_BASE_SWEEP / 2 to TIER_BASE_SWEEP, DMC at the middle of each group
function automatic void tier_make_tables();
  for (int k = 0; k < CASE_TIERS; k++) begin
    for (int i = 0; i < TIER_TRIALS; i++)
    tier_dmf[k][i] = int'($floor(real'(TIER_BASE_SWEEP) / 2.0 * (1.0 + real'(i) / real'(TIER_TRIALS - 1)) + 0.5));
    for (int d = 0; d < TIER_GROUPS; d++) tier_dmc[k][d] = tier_dmf[k][FINE_PER_COARSE*d+FINE_PER_COARSE/2];
    for (int w = 0; w < TIER_THRESHOLDS; w++) tier_thresh[k][w] = tables.thresh[w];
  end
endfunction

// Place the tier rings above the base rings
function automatic void tier_place_rings(int tiles[CASE_TIERS], int s1_blocks);
  longint unsigned next = settings.align(settings.cand_base + longint'(settings.cand_records) * BEAT_BYTES + 64'h1000);
  for (int k = 0; k < CASE_TIERS; k++) begin
    case_tm_tiles[k] = tiles[k];
    case_s1_blocks[k] = s1_blocks;
    case_tm_base[k] = next;
    next = settings.align(next + longint'(tiles[k]) * NUM_CHANNELS * BEAT_BYTES + 64'h1000);
    case_s1_base[k] = next;
    next = settings.align(next + longint'(TIER_GROUPS) * NUM_SUBBANDS * 512 * s1_blocks + 64'h1000);
  end
endfunction

// Tier ring registers, only while idle
task automatic tier_program_rings();
  for (int k = 0; k < CASE_TIERS; k++) begin
    bit [15:0] base = TIER_REG_RINGS + 16'(TIER_REG_STRIDE * k);
    host.write_ok(base, case_tm_base[k][31:0]);
    host.write_ok(base + 4, 32'(case_tm_base[k][39:32]));
    host.write_ok(base + 8, case_tm_tiles[k]);
    host.write_ok(base + 12, case_s1_base[k][31:0]);
    host.write_ok(base + 16, 32'(case_s1_base[k][39:32]));
    host.write_ok(base + 20, case_s1_blocks[k]);
  end
  u_mem.partial_ranges.delete();
  for (int k = 0; k < CASE_TIERS; k++) begin
    chl_error_range range = new();
    range.low  = case_tm_base[k];
    range.high = case_tm_base[k] + longint'(case_tm_tiles[k]) * NUM_CHANNELS * BEAT_BYTES - 1;
    u_mem.partial_ranges.push_back(range);
  end
endtask

// Write one tier table into the inactive bank and read it back
task automatic tier_load_table(int tier, int table_id);
  int count = (table_id == TBL_DMC) ? TIER_GROUPS : (table_id == TBL_DMF) ? TIER_TRIALS : TIER_THRESHOLDS;
  bit [31:0] data;

  host.write_ok(REG_TBL_SEL, table_id | (tier << 4));
  host.write_ok(REG_TBL_ADDR, 0);
  for (int i = 0; i < count; i++)
    host.write_ok(REG_TBL_DATA,
                  (table_id == TBL_DMC) ? tier_dmc[tier-1][i] :
                  (table_id == TBL_DMF) ? tier_dmf[tier-1][i] : tier_thresh[tier-1][i]);
  host.write_ok(REG_TBL_ADDR, 0);
  for (int i = 0; i < count; i++) begin
    int expected = (table_id == TBL_DMC) ? tier_dmc[tier-1][i] :
        (table_id == TBL_DMF) ? tier_dmf[tier-1][i] : tier_thresh[tier-1][i];
    host.read_ok(REG_TBL_DATA, data);
    check(data[15:0] == 16'(expected), $sformatf(
          "tier %0d table %0d entry %0d: expected 0x%04h, seen 0x%04h", tier, table_id, i, expected, data[15:0]));
  end
  host.write_ok(REG_TBL_SEL, 0);
endtask

task automatic tier_load_tables();
  for (int k = 1; k <= CASE_TIERS; k++) begin
    tier_load_table(k, TBL_DMC);
    tier_load_table(k, TBL_DMF);
    tier_load_table(k, TBL_THRESH);
  end
endtask

task automatic tier_write_ctrl(int enables);
  host.write_ok(TIER_REG_CTRL, enables);
  tier_enables = enables;
  $display("[%0d] tb: TIER_CTRL.ENABLE 0x%0h", cycle, enables);
endtask

// Base setup of the stream tests with the tier tables, rings and enables, every block at TIER_PERIOD
task automatic tier_prepare(int tiles[CASE_TIERS]);
  prepare(TIER_BASE_SWEEP);
  tier_make_tables();
  tier_place_rings(tiles, 36);
  if (!$test$plusargs("period=")) source.period = TIER_PERIOD;
  tier_pulses.delete();
  for (int k = 0; k <= CASE_TIERS; k++) begin
    tier_dd_count[k].delete();
    tier_dd_flagged[k].delete();
    tier_dd_fault[k].delete();
    tier_group0_flagged[k].delete();
  end
  $display(
      "tb: tier tables over %0d to %0d tier samples, rings of %0d, %0d and %0d tier tiles, %0d cycles per spectrum",
      tier_dmf[0][0], tier_dmf[0][TIER_TRIALS-1], tiles[0], tiles[1], tiles[2], source.period);
endtask

// Registers, base and tier tables, one swap, then the tier enables
task automatic tier_configure(int enables);
  bit [31:0] value;

  host.reset_state();
  host.read_ok(REG_CONFIG, value);
  check(value[TIER_CONFIG_BIT], $sformatf(
        "CONFIG.TIERS reads 0 (CONFIG 0x%08h): the block is built without the tiers", value));
  host.program_registers(settings);
  tier_program_rings();
  host.load_tables(tables);
  tier_load_tables();
  host.swap_tables();

  // Load the other bank alike, so that a later swap writes only what it changes
  host.load_tables(tables);
  tier_load_tables();
  host.swap_tables();
  tier_write_ctrl(enables);
  $display("[%0d] tb: registers, base and tier tables loaded", cycle);
endtask

// Attach the reference model with its tier checker, then enable
task automatic tier_start_stream();
  tier_attach_checker();
`ifndef CHL_NO_MODEL
  if (dump != null) tier_dump_tables();
`endif
  start_stream_attached();
endtask

task automatic tier_attach_checker();
  attach_model();
`ifndef CHL_NO_MODEL
  case_checker = new(model, case_mirror);
  for (int k = 0; k < CASE_TIERS; k++)
  case_checker.rings(k + 1, case_tm_base[k], case_tm_tiles[k], case_s1_base[k], case_s1_blocks[k]);
  case_checker.tier_ctrl(tier_enables, 4'h1);
  model.tiers = case_checker;
`endif
  tier_attached = 1;
endtask

// start_stream without building a new model
task automatic start_stream_attached();
  host.stop = 0;
  fork
    host.run_service();
  join_none
  host.set_enable(1);
  $display("[%0d] tb: stream enabled with tiers 0x%0h", cycle, tier_enables);
endtask

`ifndef CHL_NO_MODEL
// Add the tier tables to the dump's settings, in the table file's format, for the float model
function automatic void tier_dump_tables();
  int fd = $fopen({dump_dir, "/settings.txt"}, "a");
  if (fd == 0) return;
  for (int k = 1; k <= CASE_TIERS; k++) begin
    foreach (tier_dmc[k-1][d]) $fwrite(fd, "table %0d %0d %0h\n", TBL_DMC | (k << 4), d, tier_dmc[k-1][d]);
    foreach (tier_dmf[k-1][i]) $fwrite(fd, "table %0d %0d %0h\n", TBL_DMF | (k << 4), i, tier_dmf[k-1][i]);
    foreach (tier_thresh[k-1][w]) $fwrite(fd, "table %0d %0d %0h\n", TBL_THRESH | (k << 4), w, tier_thresh[k-1][w]);
  end
  $fclose(fd);
endfunction
`endif

// Add a pulse dispersed at a tier trial, so that its delays are exactly D times the tier's delays
task automatic tier_add_pulse(int tier, int trial, longint unsigned index, int width_tier, real snr, bit boundary = 0,
                              bit once = 0);
  chl_pulse pulse = new();
  int factor = tier_factor_of(tier);
  int width = width_tier * factor;
  tier_pulse_t entry;

  pulse.index_lowest = index;
  pulse.dm = tier_global(tier, trial);
  pulse.width = width;
  pulse.amplitude = snr * source.sigma[0] / $sqrt(real'(NUM_CHANNELS * width));
  pulse.delays = new[NUM_CHANNELS];
  foreach (pulse.delays[c])
    pulse.delays[c] = (tier == 0) ? tables.delay(c, trial) : factor * tier_delay(tier, c, trial);
  source.pulses.push_back(pulse);
`ifndef CHL_NO_MODEL
  if (dump != null) dump.pulse(index, pulse.dm, width, pulse.amplitude);
`endif
  entry.index = index;
  entry.tier = tier;
  entry.trial = pulse.dm;
  entry.width = width;
  entry.boundary = boundary;
  entry.once = once;
  entry.absent = 0;
  tier_pulses.push_back(entry);
  $display("tb: tier %0d pulse at %0d, trial %0d (global %0d), width %0d spectra, S/N %0.1f, sweep %0d spectra", tier,
           index, trial, pulse.dm, width, snr, pulse.delays[NUM_CHANNELS-1]);
endtask

// Follow the tier tables into both banks, TIER_CTRL into the checker, and count tier samples
int case_table_address;
int tier_active_before;

`ifndef CHL_NO_MODEL
initial case_mirror = new(NUM_COARSE);

always @(posedge clk) begin
  if (!rst_n) begin
    case_mirror.reset();
    case_table_address = 0;
  end else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pslverr) begin
    if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_SEL) case_mirror.write_select(apb_bus.pwdata, apb_bus.pstrb);
    if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_ADDR) begin
      automatic logic [9:0] field = 10'(case_table_address);
      if (apb_bus.pstrb[0]) field[7:0] = apb_bus.pwdata[7:0];
      if (apb_bus.pstrb[1]) field[9:8] = apb_bus.pwdata[9:8];
      case_table_address = field;
    end
    if (apb_bus.paddr == REG_TBL_DATA) begin
      if (apb_bus.pwrite) case_mirror.write_data(1 - table_mirror.active, case_table_address, apb_bus.pwdata);
      case_table_address = (case_table_address + 1) % 1024;
    end
    if (apb_bus.pwrite && apb_bus.paddr == TIER_REG_CTRL && tier_attached && model_on && case_checker != null)
      case_checker.tier_ctrl(apb_bus.pwdata, apb_bus.pstrb);
  end
end

// An accepted swap flips the base mirror's active bank in the clock edge of the CTRL write
always @(negedge clk) begin
  if (!rst_n) tier_active_before = 0;
  else if (table_mirror.active != tier_active_before) begin
    case_mirror.swap();
    tier_active_before = table_mirror.active;
  end
end
`endif

always @(posedge clk) begin
  if (rst_n && u_dut.dd.valid && u_dut.dd.ready) begin
    automatic int k = int'(u_dut.dd.sample.tier);
    automatic longint unsigned index = u_dut.dd.sample.block_index;
    if (k <= CASE_TIERS) begin
      if (!tier_dd_count[k].exists(index)) begin
        tier_dd_count[k][index] = 0;
        tier_dd_flagged[k][index] = 0;
        tier_dd_fault[k][index] = 0;
        tier_group0_flagged[k][index] = 0;
      end
      tier_dd_count[k][index]++;
      if (u_dut.dd.sample.flag) tier_dd_flagged[k][index]++;
      if (u_dut.dd.sample.fault) tier_dd_fault[k][index]++;
      if (u_dut.dd.sample.flag && u_dut.dd.sample.fault && int'(u_dut.dd.sample.dm) < FINE_PER_COARSE)
        tier_group0_flagged[k][index]++;
    end
  end
end

// Tier time-major bursts: AW, W beats with their WSTRB, and the write response
typedef struct {
  int id;
  longint unsigned addr;
  int beats;
  int tier;
} tier_aw_t;

tier_aw_t tier_aw_queue[$];
logic [AXI_DATA_W-1:0] tier_w_data[$];
logic [AXI_STRB_W-1:0] tier_w_strobe[$];
tier_aw_t tier_done_aw[int];
logic [AXI_DATA_W-1:0] tier_done_data[int][$];
logic [AXI_STRB_W-1:0] tier_done_strobe[int][$];
int tier_partial_beats[CASE_TIERS];
int tier_write_errors[CASE_TIERS];

function automatic int tier_tm_ring_of(longint unsigned addr);
  for (int k = 0; k < CASE_TIERS; k++)
  if (case_tm_tiles[k] > 0 && addr >= case_tm_base[k] &&
        addr < case_tm_base[k] + longint'(case_tm_tiles[k]) * NUM_CHANNELS * BEAT_BYTES)
    return k + 1;
  return 0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    tier_aw_queue.delete();
    tier_w_data.delete();
    tier_w_strobe.delete();
    tier_done_aw.delete();
    tier_done_data.delete();
    tier_done_strobe.delete();
  end else begin
    if (m_axi_awvalid && m_axi_awready) begin
      automatic tier_aw_t aw;
      aw.id = int'(m_axi_awid);
      aw.addr = m_axi_awaddr;
      aw.beats = int'(m_axi_awlen) + 1;
      aw.tier = tier_attached ? tier_tm_ring_of(m_axi_awaddr) : 0;
      tier_aw_queue.push_back(aw);
`ifndef CHL_NO_MODEL
      if (aw.tier != 0 && model_on && case_checker != null) case_checker.tm_burst(aw.tier, aw.addr, aw.beats);
`endif
    end
    if (m_axi_wvalid && m_axi_wready) begin
      tier_w_data.push_back(m_axi_wdata);
      tier_w_strobe.push_back(m_axi_wstrb);
    end
    while (tier_aw_queue.size() > 0 && tier_w_data.size() >= tier_aw_queue[0].beats) begin
      automatic tier_aw_t aw = tier_aw_queue.pop_front();
      if (aw.tier != 0) begin
        tier_done_aw[aw.id] = aw;
        tier_done_data[aw.id] = {};
        tier_done_strobe[aw.id] = {};
      end
      for (int b = 0; b < aw.beats; b++) begin
        automatic logic [AXI_DATA_W-1:0] data = tier_w_data.pop_front();
        automatic logic [AXI_STRB_W-1:0] strobe = tier_w_strobe.pop_front();
        if (aw.tier != 0) begin
          tier_done_data[aw.id].push_back(data);
          tier_done_strobe[aw.id].push_back(strobe);
          if (!(&strobe)) tier_partial_beats[aw.tier-1]++;
        end
      end
    end
    if (m_axi_bvalid && m_axi_bready && tier_done_aw.exists(int'(m_axi_bid))) begin
      automatic tier_aw_t aw = tier_done_aw[int'(m_axi_bid)];
      if (m_axi_bresp != 2'b00) tier_write_errors[aw.tier-1]++;
`ifndef CHL_NO_MODEL
      if (model_on && case_checker != null)
        foreach (tier_done_data[aw.id][b])
        case_checker.tm_write(aw.tier, aw.addr + BEAT_BYTES * b, tier_done_data[aw.id][b], tier_done_strobe[aw.id][b],
                              m_axi_bresp != 2'b00);
`endif
      tier_done_aw.delete(aw.id);
      tier_done_data.delete(aw.id);
      tier_done_strobe.delete(aw.id);
    end
  end
end

// Read TIER_CTRL.ACTIVE until it shows the enables, within a block
task automatic tier_expect_active(int enables, string what);
  bit [31:0] value;
  bit seen = 0;
  for (int i = 0; i < 200 && !seen; i++) begin
    host.read_ok(TIER_REG_CTRL, value);
    seen = (value[10:8] == 3'(enables));
    if (!seen) repeat (200) @(posedge clk);
  end
  check(seen, $sformatf("%s: TIER_CTRL.ACTIVE 0x%0h, expected 0x%0h", what, value[10:8], enables));
endtask

// The tier counters against the model's, and BLOCKS against the passes that the test expects
task automatic tier_check_counters(int passes[CASE_TIERS]);
  bit [31:0] value;
  for (int k = 1; k <= CASE_TIERS; k++) begin
    for (int n = 0; n < TIER_COUNTERS_EACH; n++) begin
      host.read_ok(TIER_REG_COUNT + 16'(TIER_REG_STRIDE * (k - 1) + 4 * n), value);
`ifndef CHL_NO_MODEL
      if (model != null && case_checker != null)
        check(value == 32'(case_checker.counter(k, n)), $sformatf(
              "tier %0d counter %0d: model %0d, seen %0d", k, n, case_checker.counter(k, n), value));
`endif
      if (n == 4 && passes[k-1] >= 0)
        check(value == passes[k-1], $sformatf("tier %0d BLOCKS: %0d passes expected, %0d counted", k, passes[k-1], value
              ));
    end
  end
endtask

// Record checks count as the run's own, or in a preview as the model's prediction only
bit tier_previewing;
int tier_preview_checks;
int tier_preview_errors;

function automatic void tier_expect(bit ok, string what);
  if (!tier_previewing) begin
    check(ok, what);
    return;
  end
  tier_preview_checks++;
  if (!ok) begin
    tier_preview_errors++;
    $display("preview: [%0d] %s", cycle, what);
  end
endfunction

// Whether a record is a candidate of a pulse: its tier, DM and peak within the pulse's reach
function automatic bit tier_record_matches(cand_record_t record, tier_pulse_t pulse, int tier);
  int factor = tier_factor_of(tier);
  int width = pulse.width;
  int max_sweep = (tier == 0) ? tables.max_delay(NUM_DMS - 1) : tier_sweep(tier, TIER_TRIALS - 1);
  int trials = (tier == 0) ? NUM_DMS : TIER_TRIALS;
  int tolerance = 2 + (width / factor) * (trials - 1) / (2 * max_sweep);
  int home = pulse.trial;
  if (record.flags[CAND_FLAG_VETO] || int'(record.flags[6:TIER_FLAG_LOW]) != tier) return 0;

  // A boundary pulse is the top trial of one tier and trial 0 of the next
  if (pulse.tier != tier) begin
    if (tier == pulse.tier - 1) home = tier_global(tier, (tier == 0) ? NUM_DMS - 1 : TIER_TRIALS - 1);
    else if (tier == pulse.tier + 1) home = tier_global(tier, 0);
    else return 0;
  end
  return int'(record.dm) >= home - tolerance && int'(record.dm) <= home + tolerance &&
      record.peak_index + width + factor >= pulse.index && record.peak_index <= pulse.index + 2 * width + factor;
endfunction

// The tier record fields that the specification fixes: peak at the last base spectrum of a tier sample, width in
// tier samples, hit times in base spectra and the trials of the record's own tier
function automatic void tier_check_record_fields(cand_record_t record);
  int tier = int'(record.flags[6:TIER_FLAG_LOW]);
  int factor = tier_factor_of(tier);
  int low = tier_global(tier, 0);
  int high = tier_global(tier, (tier == 0) ? NUM_DMS - 1 : TIER_TRIALS - 1);

  // Take the hit times through an int, because Verilator prints a signed field of the record with the field
  // beside it as its upper bits
  int time_low = int'($signed(record.time_low));
  int time_high = int'($signed(record.time_high));
  if (record.flags[CAND_FLAG_VETO]) begin
    tier_expect(
        record.peak_index % BLOCK_SPECTRA == 0, $sformatf(
        "veto record %0d of tier %0d: peak %0d not a block start", record.sequence_number, tier, record.peak_index));
    return;
  end
  tier_expect(record.peak_index % factor == factor - 1, $sformatf(
              "record %0d of tier %0d: peak %0d is not the last spectrum of a tier sample",
              record.sequence_number,
              tier,
              record.peak_index
              ));
  tier_expect(record.width >= 1 && record.width <= 64, $sformatf(
              "record %0d of tier %0d: width %0d", record.sequence_number, tier, record.width));
  tier_expect(
      int'(record.dm) >= low && int'(record.dm) <= high && int'(record.dm_low) >= low && int'(record.dm_high) <= high &&
            record.dm_low <= record.dm && record.dm <= record.dm_high,
      $sformatf(
      "record %0d of tier %0d: trials %0d (%0d to %0d) outside %0d to %0d",
      record.sequence_number,
      tier,
      record.dm,
      record.dm_low,
      record.dm_high,
      low,
      high
      ));
  tier_expect(time_low % factor == 0 && time_high % factor == 0 && time_low <= 0 && time_high >= 0, $sformatf(
              "record %0d of tier %0d: hit times %0d and %0d not in base spectra around the peak",
              record.sequence_number,
              tier,
              time_low,
              time_high
              ));
endfunction

// Every pulse found in its own tier (a boundary pulse in either tier), each once where the test asks, every
// record's fields, and no candidate far from every pulse
task automatic tier_check_records(logic [255:0] records[$], output int tier_records[CASE_TIERS + 1]);
  cand_record_t record;

  foreach (tier_records[k]) tier_records[k] = 0;
  foreach (records[r]) begin
    bit explained = 0;
    int time_low;
    int time_high;
    record = cand_record_t'(records[r]);
    time_low = int'($signed(record.time_low));
    time_high = int'($signed(record.time_high));
    tier_check_record_fields(record);
    if (!record.flags[CAND_FLAG_VETO]) tier_records[int'(record.flags[6:TIER_FLAG_LOW])]++;
    foreach (tier_pulses[p]) begin
      longint distance = longint'(record.peak_index) - longint'(tier_pulses[p].index);
      if (distance > -2 * BLOCK_SPECTRA && distance < 2 * BLOCK_SPECTRA) explained = 1;
    end
    if (!record.flags[CAND_FLAG_VETO])
      tier_expect(explained, $sformatf(
                  "record %0d of tier %0d (peak %0d, trial %0d, S/N %0.2f) lies near no pulse",
                  record.sequence_number,
                  record.flags[6:TIER_FLAG_LOW],
                  record.peak_index,
                  record.dm,
                  real'(record.snr) / 256.0
                  ));
    $display(
        "tb: record %0d: tier %0d, peak %0d, trial %0d, width %0d, flags 0x%02h, S/N %0.2f, %0d hits, trials %0d to %0d, times %0d to %0d",
        record.sequence_number, record.flags[6:TIER_FLAG_LOW], record.peak_index, record.dm, record.width,
        record.flags, real'(record.snr) / 256.0, record.hits, record.dm_low, record.dm_high, time_low, time_high);
  end

  foreach (tier_pulses[p]) begin
    int found = 0;
    int found_next = 0;
    tier_pulse_t pulse = tier_pulses[p];
    foreach (records[r]) begin
      record = cand_record_t'(records[r]);
      if (tier_record_matches(record, pulse, pulse.tier)) found++;
      if (pulse.boundary && tier_record_matches(record, pulse, pulse.tier - 1)) found_next++;
    end
    if (pulse.absent) begin
      $display("tb: tier %0d pulse at %0d, trial %0d, is left out of the detection checks", pulse.tier, pulse.index,
               pulse.trial);
      continue;
    end
    if (pulse.boundary)
      tier_expect(found + found_next > 0, $sformatf(
                  "no record in tier %0d or %0d for the boundary pulse at %0d, trial %0d",
                  pulse.tier - 1,
                  pulse.tier,
                  pulse.index,
                  pulse.trial
                  ));
    else
      tier_expect(found > 0, $sformatf(
                  "no record in tier %0d for the pulse at %0d, trial %0d, width %0d",
                  pulse.tier,
                  pulse.index,
                  pulse.trial,
                  pulse.width
                  ));
    if (pulse.once)
      tier_expect(found <= 1, $sformatf(
                  "%0d records in tier %0d for the pulse at %0d, trial %0d, expected one",
                  found,
                  pulse.tier,
                  pulse.index,
                  pulse.trial
                  ));
    $display("tb: tier %0d pulse at %0d, trial %0d: %0d records in its tier%s", pulse.tier, pulse.index, pulse.trial,
             found, pulse.boundary ? $sformatf(", %0d in the tier below", found_next) : "");
  end
endtask

// Disable, drain and take the model's results
task automatic tier_finish(int passes[CASE_TIERS]);
  int tier_records[CASE_TIERS + 1];
  stop_stream();
  tier_check_run(passes);
  tier_check_records(records_seen, tier_records);
  tier_preview();
  tier_close();
endtask

// Overflow, tier partial beats and the tier counters of a drained run
task automatic tier_check_run(int passes[CASE_TIERS]);
  expect_counter(EV_OVERFLOW, 0);
  for (int k = 0; k < CASE_TIERS; k++)
    $display(
        "[%0d] tb: tier %0d: %0d partial beats, %0d failed bursts, %0d samples",
        cycle,
        k + 1,
        tier_partial_beats[k],
        tier_write_errors[k],
        tier_samples(
            k + 1
        )
    );
  for (int k = 0; k < CASE_TIERS; k++)
    if (tier_enables != 0 || passes[k] > 0)
      check(passes[k] <= 0 || tier_partial_beats[k] > 0, $sformatf("tier %0d wrote no partial beat", k + 1));
  tier_check_counters(passes);
endtask

// Every trigger against its record, then the model's final check of records and triggers
task automatic tier_close();
  check(triggers_seen == records_seen.size(), $sformatf(
        "%0d triggers for %0d records", triggers_seen, records_seen.size()));
  detach_model(1);
  tier_attached = 0;
`ifndef CHL_NO_MODEL
  case_checker = null;
`endif
endtask

// With +tier_preview, run every tier pass that the design did not take through the model and check the
// records that the model predicts, counted apart from the run's own checks. It shows whether the stimulus
// gives the records that the test expects before the design has the tiers, and never makes a run pass.
task automatic tier_preview();
`ifndef CHL_NO_MODEL
  logic [255:0] predicted[$];
  int tier_records[CASE_TIERS + 1];
  longint unsigned first_sequence;
  if (!$test$plusargs("tier_preview") || model == null || case_checker == null) return;
  first_sequence = model.next_sequence;
  for (int k = 0; k < CASE_TIERS; k++) begin
    while (case_checker.stage1_passes[k].size() > 0) case_checker.start_stage1(k);
    while (case_checker.stage2_passes[k].size() > 0) case_checker.start_stage2(k);
  end
  for (longint unsigned n = 0; n < model.next_sequence; n++)
  if (model.expected_record.exists(n)) predicted.push_back(model.expected_record[n]);
  $display("preview: %0d records predicted by the model", predicted.size());

  // Take the predicted tier records back out, so that the model does not wait for them in the ring
  for (longint unsigned n = first_sequence; n < model.next_sequence; n++) begin
    model.expected_record.delete(n);
    model.records_expected--;
  end
  model.next_sequence = first_sequence;
  tier_previewing = 1;
  tier_check_records(predicted, tier_records);
  tier_previewing = 0;
  for (int k = 1; k <= CASE_TIERS; k++)
  $display(
      "preview: tier %0d: %0d passes, %0d hits, %0d records",
      k,
      case_checker.counter(
          k, 4
      ),
      case_checker.counter(
          k, 0
      ),
      case_checker.counter(
          k, 3
      )
  );
  $display("preview: %0d checks, %0d failed (not counted in the run's result)", tier_preview_checks,
           tier_preview_errors);
`endif
endtask

function automatic int tier_samples(int tier);
  int total = 0;
  foreach (tier_dd_count[tier][index]) total += tier_dd_count[tier][index];
  return total;
endfunction

// Tier passes seen on dd for a block, with the length that every pass must have
function automatic bit tier_pass_seen(int tier, longint unsigned index);
  return tier_dd_count[tier].exists(index) &&
      tier_dd_count[tier][index] == TIER_TRIALS * (TIER_LEAD_IN + BLOCK_SPECTRA / tier_factor_of(tier));
endfunction

// Pulses at the low, middle and top trial of each tier, one at the handover from tier 1 to tier 2, a base pulse
// carried over the tier passes, and one pulse per tier just before a restart in the middle of a block
localparam int TIER_RESTART_BLOCK = 27;
localparam int TIER_RESTART_OFFSET = 240;
localparam int TIER_JUMP_BLOCKS = 16;

task automatic test_tier_dms();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS];
  int trials[3] = '{1, TIER_TRIALS / 2, TIER_TRIALS - 2};
  longint unsigned restart_point = TIER_RESTART_BLOCK * BLOCK_SPECTRA + TIER_RESTART_OFFSET;
  longint unsigned jump = (TIER_RESTART_BLOCK + TIER_JUMP_BLOCKS) * BLOCK_SPECTRA;

  tier_prepare(tiles);
  apply_reset(8);
  tier_configure(7);

  // Tier k has valid statistics from its third super-block, block 2 D on
  foreach (trials[i]) begin
    tier_add_pulse(1, trials[i], (8 + 2 * i) * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);
    tier_add_pulse(2, trials[i], (16 + 2 * i) * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);
    tier_add_pulse(3, trials[i], (24 + i) * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER3_SNR);
  end
  tier_add_pulse(2, 0, 14 * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR, 1);

  // Trial 0 of tier 1, the top of the base, after the last tier-1 pulse of the run's first half
  tier_add_pulse(1, 0, 13 * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR, 1);

  // A base pulse at a block end, carried over the tier passes into the next block
  tier_add_pulse(0, 3 * NUM_DMS / 8, 10 * BLOCK_SPECTRA - 6, 8, TIER_SNR, 0, 1);

  // Pulses that end just before the restart, each carried into the new stream
  tier_add_pulse(1, 20, restart_point - 16, TIER_WIDTH, TIER_SNR, 0, 1);
  tier_add_pulse(2, 20, restart_point - 24, TIER_WIDTH, TIER_SNR, 0, 1);
  tier_add_pulse(3, 20, restart_point - 40, TIER_WIDTH, TIER_SNR, 0, 1);

  tier_start_stream();
  source.run(0, int'(restart_point));
  tier_expect_active(7, "all tiers enabled");
  $display("[%0d] tb: jump from spectrum %0d to %0d", cycle, restart_point, jump);
  source.run(jump, 2 * BLOCK_SPECTRA);

  // Every tier searches each block of both streams, the cut block included
  foreach (passes[k]) passes[k] = TIER_RESTART_BLOCK + 1 + 2;
  tier_finish(passes);
  expect_counter(EV_RESYNC, 1);
  for (int k = 1; k <= CASE_TIERS; k++)
    check(tier_pass_seen(k, jump), $sformatf("tier %0d pass of the first block after the restart not seen whole", k));
endtask

// A gap just under RESYNC_LIMIT with the smallest tier rings, then pulses that straddle a block boundary where
// each tier's time-major ring wraps
task automatic test_tier_wrap();
  int tiles[CASE_TIERS];
  int passes[CASE_TIERS];
  int wrap_block[CASE_TIERS] = '{12, 20, 24};
  longint unsigned gap_first = 2 * BLOCK_SPECTRA + 8;
  int gap_length = 1000;
  bit slverr;
  bit [31:0] value;

  // The smallest rings with the stream tests' base ring of TM_TILES 32, and one of 24 tiles for tier 3, so that
  // each ring wraps at a block start where its tier has valid statistics
  foreach (tiles[k]) tiles[k] = 16 + (8 / tier_factor_of(k + 1)) * (32 / 8 - 2);
  tiles[2] = 24;
  tier_prepare(tiles);
  check(settings.tm_tiles == 32, $sformatf("TM_TILES %0d, the tier rings assume 32", settings.tm_tiles));

  // The pacing clock releases the gap's fills in time, as in gap
  settings.spectrum_period = source.period + source.period / 16;
  apply_reset(8);
  tier_configure(7);

  // Wraps at tier tiles 2 x 24 (block 12), 2 x 20 (block 20) and 24 (block 24)
  source.add_gap(gap_first, gap_length);
  for (int k = 1; k <= CASE_TIERS; k++)
    tier_add_pulse(k, 40, wrap_block[k-1] * BLOCK_SPECTRA - TIER_WIDTH * tier_factor_of(k) / 2, TIER_WIDTH, TIER_SNR);

  tier_start_stream();
  fork
    source.run(0, 26 * BLOCK_SPECTRA);
    begin
      // Ring registers are refused while the stream runs
      repeat (20_000) @(posedge clk);
      host.write(TIER_REG_RINGS + 8, 99, slverr);
      check(slverr, "TIER1_TM_TILES written while running without PSLVERR");
      host.read_ok(TIER_REG_RINGS + 8, value);
      check(value == tiles[0], $sformatf("TIER1_TM_TILES %0d after a refused write, expected %0d", value, tiles[0]));
    end
  join
  foreach (passes[k]) passes[k] = 26;
  tier_finish(passes);
  expect_counter(EV_RESYNC, 0);
  check(source.gap_first.size() == 1, "gap not placed");
endtask

// Tier enables, a swap of tier tables and a reset while the stream runs
task automatic test_tier_live();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS];
  bit slverr;
  bit [31:0] value;

  tier_prepare(tiles);
  apply_reset(8);

  // A tier table access to a base-only table is refused
  host.write_ok(REG_TBL_SEL, TBL_K1 | (1 << 4));
  host.write(REG_TBL_DATA, 1, slverr);
  check(slverr, "TBL_DATA write to table 1 with TBL_SEL.TIER 1 completed without PSLVERR");
  host.read(REG_TBL_DATA, value, slverr);
  check(slverr, "TBL_DATA read of table 1 with TBL_SEL.TIER 1 completed without PSLVERR");
  host.write_ok(REG_TBL_SEL, 0);

  tier_configure(3);
  tier_add_pulse(1, 24, 8 * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);

  // A tier-1 pulse at the end of block 10, carried out of the tier's last pass before it is disabled
  tier_add_pulse(1, 44, 11 * BLOCK_SPECTRA - 10, TIER_WIDTH, TIER_SNR);
  tier_add_pulse(2, 24, 13 * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);
  tier_start_stream();
  fork
    source.run(0, 15 * BLOCK_SPECTRA);
    begin
      // Tier 3 enabled for block 1 only, then from block 4
      tier_wait_spectrum(128);
      tier_write_ctrl(7);
      tier_wait_spectrum(BLOCK_SPECTRA + 64);
      tier_expect_active(7, "tier 3 enabled for one block");
      tier_wait_spectrum(BLOCK_SPECTRA + 128);
      tier_write_ctrl(3);
      tier_wait_spectrum(2 * BLOCK_SPECTRA + 64);
      tier_expect_active(3, "tier 3 cleared after one block");
      tier_wait_spectrum(3 * BLOCK_SPECTRA + 128);
      tier_write_ctrl(7);
      tier_wait_spectrum(4 * BLOCK_SPECTRA + 64);
      tier_expect_active(7, "tier 3 enabled");

      // Tier 2 cleared and set again between two block starts stays enabled
      tier_wait_spectrum(5 * BLOCK_SPECTRA + 100);
      tier_write_ctrl(5);
      tier_write_ctrl(7);

      // A swap of tier tables: tier 1 thresholds, tier 2 DMF and tier 3 DMC written again
      tier_wait_spectrum(9 * BLOCK_SPECTRA + 128);
      for (int w = 0; w < TIER_THRESHOLDS; w++) tier_thresh[0][w] = tier_thresh[0][w] + 64;
      tier_load_table(1, TBL_THRESH);
      tier_load_table(2, TBL_DMF);
      tier_load_table(3, TBL_DMC);
      host.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_SWAP);
      $display("[%0d] tb: tier table swap requested", cycle);

      // Tier 1 off from block 11 while it carries the cluster of the pulse at the end of block 10, on from 13
      tier_wait_spectrum(10 * BLOCK_SPECTRA + 128);
      tier_write_ctrl(6);
      tier_wait_spectrum(11 * BLOCK_SPECTRA + 64);
      tier_expect_active(6, "tier 1 disabled");
      tier_wait_spectrum(12 * BLOCK_SPECTRA + 128);
      tier_write_ctrl(7);
      tier_wait_spectrum(13 * BLOCK_SPECTRA + 64);
      tier_expect_active(7, "tier 1 enabled again");
    end
  join

  // Tier 1 misses blocks 11 and 12, tier 3 blocks 0, 2 and 3. The carried cluster of the pulse at the end of block 10
  // is dropped, so that pulse may give a record only within block 10.
  passes = '{13, 15, 12};
  tier_pulses[1].absent = 1;
  tier_finish(passes);
  foreach (records_seen[r]) begin
    cand_record_t record = cand_record_t'(records_seen[r]);
    check(!tier_record_matches(record, tier_pulses[1], 1) || record.peak_index < 11 * BLOCK_SPECTRA, $sformatf(
          "record %0d released from the tier-1 context dropped at the disable", record.sequence_number));
  end
  check(tier_pass_seen(1, 10 * BLOCK_SPECTRA) && !tier_dd_count[1].exists(11 * BLOCK_SPECTRA
        ) && !tier_dd_count[1].exists(12 * BLOCK_SPECTRA) && tier_pass_seen(1, 13 * BLOCK_SPECTRA),
        "tier 1 passes around its disable");
  check(!tier_dd_count[3].exists(0) && tier_pass_seen(3, BLOCK_SPECTRA) && !tier_dd_count[3].exists(2 * BLOCK_SPECTRA
        ) && !tier_dd_count[3].exists(3 * BLOCK_SPECTRA) && tier_pass_seen(3, 4 * BLOCK_SPECTRA),
        "tier 3 passes around its one-block enable and its enable");

  // Reset in mid-traffic with every tier on, then a new run without pulses gives no record
  tier_reset_run();
endtask

task automatic tier_wait_spectrum(longint unsigned index);
  while (source.next_index < index) @(posedge clk);
endtask

task automatic tier_reset_run();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS] = '{4, 4, 4};
  longint unsigned first = 64'h2_0000;

  source = new(source_bus, tables, longint'(seed) * 19 + 7);
  tier_prepare(tiles);
  apply_reset(8);
  tier_configure(7);
  records_seen.delete();
  triggers_seen = 0;
  tier_start_stream();
  fork
    source.run(0, 4 * BLOCK_SPECTRA);
  join_none
  while (source.next_index < 2 * BLOCK_SPECTRA + 100) @(posedge clk);
  $display("[%0d] tb: reset in mid-traffic at spectrum %0d with tiers on", cycle, source.next_index);
  host.stop = 1;
  while (host.busy) @(posedge clk);
  detach_model(0);
  tier_attached = 0;
`ifndef CHL_NO_MODEL
  case_checker = null;
`endif
  source.abort = 1;
  apply_reset(8);
  repeat (300) @(posedge clk);
  while (source_bus.tvalid) @(posedge clk);

  // A fresh run, four blocks of noise
  source = new(source_bus, tables, longint'(seed) * 17 + 9);
  source.period = TIER_PERIOD;
`ifndef CHL_NO_MODEL
  if (dump != null) source.dump = dump;
`endif
  records_seen.delete();
  triggers_seen = 0;
  tier_pulses.delete();
  tier_configure(7);
  tier_start_stream();
  source.run(first, 4 * BLOCK_SPECTRA);
  tier_finish(passes);
  check(records_seen.size() == 0, $sformatf("%0d records in a run without pulses after reset", records_seen.size()));
endtask

// SLVERR on a tier stage-2 window read, on a partial write of a tier-3 tile and on a tier-1 stage-1 write
localparam int TIER_SLVERR_BLOCK = 8;
localparam int TIER_SLVERR_BLOCKS = 14;

task automatic test_tier_slverr();
  int tiles[CASE_TIERS] = '{40, 28, 22};
  int passes[CASE_TIERS];
  chl_error_range window_read = new();
  chl_error_range partial_write = new();
  chl_error_range s1_write = new();
  longint unsigned target = TIER_SLVERR_BLOCK * BLOCK_SPECTRA;
  longint unsigned stream_bytes;
  int group0_samples = FINE_PER_COARSE * (TIER_LEAD_IN + BLOCK_SPECTRA / 2);
  bit [31:0] faults;

  tier_prepare(tiles);
  settings.irq_enable = settings.irq_enable | (1 << IRQ_FAULT);
  apply_reset(8);
  tier_configure(7);
  stream_bytes = longint'(512) * case_s1_blocks[0];

  // A pulse in tier 1's coarse group 0 in the block whose group-0 window read fails, and one four blocks later,
  // after a super-block whose statistics that read does not touch
  tier_add_pulse(1, 6, target + 128, TIER_WIDTH, TIER_SNR);
  tier_add_pulse(1, 6, target + 4 * BLOCK_SPECTRA + 128, TIER_WIDTH, TIER_SNR);

  // Tier 1's group-0 streams, armed once the base pass of the target block starts on dd
  window_read.low = case_s1_base[0];
  window_read.high = case_s1_base[0] + longint'(NUM_SUBBANDS) * stream_bytes - 1;
  window_read.reads = 1;
  window_read.remaining = 1;
  window_read.after = 64'hFFFF_FFFF_FFFF;
  u_mem.error_ranges.push_back(window_read);

  // One write burst of tier 3's ring, armed in block 5
  partial_write.low = case_tm_base[2];
  partial_write.high = case_tm_base[2] + longint'(case_tm_tiles[2]) * NUM_CHANNELS * BEAT_BYTES - 1;
  partial_write.writes = 1;
  partial_write.remaining = 1;
  partial_write.after = 64'hFFFF_FFFF_FFFF;
  u_mem.error_ranges.push_back(partial_write);

  // The tier-1 stage-1 write of block 7, the second pass of slot 3, in stream 8 (coarse group 1, subband 0):
  // positions 896 to 1023 are beats 56 to 63 of the stream
  s1_write.low = case_s1_base[0] + 8 * stream_bytes + 56 * BEAT_BYTES;
  s1_write.high = case_s1_base[0] + 8 * stream_bytes + 64 * BEAT_BYTES - 1;
  s1_write.writes = 1;
  s1_write.remaining = 1;
  s1_write.after = 0;
  u_mem.error_ranges.push_back(s1_write);

  tier_start_stream();
  fork
    source.run(0, TIER_SLVERR_BLOCKS * BLOCK_SPECTRA);
    begin
      tier_wait_spectrum(5 * BLOCK_SPECTRA + 40);
      partial_write.after = u_mem.cycle;
      while (!tier_dd_count[0].exists(target)) @(posedge clk);
      window_read.after = u_mem.cycle;
      $display("[%0d] tb: tier-1 window read error armed at the base pass of block %0d", cycle, TIER_SLVERR_BLOCK);
    end
  join

  // The pulse of the failed block must give no record
  foreach (passes[k]) passes[k] = TIER_SLVERR_BLOCKS;
  tier_pulses[0].absent = 1;
  tier_finish(passes);
  $display("[%0d] tb: %0d read error beats, %0d failed write bursts", cycle, u_mem.read_error_beats,
           u_mem.write_error_bursts);
  check(window_read.remaining == 0 && u_mem.read_error_beats > 0, "the tier-1 window read error was never taken");
  check(partial_write.remaining == 0 && tier_write_errors[2] == 1, $sformatf(
        "%0d failed tier-3 ring bursts, expected 1", tier_write_errors[2]));
  check(s1_write.remaining == 0, "the tier-1 stage-1 write error was never taken");
  check(tier_group0_flagged[1].exists(target) && tier_group0_flagged[1][target] == group0_samples, $sformatf(
        "tier-1 pass of block %0d: %0d samples of coarse group 0 flagged with the fault bit, expected all %0d",
        TIER_SLVERR_BLOCK,
        tier_group0_flagged[1].exists(
            target
        ) ? tier_group0_flagged[1][target] : 0,
        group0_samples
        ));
  host.read_ok(REG_FAULTS, faults);
  check(faults[FAULT_RRESP] && faults[FAULT_BRESP], $sformatf("FAULTS 0x%08h, RRESP and BRESP expected", faults));
  expect_counter(EV_RRESP_ERROR, u_mem.read_error_beats);
  expect_counter(EV_BRESP_ERROR, u_mem.write_error_bursts);
  foreach (records_seen[r]) begin
    cand_record_t record = cand_record_t'(records_seen[r]);
    check(!tier_record_matches(record, tier_pulses[0], 1), $sformatf(
          "record %0d of tier 1 for the pulse whose window read failed (peak %0d)",
          record.sequence_number,
          record.peak_index
          ));
  end
endtask

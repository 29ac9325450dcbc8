// Downsampling tier tests

localparam bit [15:0] REG_TIER_CTRL = 16'h08C;
localparam bit [15:0] REG_TIER_RINGS = 16'h090;
localparam int TIER_RING_STRIDE = 'h18;
localparam int TIER_RING_REGS = 6;
localparam longint unsigned TIER_TM_REGION = 64'hC0_0000_0000;
localparam longint unsigned TIER_S1_REGION = 64'hE0_0000_0000;
localparam longint unsigned TIER_REGION_STRIDE = 64'h1_0000_0000;
localparam string TIER_BASE_TABLES = "dv/tests/cases/tables_reduced.txt";
localparam string TIER_TABLES = "dv/tests/cases/tables_tiers_reduced.txt";

// Tier rings, enables and tier checker of the run, shared by every tier test
localparam int CASE_TIERS = 3;
longint unsigned case_tm_base[CASE_TIERS];
int case_tm_tiles[CASE_TIERS];
longint unsigned case_s1_base[CASE_TIERS];
int case_s1_blocks[CASE_TIERS];
int tier_enables;
bit tier_attached;

`ifndef CHL_NO_MODEL
chl_tier_mirror case_mirror;
chl_tier_checker case_checker;
chl_tier_tables tier_file_tables[CASE_TIERS];
`endif

// Program the tier rings at the smallest sizes that the time-major ring allows, and the tier tables
task automatic configure_tiers();
  for (int k = 0; k < CASE_TIERS; k++) begin
    int factor = 2 << k;
    case_tm_base[k] = TIER_TM_REGION + TIER_REGION_STRIDE * k;
    case_s1_base[k] = TIER_S1_REGION + TIER_REGION_STRIDE * k;
    case_tm_tiles[k] = 16 + (8 / factor) * (settings.tm_tiles / 8 - 2);
    case_s1_blocks[k] = S1_MIN_RING_BLOCKS;
    $display("[%0d] tb: tier %0d rings at 0x%0h (%0d tiles) and 0x%0h (%0d slots)", cycle, k + 1, case_tm_base[k],
             case_tm_tiles[k], case_s1_base[k], case_s1_blocks[k]);
  end
  tier_program_rings();
  for (int k = 0; k < CASE_TIERS; k++) begin
    bit [15:0] base = REG_TIER_RINGS + 16'(TIER_RING_STRIDE * k);
    for (int r = 0; r < TIER_RING_REGS; r++) begin
      bit [31:0] value;
      host.read_ok(base + 16'(4 * r), value);
    end
  end

`ifndef CHL_NO_MODEL
  // Load the tier tables into the inactive bank before the swap of configure
  for (int k = 0; k < CASE_TIERS; k++) tier_file_tables[k] = new(k + 1, NUM_COARSE);
  check(load_tier_tables(TIER_TABLES, tier_file_tables) > 0, $sformatf("cannot read the tier tables %s", TIER_TABLES));
  foreach (tier_file_tables[k]) begin
    int tables_of_tier[3] = '{TBL_DMC, TBL_DMF, TBL_THRESH};
    foreach (tables_of_tier[t]) begin
      host.write_ok(REG_TBL_SEL, tables_of_tier[t] | ((k + 1) << 4));
      host.write_ok(REG_TBL_ADDR, 0);
      case (tables_of_tier[t])
        TBL_DMC: foreach (tier_file_tables[k].dmc[i]) host.write_ok(REG_TBL_DATA, tier_file_tables[k].dmc[i]);
        TBL_DMF: foreach (tier_file_tables[k].dmf[i]) host.write_ok(REG_TBL_DATA, tier_file_tables[k].dmf[i]);
        default: foreach (tier_file_tables[k].thresh[i]) host.write_ok(REG_TBL_DATA, tier_file_tables[k].thresh[i]);
      endcase
    end
  end
  host.write_ok(REG_TBL_SEL, 0);
  $display("[%0d] tb: tier tables loaded from %s", cycle, TIER_TABLES);
`endif
endtask

// Add a pulse at a tier trial, with the delays of the tier's tables in base spectra
task automatic add_tier_pulse(int tier, int trial, longint unsigned index, int width, real snr);
`ifndef CHL_NO_MODEL
  chl_pulse pulse = new();
  chl_tier_tables tier_tables = tier_file_tables[tier-1];
  int factor = 1 << tier;

  pulse.index_lowest = index;
  pulse.dm = tier_first_dm(NUM_COARSE, tier) + trial;
  pulse.width = width;
  pulse.amplitude = snr * source.sigma[0] / $sqrt(real'(NUM_CHANNELS * width));
  pulse.delays = new[NUM_CHANNELS];
  foreach (pulse.delays[c])
    pulse.delays[c] = factor * (tier_tables.delta1(model_cfg, c, trial / FINE_PER_COARSE) +
                                tier_tables.delta2(model_cfg, c / SUBBAND_CHANNELS, trial));
  source.pulses.push_back(pulse);
  $display("tb: tier %0d pulse at %0d, trial %0d (global %0d), width %0d, sweep %0d, S/N %0.1f", tier, index, trial,
           pulse.dm, width, pulse.delays[NUM_CHANNELS-1], snr);
`endif
endtask

// Write the enables, attach the base model and the tier checker, then enable the stream
task automatic start_tier_stream(int enables);
  tier_write_ctrl(enables);
  host.expect_read(REG_TIER_CTRL, 32'(enables), 32'h7);
  tier_attach_checker();
  start_stream_attached();
endtask

// Compare the base counters that a tier run feeds with the model's
task automatic check_base_counters();
`ifndef CHL_NO_MODEL
  expect_counter(EV_HITS, model.counter("HITS"));
  expect_counter(EV_BLOCKS, model.counter("BLOCKS"));
  expect_counter(EV_TABLE_CLAMP, model.counter("TABLE_CLAMP"));
`endif
endtask

// All three tiers on the default tables, with a pulse in each tier's DM range, over 16 blocks
task automatic test_tier_smoke();
  localparam int BLOCKS = 16;
  localparam int SMOKE_PERIOD = 300;
  bit [31:0] config_word;
  bit [31:0] base_blocks;
  int passes[CASE_TIERS];

  prepare(254);
  check(tables.load(TIER_BASE_TABLES), $sformatf("cannot read the table file %s", TIER_BASE_TABLES));

  // Send faster than the scaled full rate to keep the run short. Every pass of all three tiers
  // still ends within a block time at the reduced size.
  source.period = SMOKE_PERIOD;
  void'($value$plusargs("period=%d", source.period));
  if (!$test$plusargs("max_cycles=")) max_cycles = 2_000_000;
  apply_reset(8);
  host.read_ok(REG_CONFIG, config_word);
  check(config_word[24], "CONFIG.TIERS reads 0");
  configure_tiers();
  configure();

  start_tier_stream(7);
  add_tier_pulse(1, 40, 13 * BLOCK_SPECTRA + 100, 8, 15.0);
  add_tier_pulse(2, 40, 15 * BLOCK_SPECTRA + 60, 16, 15.0);
  add_tier_pulse(3, 40, 15 * BLOCK_SPECTRA + 40, 32, 15.0);
  source.run(0, BLOCKS * BLOCK_SPECTRA);
  stop_stream();

  check_delivery(0);
  check_base_counters();
  host.read_counter(EV_BLOCKS, base_blocks);
  foreach (passes[k]) passes[k] = int'(base_blocks);
  tier_check_run(passes);
`ifndef CHL_NO_MODEL
  check(case_checker.counter(1, 0) > 0, "the tier 1 pulse raised no tier 1 hit in the model");
`endif
  tier_close();
endtask

// Run a tier test by name, or report that the name is not one
task automatic run_tier_test(string name, output bit known);
  known = name == "tier_smoke";
  if (known) test_tier_smoke();
endtask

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
localparam int TIER_COUNT = chl_pkg::NUM_TIERS;

// Tier rings as programmed
longint unsigned tier_tm_base[TIER_COUNT];
longint unsigned tier_s1_base[TIER_COUNT];
int tier_tm_tiles[TIER_COUNT];
int tier_s1_blocks[TIER_COUNT];

// The tier run drives the reference model from here and leaves model_on clear, because the
// testbench's own monitors pass every dd sample, hit and write to the base model
bit tier_model_on;
bit tier_stream_enabled;
int tier_table_address;
logic [63:0] tier_packet[$];
bit tier_packet_enabled;

`ifndef CHL_NO_MODEL
chl_tier_mirror tier_mirror;
chl_tier_checker tier_part;
chl_tier_tables tier_file_tables[TIER_COUNT];

// Write bursts in address order, completed by their response
class chl_tier_burst;
  int id;
  longint unsigned addr;
  int beats;
  logic [AXI_DATA_W-1:0] data[$];
  logic [AXI_STRB_W-1:0] strobe[$];
endclass

chl_tier_burst tier_bursts[$];

// Tier ring beats wait here until the model has formed their block, which it does only once the
// block's last spectrum is in, while the design writes each tile as it is read out
class chl_tier_beat;
  int tier;
  longint unsigned addr;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strobe;
  bit error;
endclass

chl_tier_beat tier_beats_waiting[$];
longint unsigned tier_blocks_seen;
dd_sample_t tier_seen_sample;
hit_t tier_seen_hit;
tier_hit_t tier_seen_record;
logic [9:0] tier_address_field;
chl_tier_burst tier_new_burst;
`endif

function automatic int tier_of_tm(longint unsigned addr);
  for (int k = 0; k < TIER_COUNT; k++)
    if (addr >= tier_tm_base[k] &&
        addr < tier_tm_base[k] + longint'(tier_tm_tiles[k]) * NUM_CHANNELS * BEAT_BYTES)
      return k + 1;
  return 0;
endfunction

function automatic int tier_of_s1(longint unsigned addr);
  longint unsigned size;
  for (int k = 0; k < TIER_COUNT; k++) begin
    size = longint'(NUM_COARSE / 2) * (NUM_CHANNELS / SUBBAND_CHANNELS) * 512 * tier_s1_blocks[k];
    if (addr >= tier_s1_base[k] && addr < tier_s1_base[k] + size) return k + 1;
  end
  return 0;
endfunction

function automatic bit in_cand_ring(longint unsigned addr);
  return addr >= settings.cand_base &&
      addr < settings.cand_base + longint'(settings.cand_records) * BEAT_BYTES;
endfunction

`ifndef CHL_NO_MODEL
// Follow the tier table selection and entries beside the base mirror
always @(posedge clk) begin
  if (!rst_n) begin
    tier_table_address = 0;
    if (tier_mirror != null) tier_mirror.reset();
  end else if (tier_mirror != null && apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pslverr) begin
    if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_SEL) tier_mirror.write_select(apb_bus.pwdata, apb_bus.pstrb);
    if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_ADDR) begin
      tier_address_field = 10'(tier_table_address);
      if (apb_bus.pstrb[0]) tier_address_field[7:0] = apb_bus.pwdata[7:0];
      if (apb_bus.pstrb[1]) tier_address_field[9:8] = apb_bus.pwdata[9:8];
      tier_table_address = int'(tier_address_field);
    end
    if (apb_bus.paddr == REG_TBL_DATA) begin
      if (apb_bus.pwrite) tier_mirror.write_data(1 - table_mirror.active, tier_table_address, apb_bus.pwdata);
      tier_table_address = (tier_table_address + 1) % 1024;
    end

    // Take the swap as the base mirror does. A tier run swaps only before it enables, when the
    // base mirror is never busy.
    if (apb_bus.pwrite && apb_bus.paddr == REG_CTRL && apb_bus.pstrb[0] && apb_bus.pwdata[1]) tier_mirror.swap();
  end
end

// Pass packets and the enable to the model
always @(posedge clk) begin
  if (!rst_n) begin
    tier_packet.delete();
    tier_stream_enabled = 0;
  end else begin
    if (source_bus.tvalid && source_bus.tready) begin
      if (tier_packet.size() == 0) tier_packet_enabled = tier_stream_enabled;
      tier_packet.push_back(source_bus.tdata);
      if (source_bus.tlast) begin
        if (tier_packet_enabled && tier_model_on) model.packet(tier_packet);
        tier_packet.delete();
      end
    end
    if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite && !apb_bus.pslverr &&
        apb_bus.paddr == REG_CTRL && apb_bus.pstrb[0]) begin
      if (tier_model_on && apb_bus.pwdata[0] && !tier_stream_enabled) model.enable();
      if (tier_model_on && !apb_bus.pwdata[0] && tier_stream_enabled) model.disable_stream();
      tier_stream_enabled = apb_bus.pwdata[0];
    end
  end
end

// Route each pass's samples and hits to the base model or to the tier checker
always @(posedge clk) begin
  if (rst_n && tier_model_on) begin
    if (u_dut.dd.valid && u_dut.dd.ready) begin
      tier_seen_sample = u_dut.dd.sample;
      if (tier_seen_sample.tier == '0) model.dd_sample(tier_seen_sample);
      else
        tier_part.dd_sample(int'(tier_seen_sample.tier),
                            tier_first_dm(NUM_COARSE, int'(tier_seen_sample.tier)) + int'(tier_seen_sample.dm),
                            int'(tier_seen_sample.time_offset), int'($signed(tier_seen_sample.value)),
                            tier_seen_sample.flag, tier_seen_sample.fault);
    end
    if (u_dut.hit.valid && u_dut.hit.ready) begin
      tier_seen_hit = u_dut.hit.hit;
      if (tier_seen_hit.tier == '0) model.hit(tier_seen_hit);
      else begin
        tier_seen_record.kind = tier_seen_hit.kind;
        tier_seen_record.tier = int'(tier_seen_hit.tier);
        tier_seen_record.dm = tier_first_dm(NUM_COARSE, int'(tier_seen_hit.tier)) + int'(tier_seen_hit.dm);
        tier_seen_record.sweep = int'(tier_seen_hit.sweep);
        tier_seen_record.time_offset = int'(tier_seen_hit.time_offset);
        tier_seen_record.width_code = int'(tier_seen_hit.width_code);
        tier_seen_record.snr = int'(tier_seen_hit.snr);
        tier_seen_record.block_index = tier_seen_hit.block_index;
        tier_seen_record.fault = tier_seen_hit.fault;
        tier_seen_record.flush = tier_seen_hit.flush;
        tier_part.hit(tier_seen_record);
      end
    end
  end
end

// Pass the memory port to the model, with tier ring traffic to the tier checker
//
// The base model refuses reads outside its own rings, so tier ring reads stay with the checker,
// which takes the stage-1 reads as the sums and samples that follow show them.
always @(posedge clk) begin
  if (rst_n && tier_model_on) begin
    if (m_axi_arvalid && m_axi_arready && tier_of_tm(m_axi_araddr) == 0 && tier_of_s1(m_axi_araddr) == 0)
      model.read_request(m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1, cycle);
    if (m_axi_rvalid && m_axi_rready) model.read_beat(m_axi_rid, m_axi_rresp);
    if (m_axi_awvalid && m_axi_awready) begin
      model.write_request(m_axi_awid, cycle);
      if (tier_of_tm(m_axi_awaddr) != 0)
        tier_part.tm_burst(tier_of_tm(m_axi_awaddr), m_axi_awaddr, int'(m_axi_awlen) + 1);
      tier_new_burst = new();
      tier_new_burst.id = m_axi_awid;
      tier_new_burst.addr = m_axi_awaddr;
      tier_new_burst.beats = int'(m_axi_awlen) + 1;
      tier_bursts.push_back(tier_new_burst);
    end
    if (m_axi_wvalid && m_axi_wready) take_tier_beat(m_axi_wdata, m_axi_wstrb);
    if (m_axi_bvalid && m_axi_bready) begin
      model.write_response(m_axi_bid);
      finish_tier_burst(m_axi_bid, m_axi_bresp != AXI_RESP_OKAY);
    end
    model.read_tick(cycle);
    if (model.blocks_made != tier_blocks_seen) begin
      tier_blocks_seen = model.blocks_made;
      pass_tier_beats(0);
    end
  end
end

// Pass the waiting tier ring beats whose block the model has formed, in the order they were
// written, and all of them at the end
function automatic void pass_tier_beats(bit all);
  chl_tier_beat kept[$];
  foreach (tier_beats_waiting[i]) begin
    chl_tier_beat beat = tier_beats_waiting[i];
    longint unsigned key = {beat.addr[31:0], beat.strobe};
    if (all || tier_part.tm_expected[beat.tier-1].exists(key))
      tier_part.tm_write(beat.tier, beat.addr, beat.data, beat.strobe, beat.error);
    else kept.push_back(beat);
  end
  tier_beats_waiting = kept;
endfunction

// Give a data beat to the oldest burst still short of beats
function automatic void take_tier_beat(logic [AXI_DATA_W-1:0] data, logic [AXI_STRB_W-1:0] strobe);
  foreach (tier_bursts[i]) begin
    if (tier_bursts[i].data.size() < tier_bursts[i].beats) begin
      tier_bursts[i].data.push_back(data);
      tier_bursts[i].strobe.push_back(strobe);
      return;
    end
  end
  check(0, "write data beat ahead of its address");
endfunction

// Pass the beats of the oldest burst of this ID at its response
//
// Candidate ring writes are left out: clustering has no tier part yet, so its records of a tier
// run are not those of the model.
function automatic void finish_tier_burst(int id, bit error);
  foreach (tier_bursts[i]) begin
    if (tier_bursts[i].id == id) begin
      chl_tier_burst burst = tier_bursts[i];
      int tm_tier = tier_of_tm(burst.addr);
      int s1_tier = tier_of_s1(burst.addr);
      tier_bursts.delete(i);
      check(burst.data.size() == burst.beats, $sformatf("write response for ID %0d before its last beat", id));
      foreach (burst.data[b]) begin
        longint unsigned addr = burst.addr + longint'(BEAT_BYTES) * b;
        if (tm_tier != 0) begin
          chl_tier_beat beat = new();
          beat.tier = tm_tier;
          beat.addr = addr;
          beat.data = burst.data[b];
          beat.strobe = burst.strobe[b];
          beat.error = error;
          tier_beats_waiting.push_back(beat);
        end
        else if (s1_tier != 0) tier_part.s1_write(s1_tier, addr, burst.data[b], error);
        else if (!in_cand_ring(addr)) model.axi_write(addr, burst.data[b], error);
      end
      return;
    end
  end
  check(0, $sformatf("write response for ID %0d with no burst open", id));
endfunction
`endif

// Program the tier rings at the smallest sizes that the time-major ring allows, and the tier tables
task automatic configure_tiers();
  for (int k = 0; k < TIER_COUNT; k++) begin
    bit [15:0] base = REG_TIER_RINGS + 16'(TIER_RING_STRIDE * k);
    int factor = 2 << k;
    tier_tm_base[k] = TIER_TM_REGION + TIER_REGION_STRIDE * k;
    tier_s1_base[k] = TIER_S1_REGION + TIER_REGION_STRIDE * k;
    tier_tm_tiles[k] = 16 + (8 / factor) * (settings.tm_tiles / 8 - 2);
    tier_s1_blocks[k] = S1_MIN_RING_BLOCKS;
    host.write_ok(base, tier_tm_base[k][31:0]);
    host.write_ok(base + 4, tier_tm_base[k][63:32]);
    host.write_ok(base + 8, tier_tm_tiles[k]);
    host.write_ok(base + 12, tier_s1_base[k][31:0]);
    host.write_ok(base + 16, tier_s1_base[k][63:32]);
    host.write_ok(base + 20, tier_s1_blocks[k]);
    for (int r = 0; r < TIER_RING_REGS; r++) begin
      bit [31:0] value;
      host.read_ok(base + 16'(4 * r), value);
    end
    $display("[%0d] tb: tier %0d rings at 0x%0h (%0d tiles) and 0x%0h (%0d slots)", cycle, k + 1, tier_tm_base[k],
             tier_tm_tiles[k], tier_s1_base[k], tier_s1_blocks[k]);
  end

`ifndef CHL_NO_MODEL
  // Load the tier tables into the inactive bank before the swap of configure
  for (int k = 0; k < TIER_COUNT; k++) tier_file_tables[k] = new(k + 1, NUM_COARSE);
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

// Attach the base model and the tier checker, then enable the stream
task automatic start_tier_stream(int enables);
  attach_model();
  model_on = 0;
`ifndef CHL_NO_MODEL
  tier_part = new(model, tier_mirror);
  model.tiers = tier_part;
  for (int k = 0; k < TIER_COUNT; k++)
    tier_part.rings(k + 1, tier_tm_base[k], tier_tm_tiles[k], tier_s1_base[k], tier_s1_blocks[k]);
  tier_part.tier_ctrl(32'(enables), 4'hF);
  tier_model_on = 1;
`endif
  host.write_ok(REG_TIER_CTRL, 32'(enables));
  host.expect_read(REG_TIER_CTRL, 32'(enables), 32'h7);
  host.stop = 0;
  fork
    host.run_service();
  join_none
  host.set_enable(1);
  $display("[%0d] tb: stream enabled with tiers 0x%0h", cycle, enables);
endtask

// Check that every expected sample, hit, ring beat and stage-1 beat was seen, leaving the records
task automatic finish_tier_checks();
`ifndef CHL_NO_MODEL
  int tm_left = 0;
  int s1_left = 0;

  tier_model_on = 0;
  pass_tier_beats(1);
  tier_part.final_check();
  foreach (model.tm_pending[k]) tm_left += model.tm_pending[k].unseen;
  foreach (model.s1_pending[k])
    s1_left += model.s1_pending[k].s1_done ? model.s1_pending[k].s1_unseen : NUM_COARSE * (NUM_CHANNELS / 32) * 16;
  check(model.flushed, "the model's stream was not drained");
  check(tm_left == 0, $sformatf("%0d base time-major beats never written", tm_left));
  check(s1_left == 0, $sformatf("%0d base stage-1 beats never written", s1_left));
  check(model.dd_block_number == model.blocks_made && model.dd_position == 0,
        $sformatf("%0d of %0d blocks dedispersed", model.dd_block_number, model.blocks_made));
  check(model.model_hits.size() == 0, $sformatf("%0d base hits never seen", model.model_hits.size()));
  check(model.hw_hits.size() == 0, $sformatf("%0d base hits not expected", model.hw_hits.size()));
  check(tier_bursts.size() == 0, $sformatf("%0d write bursts without a response", tier_bursts.size()));
  $display("[%0d] tb: records and triggers not compared, because clustering has no tier part yet", cycle);
`endif
endtask

// Compare the counters that the wired units feed with the model's
task automatic check_tier_counters();
`ifndef CHL_NO_MODEL
  int wired[3] = '{0, 4, 5};

  expect_counter(EV_HITS, model.counter("HITS"));
  expect_counter(EV_BLOCKS, model.counter("BLOCKS"));
  expect_counter(EV_TABLE_CLAMP, model.counter("TABLE_CLAMP"));
  for (int k = 1; k <= TIER_COUNT; k++) begin
    foreach (wired[n]) begin
      bit [31:0] value;
      host.read_counter(tier_counter_index(k, wired[n]), value);
      check(value == tier_part.counter(k, wired[n]), $sformatf("counter %s: expected %0d, seen %0d",
                                                               tier_counter_name(k, wired[n]),
                                                               tier_part.counter(k, wired[n]), value));
    end
    $display("[%0d] tb: tier %0d: %0d passes, %0d hits", cycle, k, tier_part.counter(k, 4), tier_part.counter(k, 0));
  end
`endif
endtask

// All three tiers on the default tables, with a pulse in each tier's DM range, over 16 blocks
task automatic test_tier_smoke();
  localparam int BLOCKS = 16;
  localparam int TIER_PERIOD = 300;
  bit [31:0] config_word;

  prepare(254);
  check(tables.load(TIER_BASE_TABLES), $sformatf("cannot read the table file %s", TIER_BASE_TABLES));

  // Send faster than the scaled full rate to keep the run short. Every pass of all three tiers
  // still ends within a block time at the reduced size.
  source.period = TIER_PERIOD;
  void'($value$plusargs("period=%d", source.period));
  if (!$test$plusargs("max_cycles=")) max_cycles = 2_000_000;
`ifndef CHL_NO_MODEL
  tier_mirror = new(NUM_COARSE);
`endif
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
  check_tier_counters();
`ifndef CHL_NO_MODEL
  check(tier_part.counter(1, 0) > 0, "the tier 1 pulse raised no tier 1 hit in the model");
`endif
  finish_tier_checks();
  detach_model(0);
endtask

// Run a tier test by name, or report that the name is not one
task automatic run_tier_test(string name, output bit known);
  known = name == "tier_smoke";
  if (known) test_tier_smoke();
endtask

// Chilwa-SPS top-level testbench

module tb;
  import chl_pkg::*;
  import chl_env_pkg::*;
`ifndef CHL_NO_MODEL
  import chl_model_pkg::*;
`endif

  parameter int NUM_CHANNELS = 256;
  parameter int NUM_COARSE = 8;

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam int FULL_RATE_PERIOD = 2097;
  localparam int PROGRESS_CYCLES = 100_000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #7.8125 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device buses
  chl_axis_bus source_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  chl_axis_bus trigger_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  chl_apb_bus apb_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // Design
  chl_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(source_bus.tvalid),
      .s_axis_tready(source_bus.tready),
      .s_axis_tdata(source_bus.tdata),
      .s_axis_tlast(source_bus.tlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .psel(apb_bus.psel),
      .penable(apb_bus.penable),
      .pwrite(apb_bus.pwrite),
      .paddr(apb_bus.paddr),
      .pwdata(apb_bus.pwdata),
      .pstrb(apb_bus.pstrb),
      .pprot(apb_bus.pprot),
      .pready(apb_bus.pready),
      .prdata(apb_bus.prdata),
      .pslverr(apb_bus.pslverr),
      .irq(apb_bus.irq),
      .m_axis_trig_tvalid(trigger_bus.tvalid),
      .m_axis_trig_tready(trigger_bus.tready),
      .m_axis_trig_tdata(trigger_bus.tdata),
      .m_axis_trig_tlast(trigger_bus.tlast)
  );

  // Interconnect and memory
  chl_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  // Functional coverage
  chl_cover #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_cover (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(source_bus.tvalid),
      .s_axis_tready(source_bus.tready),
      .s_axis_tdata(source_bus.tdata),
      .s_axis_tlast(source_bus.tlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rresp(m_axi_rresp),
      .psel(apb_bus.psel),
      .penable(apb_bus.penable),
      .pwrite(apb_bus.pwrite),
      .paddr(apb_bus.paddr),
      .pwdata(apb_bus.pwdata),
      .pstrb(apb_bus.pstrb),
      .pready(apb_bus.pready),
      .pslverr(apb_bus.pslverr),
      .irq(apb_bus.irq),
      .trig_tvalid(trigger_bus.tvalid),
      .trig_tready(trigger_bus.tready),
      .trig_tlast(trigger_bus.tlast)
  );

  // Run state
  string test_name = "smoke";
  int seed = 1;
  longint unsigned max_cycles = 0;
  string dump_dir = "";
  int checks;
  int errors;
  int model_checks;
  int model_errors;
  chl_tables tables;
  chl_settings settings;
  chl_pkt_source source;
  chl_apb_host host;
  chl_vbc vbc;
  logic [255:0] records_seen[$];
  bit model_on;
  bit stream_enabled;
`ifndef CHL_NO_MODEL
  chl_model_cfg model_cfg;
  chl_ref_model model;
  chl_dump dump;
  chl_table_mirror table_mirror;
  bit [MAX_GROUPS-1:0] received_groups[longint unsigned];
`endif

  // Activity counts for progress lines
  longint unsigned packets_seen;
  longint unsigned dd_seen;
  longint unsigned hits_seen;
  longint unsigned triggers_seen;
  longint unsigned writes_seen;
  int hits_by_block[longint unsigned];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] tb: %s", cycle, what);
    end
  endfunction

  // Packets taken while enabled
  logic [63:0] packet_beats[$];
  bit packet_enabled;

  always @(posedge clk) begin
    if (!rst_n) packet_beats.delete();
    else if (source_bus.tvalid && source_bus.tready) begin
      if (packet_beats.size() == 0) packet_enabled = stream_enabled;
      packet_beats.push_back(source_bus.tdata);
      if (source_bus.tlast) begin
        packets_seen++;
`ifndef CHL_NO_MODEL
        if (packet_enabled && model_on) model.packet(packet_beats);
        if (packet_enabled && dump != null) note_received(packet_beats);
`endif
        packet_beats.delete();
      end
    end
  end

  // CTRL.ENABLE and CTRL.SWAP as written
  always @(posedge clk) begin
    if (!rst_n) stream_enabled = 0;
    else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite && !apb_bus.pslverr &&
             apb_bus.paddr == REG_CTRL && apb_bus.pstrb[0]) begin
`ifndef CHL_NO_MODEL
      if (model_on && apb_bus.pwdata[0] && !stream_enabled) model.enable();
      if (model_on && !apb_bus.pwdata[0] && stream_enabled) model.disable_stream();
      if (apb_bus.pwdata[1] && table_mirror.swap()) begin
        $display("[%0d] tb: table swap accepted, bank %0d follows", cycle, table_mirror.active);
        if (model_on) model.swap_request();
        else table_mirror.busy = 0;
      end
`endif
      stream_enabled = apb_bus.pwdata[0];
    end
  end

`ifndef CHL_NO_MODEL
  // Follow table writes into both banks
  always @(posedge clk) begin
    if (!rst_n) table_mirror.reset();
    else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pslverr) begin
      if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_SEL) table_mirror.write_select(apb_bus.pwdata, apb_bus.pstrb);
      if (apb_bus.pwrite && apb_bus.paddr == REG_TBL_ADDR) table_mirror.write_address(apb_bus.pwdata, apb_bus.pstrb);
      if (apb_bus.paddr == REG_TBL_DATA) begin
        if (apb_bus.pwrite) table_mirror.write_data(apb_bus.pwdata);
        else table_mirror.step();
      end
    end
  end

  // Groups of every packet that passed the header checks, for the lost samples of the dump
  function automatic void note_received(logic [63:0] beats[$]);
    longint unsigned index;
    int first;
    int count;
    if (beats.size() < 2) return;
    first = beats[1][15:0];
    count = beats[1][31:16];
    if (header_crc(beats[0], beats[1]) != beats[1][63:48] || beats[0][63:48] != 16'(settings.beam_id)) return;
    if (first % GROUP_CHANNELS != 0 || count % GROUP_CHANNELS != 0 || count == 0 || first + count > NUM_CHANNELS)
      return;
    if (beats.size() != 2 + count / GROUP_CHANNELS) return;
    index = beats[0][47:0];
    if (!received_groups.exists(index)) received_groups[index] = '0;
    for (int g = first / GROUP_CHANNELS; g < (first + count) / GROUP_CHANNELS; g++) received_groups[index][g] = 1'b1;
  endfunction

  // Write each run of groups that never reached the block, lost packets and gaps alike
  function automatic void dump_lost_samples();
    int runs = 0;
    foreach (dump.indices[i]) begin
      longint unsigned index = dump.indices[i];
      bit [MAX_GROUPS-1:0] present = received_groups.exists(index) ? received_groups[index] : '0;
      int run_first = -1;
      for (int g = 0; g <= NUM_CHANNELS / GROUP_CHANNELS; g++) begin
        bit missing = (g < NUM_CHANNELS / GROUP_CHANNELS) && !present[g];
        if (missing && run_first < 0) run_first = g;
        if (!missing && run_first >= 0) begin
          dump.lost(index, run_first * GROUP_CHANNELS, (g - run_first) * GROUP_CHANNELS);
          runs++;
          run_first = -1;
        end
      end
    end
    $display("[%0d] tb: %0d runs of lost samples written to the dump", cycle, runs);
  endfunction
`endif

  // Every hit stream record, markers included, to the file given by +hit_log
  int hit_log;

  initial begin
    string path;
    if ($value$plusargs("hit_log=%s", path)) hit_log = $fopen(path, "w");
  end

  always @(posedge clk) begin
    if (rst_n && hit_log != 0 && u_dut.hit.valid && u_dut.hit.ready)
      $fdisplay(hit_log, "%0d %0d %0d %0d %0d %0d %0d %0d", u_dut.hit.hit.kind, u_dut.hit.hit.block_index,
                u_dut.hit.hit.dm, u_dut.hit.hit.sweep, u_dut.hit.hit.time_offset, u_dut.hit.hit.width_code,
                u_dut.hit.hit.snr, u_dut.hit.hit.fault);
  end

  // Observation streams
  always @(posedge clk) begin
    if (rst_n && u_dut.dd.valid && u_dut.dd.ready) begin
      dd_seen++;
`ifndef CHL_NO_MODEL
      if (model_on) model.dd_sample(u_dut.dd.sample);
`endif
    end
    if (rst_n && u_dut.hit.valid && u_dut.hit.ready) begin
      if (u_dut.hit.hit.kind == HIT_HIT) begin
        hits_seen++;
        if (!hits_by_block.exists(u_dut.hit.hit.block_index)) hits_by_block[u_dut.hit.hit.block_index] = 0;
        hits_by_block[u_dut.hit.hit.block_index]++;
      end
`ifndef CHL_NO_MODEL
      if (model_on) model.hit(u_dut.hit.hit);
`endif
    end
  end

`ifndef CHL_NO_MODEL
  // Address handshakes and responses, so that the model follows timeouts and quarantined IDs
  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (m_axi_arvalid && m_axi_arready) model.read_request(m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1, cycle);
      if (m_axi_rvalid && m_axi_rready) model.read_beat(m_axi_rid, m_axi_rresp);
      if (m_axi_awvalid && m_axi_awready) model.write_request(m_axi_awid, cycle);
      if (m_axi_bvalid && m_axi_bready) model.write_response(m_axi_bid);
      model.read_tick(cycle);
    end
  end
`endif

  // Forward write bursts, records and triggers
  task automatic forward_writes();
    chl_write_report report;
    forever begin
      u_mem.store.reports.get(report);
      writes_seen++;
`ifndef CHL_NO_MODEL
      if (model_on)
        foreach (report.data[i])
          model.axi_write(report.addr + BEAT_BYTES * i, report.data[i], report.resp != AXI_RESP_OKAY);
`endif
    end
  endtask

  task automatic forward_records();
    logic [255:0] record;
    forever begin
      host.records.get(record);
      records_seen.push_back(record);
`ifndef CHL_NO_MODEL
      if (model_on) model.record(record);
      if (dump != null) dump.candidate(record);
`endif
    end
  endtask

  task automatic forward_triggers();
    logic [127:0] record;
    forever begin
      vbc.records.get(record);
      triggers_seen++;
`ifndef CHL_NO_MODEL
      if (model_on) model.trigger(record[63:0], record[127:64]);
`endif
    end
  endtask

  // Port rules around reset
  bit reset_sampled;
  bit reset_before;

  always @(posedge clk) begin
    if (!rst_n && reset_before) begin
      if (source_bus.tready || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
          apb_bus.pready || trigger_bus.tvalid || apb_bus.irq)
        check(0, "a port accepts or offers a transfer during reset");
    end
    if (rst_n && reset_before) begin
      check(source_bus.tready === 1'b1 && m_axi_bready === 1'b1 && m_axi_rready === 1'b1,
            "s_axis_tready, BREADY or RREADY low in the first cycle after reset");
    end
    if (rst_n && reset_sampled) begin
      if (source_bus.tready !== 1'b1) check(0, "s_axis_tready low outside reset");
    end
    reset_before = !rst_n;
    reset_sampled = 1;
  end

  // Print progress on the falling edge, because the counts are raised by other blocks on the rising edge and
  // the order of those blocks differs between simulators
  always @(negedge clk) begin
    if (cycle % PROGRESS_CYCLES == 0 && cycle > 0)
      $display("[%0d] progress: %0d packets, %0d write bursts, %0d dd samples, %0d hits, %0d records, %0d triggers",
               cycle, packets_seen, writes_seen, dd_seen, hits_seen, records_seen.size(), triggers_seen);
  end

  // Handshake trace in a window of cycles, so that the runs of two simulators can be compared line by line
  longint unsigned trace_first;
  longint unsigned trace_last;

  initial begin
    trace_first = 0;
    trace_last  = 0;
    void'($value$plusargs("trace_first=%d", trace_first));
    void'($value$plusargs("trace_last=%d", trace_last));
  end

  always @(posedge clk) begin
    if (rst_n && cycle >= trace_first && cycle <= trace_last) begin
      if (m_axi_arvalid && m_axi_arready)
        $display("trace %0d ar %0d 0x%0h %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen);
      if (m_axi_rvalid && m_axi_rready) $display("trace %0d r %0d %0d", cycle, m_axi_rid, m_axi_rlast);
      if (m_axi_awvalid && m_axi_awready)
        $display("trace %0d aw %0d 0x%0h %0d", cycle, m_axi_awid, m_axi_awaddr, m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) $display("trace %0d w %0d", cycle, m_axi_wlast);
      if (m_axi_bvalid && m_axi_bready) $display("trace %0d b %0d", cycle, m_axi_bid);
      if (u_dut.dd.valid && u_dut.dd.ready)
        $display(
            "trace %0d dd %0d %0d %0d", cycle, u_dut.dd.sample.tier, u_dut.dd.sample.dm, u_dut.dd.sample.time_offset
        );
      if (u_dut.hit.valid && u_dut.hit.ready)
        $display("trace %0d hit %0d %0d", cycle, u_dut.hit.hit.kind, u_dut.hit.hit.dm);
    end
  end

  // Build a model for a run with the current settings and tables
  task automatic attach_model();
`ifndef CHL_NO_MODEL
    model_cfg = new(NUM_CHANNELS, NUM_COARSE);
    model_cfg.beam_id = settings.beam_id;
    model_cfg.resync_limit = settings.resync_limit;
    model_cfg.stale_limit = settings.stale_limit;
    model_cfg.spectrum_period = settings.spectrum_period;
    model_cfg.alpha_shift = settings.alpha_shift;
    model_cfg.clip_sq = settings.clip_sq;
    model_cfg.sat_level = settings.sat_level;
    model_cfg.seed_var = settings.seed_var;
    model_cfg.kurt_low = settings.kurt_low;
    model_cfg.kurt_high = settings.kurt_high;
    model_cfg.zero_dm_sq = settings.zero_dm_sq;
    model_cfg.tm_base = settings.tm_base;
    model_cfg.s1_base = settings.s1_base;
    model_cfg.cand_base = settings.cand_base;
    model_cfg.tm_tiles = settings.tm_tiles;
    model_cfg.s1_blocks = settings.s1_blocks;
    model_cfg.cand_records = settings.cand_records;
    model_cfg.bxs_min_count = settings.bxs_min_count;
    model_cfg.bxs_clip = settings.bxs_clip;
    model_cfg.out_frac = settings.out_frac;
    model_cfg.mask_frac = settings.mask_frac;
    model_cfg.delta_dm = settings.delta_dm;
    model_cfg.delta_t = settings.delta_t;
    model_cfg.storm_limit = settings.storm_limit;
    model_cfg.mem_timeout = settings.mem_timeout;
    foreach (model_cfg.chmask[c]) model_cfg.chmask[c] = tables.chmask[c];
    foreach (model_cfg.k1[c]) model_cfg.k1[c] = tables.k1[c];
    foreach (model_cfg.k2[s]) model_cfg.k2[s] = tables.k2[s];
    foreach (model_cfg.dmc[d]) model_cfg.dmc[d] = tables.dmc[d];
    foreach (model_cfg.dmf[d]) model_cfg.dmf[d] = tables.dmf[d];
    foreach (model_cfg.thresh[w]) model_cfg.thresh[w] = tables.thresh[w];
    model_cfg.bank = table_mirror.active;
    model = new(model_cfg, table_mirror);
    model.dump = dump;

    // Give the model the host ring as it stands, for slots whose write fails
    model.host_slot = host.read_index;
    for (int k = 0; k < settings.cand_records; k++)
      model.ring_initial(k, u_mem.store.read(settings.cand_base + longint'(BEAT_BYTES) * k));
    if (dump != null) dump.settings(model_cfg);
    model_on = 1;
`else
    model_on = 0;
`endif
  endtask

  // Take the current model's results into the summary
  task automatic detach_model(bit final_check);
`ifndef CHL_NO_MODEL
    if (model != null) begin
      if (final_check) model.final_check();
      model_checks += model.checks;
      model_errors += model.errors;
      $display("[%0d] tb: reference model gave %0d checks, %0d errors", cycle, model.checks, model.errors);
    end
    model = null;
`endif
    model_on = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  `include "chl_top_tests.svh"
  `include "chl_target_tests.svh"
  `include "chl_corner_tests.svh"
  `include "chl_cover_tests.svh"
  `include "chl_storm_tests.svh"
  `include "chl_span_tests.svh"
  `include "chl_cover2_tests.svh"
  `include "chl_window_tests.svh"
  `include "chl_probe_tests.svh"
  `include "chl_tier_tests.svh"
  `include "chl_tier_cases.svh"
  `include "chl_tier_target_tests.svh"
  `include "chl_tier_storm_tests.svh"
  `include "chl_tier_edge_tests.svh"
  `include "chl_rate_tests.svh"
  `include "chl_fault_tests.svh"
  `include "chl_fill_tests.svh"

  // Test groups
  //
  // Each group runs from an initial block of its own, because Verilator builds an initial block and
  // every task it calls as one C++ function, and one function with all the tests inlined takes a
  // single compiler process far longer than the same code split over the groups.
  localparam int NUM_GROUPS = 20;
  int group_go = -1;
  bit group_known[NUM_GROUPS];
  bit group_done[NUM_GROUPS];

`define CHL_TEST_GROUP(INDEX, RUNNER) \
  initial begin \
    wait (group_go == INDEX); \
    RUNNER(test_name, group_known[INDEX]); \
    group_done[INDEX] = 1'b1; \
  end

`define CHL_TEST_CASE(INDEX, NAME, TEST) \
  initial begin \
    wait (group_go == INDEX); \
    group_known[INDEX] = test_name == NAME; \
    if (group_known[INDEX]) TEST(); \
    group_done[INDEX] = 1'b1; \
  end

  `CHL_TEST_GROUP(0, run_base_test)
  `CHL_TEST_GROUP(1, run_target_test)
  `CHL_TEST_GROUP(2, run_corner_test)
  `CHL_TEST_GROUP(3, run_cover_test)
  `CHL_TEST_GROUP(4, run_storm_test)
  `CHL_TEST_GROUP(5, run_span_test)
  `CHL_TEST_GROUP(6, run_cover2_test)
  `CHL_TEST_GROUP(7, run_window_test)
  `CHL_TEST_GROUP(8, run_probe_test)
  `CHL_TEST_GROUP(9, run_tier_test)

  // Give each tier case a block of its own, because the four together still made one C++ function
  // of twice the size of any other
  `CHL_TEST_CASE(10, "tier_dms", test_tier_dms)
  `CHL_TEST_CASE(11, "tier_wrap", test_tier_wrap)
  `CHL_TEST_CASE(12, "tier_live", test_tier_live)
  `CHL_TEST_CASE(13, "tier_slverr", test_tier_slverr)
  `CHL_TEST_GROUP(14, run_tier_target_test)
  `CHL_TEST_GROUP(15, run_tier_storm_test)
  `CHL_TEST_GROUP(16, run_tier_edge_test)
  `CHL_TEST_GROUP(17, run_rate_test)
  `CHL_TEST_GROUP(18, run_fault_test)
  `CHL_TEST_GROUP(19, run_fill_test)

`undef CHL_TEST_GROUP
`undef CHL_TEST_CASE

  // Offer the test to each group in turn until one knows it
  task automatic run_test_groups(output bit known);
    known = 1'b0;
    for (int group = 0; group < NUM_GROUPS && !known; group++) begin
      group_go = group;
      wait (group_done[group]);
      known = group_known[group];
    end
  endtask

  // Summary
  task automatic report_and_finish();
    int total_checks;
    int total_errors;

    total_checks = checks + model_checks + host.checks + vbc.checks + u_mem.checks;
    total_errors = errors + model_errors + host.errors + vbc.errors + u_mem.errors;
    $display("[%0d] tb: test %s seed %0d, tb %0d/%0d, model %0d/%0d, host %0d/%0d, vbc %0d/%0d, memory %0d/%0d (checks/errors)",
             cycle, test_name, seed, checks, errors, model_checks, model_errors, host.checks, host.errors,
             vbc.checks, vbc.errors, u_mem.checks, u_mem.errors);
`ifdef CHL_NO_MODEL
    $display("ERROR: tb: the reference model is compiled out, so this run cannot pass");
    total_errors++;
`endif
    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    if (hit_log != 0) $fclose(hit_log);
    if (total_errors > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  initial begin
    source_bus.tvalid = 1'b0;
    source_bus.tdata = '0;
    source_bus.tlast = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("dump=%s", dump_dir));
    $display("tb: test %s, seed %0d, %0d channels, %0d coarse DMs", test_name, seed, NUM_CHANNELS, NUM_COARSE);

    tables = new(NUM_CHANNELS, NUM_COARSE);
    settings = new();
    source = new(source_bus, tables, longint'(seed) * 3 + 1);
    u_mem.rng.reseed(longint'(seed) * 5 + 2);
    u_mem.store.rng.reseed(longint'(seed) * 7 + 3);
    host = new(apb_bus, u_mem.store, NUM_CHANNELS, NUM_COARSE);
    vbc = new(trigger_bus, longint'(seed) * 11 + 4);
    host.idle_bus();
`ifndef CHL_NO_MODEL
    table_mirror = new(NUM_CHANNELS, NUM_COARSE);
    if (dump_dir != "") begin
      dump = new(dump_dir);
      source.dump = dump;
    end
`endif

    fork
      vbc.run();
      forward_writes();
      forward_records();
      forward_triggers();
    join_none

    begin
      bit known;
      run_test_groups(known);
      if (!known) check(0, $sformatf("unknown test %s", test_name));
    end

`ifndef CHL_NO_MODEL
    if (dump != null) begin
      dump_lost_samples();
      dump.close();
    end
`endif
    report_and_finish();
  end

  // Watchdog
  initial begin
    #1;
    if (max_cycles == 0) max_cycles = 4_000_000;
    wait (cycle >= max_cycles);
    check(0, $sformatf("watchdog expired after %0d cycles", max_cycles));
    detach_model(0);
    report_and_finish();
  end
endmodule

// Gate-level testbench

module tb_chl_gate;
  import chl_pkg::*;
  import chl_env_pkg::*;

  // The netlist is synthesized at full size
  localparam int NUM_CHANNELS = 1024;
  localparam int NUM_COARSE = 64;
  localparam int WATCH_CYCLES = 256;
  localparam int FULL_RATE_PERIOD = 2097;

  // Access timing, from the specification
  localparam int ACCESS_WAITS = 1;
  localparam int TABLE_READ_WAITS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #7.8125 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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

  // Synthesized netlist
  chl_top u_dut (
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

  chl_tables tables;
  chl_settings settings;
  chl_pkt_source source;
  chl_apb_host host;
  chl_vbc vbc;
  string test_name = "regs";
  int seed = 1;
  int spectra = 64;
  int max_cycles = 2_000_000;
  int reset_cycles = 16;
  int checks;
  int errors;

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] tb: %s", cycle, what);
    end
  endfunction

  // Unknown bits on the outputs after reset. Controls must be known in every cycle, payloads
  // while their valid or ready is high.
  bit watching;
  int unknown_cycles[string];
  int idle_payload_cycles[string];

  function void watch_control(string name, logic [AXI_DATA_W-1:0] value);
    if (!$isunknown(value)) return;
    if (!unknown_cycles.exists(name)) begin
      unknown_cycles[name] = 0;
      $display("ERROR: [%0d] tb: control output %s is unknown (%h)", cycle, name, value);
    end
    unknown_cycles[name]++;
  endfunction

  function void watch_payload(string name, logic valid, logic [AXI_DATA_W-1:0] value);
    if (!$isunknown(value)) return;
    if (valid === 1'b1) begin
      watch_control(name, value);
    end else begin
      if (!idle_payload_cycles.exists(name)) idle_payload_cycles[name] = 0;
      idle_payload_cycles[name]++;
    end
  endfunction

  always @(negedge clk) begin
    if (watching) begin
      watch_control("s_axis_tready", source_bus.tready);
      watch_control("m_axi_awvalid", m_axi_awvalid);
      watch_control("m_axi_awsize", m_axi_awsize);
      watch_control("m_axi_awburst", m_axi_awburst);
      watch_control("m_axi_awcache", m_axi_awcache);
      watch_control("m_axi_awprot", m_axi_awprot);
      watch_control("m_axi_wvalid", m_axi_wvalid);
      watch_control("m_axi_wstrb", m_axi_wstrb);
      watch_control("m_axi_bready", m_axi_bready);
      watch_control("m_axi_arvalid", m_axi_arvalid);
      watch_control("m_axi_arsize", m_axi_arsize);
      watch_control("m_axi_arburst", m_axi_arburst);
      watch_control("m_axi_arcache", m_axi_arcache);
      watch_control("m_axi_arprot", m_axi_arprot);
      watch_control("m_axi_rready", m_axi_rready);
      watch_control("pready", apb_bus.pready);
      watch_control("pslverr", apb_bus.pslverr);
      watch_control("irq", apb_bus.irq);
      watch_control("m_axis_trig_tvalid", trigger_bus.tvalid);
      watch_payload("m_axi_awid", m_axi_awvalid, m_axi_awid);
      watch_payload("m_axi_awaddr", m_axi_awvalid, m_axi_awaddr);
      watch_payload("m_axi_awlen", m_axi_awvalid, m_axi_awlen);
      watch_payload("m_axi_wdata", m_axi_wvalid, m_axi_wdata);
      watch_payload("m_axi_wlast", m_axi_wvalid, m_axi_wlast);
      watch_payload("m_axi_arid", m_axi_arvalid, m_axi_arid);
      watch_payload("m_axi_araddr", m_axi_arvalid, m_axi_araddr);
      watch_payload("m_axi_arlen", m_axi_arvalid, m_axi_arlen);
      watch_payload("prdata", apb_bus.psel && apb_bus.penable && apb_bus.pready, apb_bus.prdata);
      watch_payload("m_axis_trig_tdata", trigger_bus.tvalid, trigger_bus.tdata);
      watch_payload("m_axis_trig_tlast", trigger_bus.tvalid, trigger_bus.tlast);
    end
  end

  task automatic report_unknowns();
    foreach (unknown_cycles[name]) begin
      check(0, $sformatf("%s unknown in %0d cycles after reset", name, unknown_cycles[name]));
    end
    foreach (idle_payload_cycles[name]) begin
      $display("[%0d] tb: note: %s unknown while idle in %0d cycles", cycle, name,
               idle_payload_cycles[name]);
    end
    check(unknown_cycles.size() == 0, $sformatf(
          "%0d outputs unknown after reset", unknown_cycles.size()));
  endtask

  // Hold reset from an unknown start, then watch the outputs
  task automatic leave_reset();
    rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    watching = 1;
    $display("[%0d] tb: reset released after %0d cycles", cycle, reset_cycles);
  endtask

  // Outputs after reset from an unknown state
  task automatic test_xreset();
    leave_reset();
    repeat (WATCH_CYCLES) @(posedge clk);
    $display("[%0d] tb: %0d cycles watched after reset", cycle, WATCH_CYCLES);
  endtask

  // Register defaults and access, then a short stream into the time-major ring
  task automatic test_regs();
    bit [31:0] value;
    bit [31:0] packets;
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};
    longint unsigned tm_end;
    int tm_writes;
    int tm_unknown;

    leave_reset();
    repeat (8) @(posedge clk);

    // Check the defaults of the register map
    host.expect_read(REG_ID, 32'h4348_4C31);
    host.expect_read(REG_CONFIG, NUM_CHANNELS | (NUM_COARSE << 16), 32'h00FF_FFFF);
    host.expect_read(REG_CTRL, 32'h0, 32'h7);
    host.expect_read(REG_STATUS, 32'h1, 32'hF);
    host.expect_read(REG_IRQ_STATUS, 32'h0, 32'hF);
    host.expect_read(REG_FAULTS, 32'h0, 32'h3F);
    host.expect_read(REG_RESYNC_LIMIT, 32'd1024, 32'hFFFF);
    host.expect_read(REG_STALE_LIMIT, 32'd64, 32'hFFFF);
    host.expect_read(REG_NORM_CTRL, 32'h00FF_4006, 32'h00FF_FF0F);
    host.expect_read(REG_SEED_VAR, 32'd25600, 32'hFF_FFFF);
    $display("[%0d] tb: register defaults read", cycle);

    // Write and read back patterns, and refuse an unlisted address
    foreach (patterns[i]) begin
      host.write_ok(REG_BEAM_ID, patterns[i]);
      host.expect_read(REG_BEAM_ID, patterns[i] & 32'hFFFF);
      host.write_ok(REG_SPECTRUM_PERIOD, patterns[i]);
      host.expect_read(REG_SPECTRUM_PERIOD, patterns[i] & 32'hFF_FFFF);
    end
    host.expect_read_error(16'h0D8);
    check(host.wait_states == ACCESS_WAITS, $sformatf(
          "refused read took %0d wait states, expected %0d", host.wait_states, ACCESS_WAITS));
    host.write_ok(REG_BEAM_ID, 32'h0);
    check(host.wait_states == ACCESS_WAITS, $sformatf(
          "register write took %0d wait states, expected %0d", host.wait_states, ACCESS_WAITS));
    host.expect_read(REG_ID, 32'h4348_4C31);
    check(host.wait_states == ACCESS_WAITS, $sformatf(
          "register read took %0d wait states, expected %0d", host.wait_states, ACCESS_WAITS));
    $display("[%0d] tb: register patterns written and read back", cycle);

    // Program the rings and tables, then stream spectra
    settings.tm_tiles = 32;
    settings.place_rings(NUM_CHANNELS, NUM_COARSE);
    tables.make_default(254);
    host.reset_state();
    host.program_registers(settings);
    host.load_tables(tables);
    check(host.wait_states == TABLE_READ_WAITS, $sformatf(
          "table read took %0d wait states, expected %0d", host.wait_states, TABLE_READ_WAITS));
    host.swap_tables();
    $display("[%0d] tb: registers and tables loaded", cycle);

    // Send at the full rate
    source.period = FULL_RATE_PERIOD;
    host.set_enable(1);
    source.run(0, spectra);
    repeat (4 * NUM_CHANNELS) @(posedge clk);
    $display("[%0d] tb: %0d spectra sent", cycle, spectra);

    // Every packet is counted, none is refused, and the time-major ring holds the data
    host.read_counter(int'(EV_PACKETS), packets);
    check(source.packets_sent > 0 && packets == 32'(source.packets_sent), $sformatf(
          "PACKETS counter %0d, %0d packets sent", packets, source.packets_sent));
    for (int k = int'(EV_CRC_ERROR); k <= int'(EV_OVERFLOW); k++) begin
      host.read_counter(k, value);
      check(value == 0, $sformatf("counter %0d is %0d after a clean stream", k, value));
    end
    host.expect_read(REG_FAULTS, 32'h0, 32'h3F);
    tm_end = settings.tm_end(NUM_CHANNELS);
    tm_writes = 0;
    tm_unknown = 0;
    for (longint unsigned addr = settings.tm_base; addr < tm_end; addr += BEAT_BYTES) begin
      if (u_mem.store.written(addr)) begin
        tm_writes++;
        if ($isunknown(u_mem.store.read(addr))) tm_unknown++;
      end
    end
    check(tm_writes >= NUM_CHANNELS, $sformatf(
          "%0d time-major beats written, a whole tile is %0d", tm_writes, NUM_CHANNELS));
    check(tm_unknown == 0, $sformatf("%0d time-major beats hold unknown bits", tm_unknown));
    $display("[%0d] tb: %0d packets counted, %0d time-major beats written", cycle, packets,
             tm_writes);
    check(
        host.max_wait_states == TABLE_READ_WAITS, $sformatf(
        "at most %0d wait states in the test, expected %0d", host.max_wait_states, TABLE_READ_WAITS
        ));
  endtask

  task automatic report_and_finish();
    int total_checks;
    int total_errors;

    watching = 0;
    report_unknowns();
    total_checks = checks + host.checks + vbc.checks + u_mem.checks;
    total_errors = errors + host.errors + vbc.errors + u_mem.errors;
    $display(
        "[%0d] tb: test %s, tb %0d/%0d, host %0d/%0d, vbc %0d/%0d, memory %0d/%0d (checks/errors)",
        cycle, test_name, checks, errors, host.checks, host.errors, vbc.checks, vbc.errors,
        u_mem.checks, u_mem.errors);
    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    if (total_errors > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  initial begin
    source_bus.tvalid = 1'b0;
    source_bus.tdata  = '0;
    source_bus.tlast  = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("spectra=%d", spectra));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    $display("tb: gate-level test %s, seed %0d, %0d channels, %0d coarse DMs", test_name, seed,
             NUM_CHANNELS, NUM_COARSE);

    tables   = new(NUM_CHANNELS, NUM_COARSE);
    settings = new();
    source   = new(source_bus, tables, longint'(seed) * 3 + 1);
    u_mem.rng.reseed(longint'(seed) * 5 + 2);
    u_mem.store.rng.reseed(longint'(seed) * 7 + 3);
    host = new(apb_bus, u_mem.store, NUM_CHANNELS, NUM_COARSE);
    vbc  = new(trigger_bus, longint'(seed) * 11 + 4);
    host.idle_bus();
    trigger_bus.tready = 1'b0;

    fork
      vbc.run();
    join_none

    case (test_name)
      "xreset": test_xreset();
      "regs":   test_regs();
      default:  check(0, $sformatf("unknown test %s", test_name));
    endcase
    report_and_finish();
  end

  // Report progress and stop at the cycle limit
  initial begin
    #1;
    while (cycle < max_cycles) begin
      repeat (10_000) @(posedge clk);
      $display("[%0d] tb: running", cycle);
    end
    check(0, $sformatf("watchdog expired after %0d cycles", max_cycles));
    report_and_finish();
  end

endmodule

// Self-test of the testbench models

module tb_chl_env;
  import chl_pkg::*;
  import chl_env_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_COARSE = 8;

  logic clk = 0;
  logic rst_n = 0;
  int checks;
  int errors;
  int seed = 1;
  longint unsigned cycle;

  always #7.8125 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] selftest: %s", cycle, what);
    end
  endfunction

  // Packet path into a parsing sink
  chl_axis_bus source_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign source_bus.tready = rst_n;

  int sink_packets;
  int sink_good;
  int sink_bad_crc;
  int sink_structure_errors;
  longint sink_last_position;
  logic [63:0] sink_beats[$];
  bit sink_seen[longint unsigned];
  int sink_repeats;
  longint unsigned sink_newest;
  int sink_late;

  always @(posedge clk) begin
    if (rst_n && source_bus.tvalid && source_bus.tready) begin
      sink_beats.push_back(source_bus.tdata);
      if (source_bus.tlast) begin
        automatic logic [63:0] beat0 = sink_beats[0];
        automatic logic [63:0] beat1 = sink_beats.size() > 1 ? sink_beats[1] : 64'h0;
        automatic int count = int'(beat1[31:16]);
        automatic longint unsigned tag = longint'(beat0[47:0]) * MAX_CHANNELS + longint'(beat1[15:0]);
        sink_packets++;
        if (chl_header_crc(beat0, beat1) != beat1[63:48] || beat0[63:48] != 0) sink_bad_crc++;
        else if (sink_beats.size() != 2 + count / 8) sink_structure_errors++;
        else begin
          sink_good++;
          if (sink_seen.exists(tag)) sink_repeats++;
          sink_seen[tag] = 1;
          if (beat0[47:0] + 2 < sink_newest) sink_late++;
          if (beat0[47:0] > sink_newest) sink_newest = beat0[47:0];
        end
        sink_beats.delete();
      end
    end
  end

  // Trigger path into the controller model
  chl_axis_bus trigger_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Register host against a small register file
  chl_apb_bus apb_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic [31:0] regs[logic [15:0]];
  int apb_wait;

  assign apb_bus.pready = rst_n && apb_bus.psel && apb_bus.penable && (apb_bus.paddr != REG_TBL_DATA || apb_wait == 3);
  assign apb_bus.pslverr = apb_bus.pready && apb_bus.paddr >= 16'h200;

  always @(*) apb_bus.prdata = apb_bus.penable && regs.exists(apb_bus.paddr) ? regs[apb_bus.paddr] : 32'h0;

  always @(posedge clk) begin
    if (apb_bus.psel && apb_bus.penable && !apb_bus.pready) apb_wait <= apb_wait + 1;
    else apb_wait <= 0;
    if (apb_bus.pready && apb_bus.pwrite) regs[apb_bus.paddr] = apb_bus.pwdata;
  end
  assign apb_bus.irq = 1'b0;

  // Memory model and a small master
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready, rvalid, rready, rlast;
  logic [3:0] awid, bid, arid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [255:0] wdata, rdata;
  logic [1:0] bresp, rresp;

  chl_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(3'd5),
      .awburst(2'b01),
      .awcache(4'b0011),
      .awprot(3'b000),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb({32{1'b1}}),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(3'd5),
      .arburst(2'b01),
      .arcache(4'b0011),
      .arprot(3'b000),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast)
  );

  assign bready = rst_n;
  assign rready = rst_n;

  clocking cb @(posedge clk);
    input awready, wready, arready;
  endclocking

  logic [255:0] shadow[longint unsigned];
  longint unsigned read_addr[16];
  int read_len[16];
  int read_got[16];
  bit read_open[16];
  bit write_open[8];
  int read_order[$];
  int responses_by_id[$];
  int stray_r;
  int stray_b;
  int error_beats;
  int bursts_read;
  int interleaved;
  int last_rid = -1;

  function automatic logic [255:0] pattern(longint unsigned addr);
    return {8{addr[31:0] ^ 32'hA5A5_0000}};
  endfunction

  // Count read beats per ID and compare with what was written
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      if (!read_open[rid]) stray_r++;
      else begin
        automatic longint unsigned addr = read_addr[rid] + 32 * read_got[rid];
        if (rresp != 0) error_beats++;
        else if (shadow.exists(addr)) check(rdata == shadow[addr], $sformatf("read data at 0x%010h", addr));
        if (last_rid >= 0 && last_rid != rid && read_open[last_rid] && read_got[last_rid] > 0) interleaved++;
        last_rid = rid;
        read_got[rid]++;
        check(rlast == (read_got[rid] == read_len[rid]), "RLAST placement");
        if (read_got[rid] == read_len[rid]) begin
          read_open[rid] = 0;
          responses_by_id.push_back(rid);
          bursts_read++;
        end
      end
    end
    if (rst_n && bvalid && bready) begin
      if (!write_open[bid]) stray_b++;
      else write_open[bid] = 0;
    end
  end

  task automatic axi_write(int id, longint unsigned addr, int beats);
    @(cb);
    awvalid <= 1;
    awid <= 4'(id);
    awaddr <= 40'(addr);
    awlen <= 8'(beats - 1);
    write_open[id] = 1;
    do @(cb); while (!cb.awready);
    awvalid <= 0;
    for (int i = 0; i < beats; i++) begin
      wvalid <= 1;
      wdata <= pattern(addr + 32 * i);
      wlast <= i == beats - 1;
      shadow[addr+32*i] = pattern(addr + 32 * i);
      do @(cb); while (!cb.wready);
    end
    wvalid <= 0;
    wlast <= 0;
  endtask

  task automatic axi_read(int id, longint unsigned addr, int beats);
    @(cb);
    arvalid <= 1;
    arid <= 4'(id);
    araddr <= 40'(addr);
    arlen <= 8'(beats - 1);
    read_addr[id] = addr;
    read_len[id] = beats;
    read_got[id] = 0;
    read_open[id] = 1;
    read_order.push_back(id);
    do @(cb); while (!cb.arready);
    arvalid <= 0;
  endtask

  task automatic wait_cycles(int count, output bit done, input bit read_side);
    done = 0;
    for (int i = 0; i < count; i++) begin
      bit busy = 0;
      foreach (read_open[k]) if (read_open[k]) busy = 1;
      foreach (write_open[k]) if (write_open[k]) busy = 1;
      if (!busy) begin
        done = 1;
        return;
      end
      @(cb);
    end
  endtask

  // Tests
  task automatic test_crc();
    logic [7:0] text[$];
    string word = "123456789";
    for (int i = 0; i < word.len(); i++) text.push_back(word[i]);
    check(chl_crc16(text) == 16'h29B1, $sformatf("CRC check value 0x%04h", chl_crc16(text)));
  endtask

  task automatic test_tables();
    chl_tables tables = new(NUM_CHANNELS, NUM_COARSE);
    chl_tables reduced = new(NUM_CHANNELS, NUM_COARSE);
    int largest = 0;
    bit usual = 1;

    tables.make_default(254);
    for (int dm = 0; dm < tables.num_dms; dm++) begin
      check(tables.delay(0, dm) == 0, $sformatf("delay of channel 0 at DM %0d", dm));
      if (tables.max_delay(dm) > largest) largest = tables.max_delay(dm);
    end
    check(largest > 200 && largest <= 256, $sformatf("largest sweep %0d", largest));
    for (int c = 1; c < NUM_CHANNELS; c++)
      check(tables.delay(c, tables.num_dms - 1) >= tables.delay(c - 1, tables.num_dms - 1) - 1,
            $sformatf("delay falls at channel %0d", c));

    // Read the generated reduced-size set
    check(reduced.load("dv/tests/cases/tables_reduced.txt"), "reduced table file did not load");
    for (int s = 0; s < reduced.num_subbands; s++) usual &= reduced.k2[0] == 0 && reduced.k1[SUBBAND_CHANNELS*s] == 0;
    for (int dm = 1; dm < reduced.num_dms; dm++) usual &= reduced.dmf[dm] >= reduced.dmf[dm-1];
    check(usual && reduced.dmf[reduced.num_dms-1] > 0, "reduced table file: K1, K2 or DMF out of their usual form");
    $display("[%0d] selftest: tables, largest sweep %0d samples", cycle, largest);
  endtask

  task automatic test_source();
    chl_tables tables = new(NUM_CHANNELS, NUM_COARSE);
    chl_pkt_source source;
    int incomplete;
    int missing;

    tables.make_default(254);
    source = new(source_bus, tables, seed);
    source.loss_rate = 0.02;
    source.duplicate_rate = 0.02;
    source.reorder_depth = 4;
    source.crc_error_rate = 0.01;
    source.beam_error_rate = 0.01;
    source.add_gap(100, 20);
    source.add_pulse(150, 60, 8, 40.0);
    source.run(0, 300);
    repeat (4) @(cb);

    source.delivery_counts(incomplete, missing);
    $display("[%0d] selftest: source sent %0d packets, lost %0d, %0d repeats, %0d bad, %0d incomplete, %0d missing",
             cycle, source.packets_sent, source.packets_lost, source.duplicates_sent, source.bad_packets, incomplete,
             missing);
    check(sink_packets == source.packets_sent, $sformatf("sink saw %0d packets", sink_packets));
    check(sink_bad_crc + sink_structure_errors == source.bad_packets, $sformatf(
          "damaged packets: sink saw %0d bad CRC or beam, %0d bad length", sink_bad_crc, sink_structure_errors));
    check(sink_repeats == source.duplicates_sent, $sformatf("sink saw %0d repeats", sink_repeats));
    check(sink_late == 0, $sformatf("%0d packets reordered beyond the depth", sink_late));
    check(missing >= 20, "gap spectra not missing");
    check(source.packets_lost > 0 && source.duplicates_sent > 0, "impairments never drawn");
  endtask

  task automatic test_memory();
    bit done;
    chl_error_range range = new();

    u_mem.rng.reseed(seed);
    u_mem.latency_min = 32;
    u_mem.latency_max = 128;
    u_mem.withhold_percent = 50;

    // Write then read back eight bursts at once
    for (int id = 0; id < 8; id++) axi_write(id, 40'h80_0000_0000 + 4096 * id + 64, 8);
    wait_cycles(2000, done, 0);
    check(done, "writes not acknowledged");
    for (int id = 0; id < 16; id++) axi_read(id, 40'h80_0000_0000 + 4096 * (id % 8) + 64, 8);
    wait_cycles(4000, done, 1);
    check(done, "reads not answered");
    check(bursts_read == 16, $sformatf("%0d read bursts done", bursts_read));
    check(responses_by_id != read_order, "responses came back in request order");
    check(interleaved > 0, "read beats never interleaved");
    check(u_mem.max_reads_open == 16, $sformatf("at most %0d reads open", u_mem.max_reads_open));

    // Answer one read in a range with SLVERR
    range.low = 40'h80_0000_3000;
    range.high = 40'h80_0000_3FFF;
    range.reads = 1;
    range.remaining = 1;
    u_mem.error_ranges.push_back(range);
    axi_read(3, 40'h80_0000_3040, 4);
    axi_read(4, 40'h80_0000_3040, 4);
    wait_cycles(2000, done, 1);
    check(error_beats == 4, $sformatf("%0d error beats", error_beats));

    // Hold one response back, then let it arrive late
    u_mem.drop_reads = 1;
    u_mem.late_cycles = 600;
    axi_read(5, 40'h80_0000_0040, 2);
    wait_cycles(400, done, 1);
    check(!done, "held-back read answered early");
    wait_cycles(1000, done, 1);
    check(done, "late read never answered");

    // Strays
    u_mem.stray_reads = 2;
    u_mem.stray_writes = 1;
    repeat (50) @(cb);
    check(stray_r == 2 && stray_b == 1, $sformatf("strays seen: %0d R, %0d B", stray_r, stray_b));
    check(u_mem.errors == 0, $sformatf("memory model flagged %0d protocol errors", u_mem.errors));

    // Reports of the write bursts
    check(u_mem.store.reports.num() == 8, $sformatf("%0d write reports", u_mem.store.reports.num()));
    $display("[%0d] selftest: memory model, %0d checks of its own", cycle, u_mem.checks);
  endtask

  task automatic test_protocol_check();
    int errors_before = u_mem.errors;
    $display("[%0d] selftest: sending a read across 4 KB, one protocol error expected", cycle);
    u_mem.errors_expected = 1;
    axi_read(6, 40'h80_0000_0FC0, 8);
    repeat (300) @(cb);
    check(u_mem.errors == errors_before + 1, "4 KB crossing not flagged");
    u_mem.errors = errors_before;
    u_mem.errors_expected = 0;
  endtask

  task automatic test_host();
    chl_mem_store store = new();
    chl_apb_host host = new(apb_bus, store, NUM_CHANNELS, NUM_COARSE);
    chl_tables tables = new(NUM_CHANNELS, NUM_COARSE);
    bit [31:0] data;

    host.idle_bus();
    host.write_ok(REG_BEAM_ID, 32'h1234);
    host.expect_read(REG_BEAM_ID, 32'h1234);
    host.expect_write_error(16'h300, 0);
    host.expect_read_error(16'h204);
    host.write_ok(REG_TBL_DATA, 32'h55);
    check(host.wait_states == 3, $sformatf("TBL_DATA wait states %0d", host.wait_states));
    check(host.errors == 0, "host reported errors");

    // Ring read through the backdoor
    host.cand_base = 40'h80_1000_0000;
    host.cand_records = 4;
    for (int k = 0; k < 3; k++) store.write(host.cand_base + 32 * k, 256'(k + 100));
    regs[REG_CAND_WRITE_INDEX] = 3;
    host.service();
    check(host.records.num() == 3 && host.read_index == 3, "records read from the ring");
    check(regs[REG_CAND_READ_INDEX] == 3, "CAND_READ_INDEX not advanced");
    regs[REG_CAND_WRITE_INDEX] = 1;
    store.write(host.cand_base + 32 * 3, 256'(103));
    store.write(host.cand_base, 256'(104));
    host.service();
    check(host.records.num() == 5 && host.read_index == 1, "ring wrap");
    for (int k = 0; k < 5; k++) begin
      logic [255:0] record;
      void'(host.records.try_get(record));
      check(record == 256'(100 + k), $sformatf("record %0d out of order", k));
    end
  endtask

  task automatic test_vbc();
    chl_vbc vbc = new(trigger_bus, seed);
    vbc.ready_rate = 0.4;
    fork
      vbc.run();
    join_none
    @(trigger_bus.cb);
    for (int r = 0; r < 20; r++)
      for (int b = 0; b < 2; b++) begin
        trigger_bus.tvalid <= 1;
        trigger_bus.tdata <= 64'(r * 2 + b);
        trigger_bus.tlast <= b == 1;
        do @(trigger_bus.cb); while (!trigger_bus.cb.tready);
      end
    trigger_bus.tvalid <= 0;
    repeat (10) @(cb);
    check(vbc.received == 20 && vbc.errors == 0, $sformatf("controller took %0d records", vbc.received));
    for (int r = 0; r < 20; r++) begin
      logic [127:0] record;
      void'(vbc.records.try_get(record));
      check(record == {64'(2 * r + 1), 64'(2 * r)}, $sformatf("trigger record %0d", r));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    $display("selftest: seed %0d", seed);
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    wlast = 0;
    source_bus.tvalid = 0;
    source_bus.tlast = 0;
    trigger_bus.tvalid = 0;
    trigger_bus.tlast = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    test_crc();
    test_tables();
    test_source();
    test_memory();
    test_protocol_check();
    test_host();
    test_vbc();

    checks += u_mem.checks;
    errors += u_mem.errors;
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors > 0) $fatal(1, "selftest failed");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "selftest: watchdog expired");
  end
endmodule

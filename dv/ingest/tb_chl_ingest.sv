// Ingest unit testbench

module tb_chl_ingest;
  import chl_pkg::*;
  import ingest_model_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int MAX_CYCLES = 400000;
  localparam bit [15:0] BEAM = 16'hB3A7;
  localparam longint unsigned WRAP_START = (64'd1 << 48) - 40;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic next_bank;
  logic block_start;
  logic [INDEX_W-1:0] block_index;
  logic idle;
  logic [NUM_EVENTS-1:0] events;

  chl_spec_if spec ();

  chl_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .spec_out(spec),
      .next_bank(next_bank),
      .block_start(block_start),
      .block_index(block_index),
      .idle(idle),
      .events(events)
  );

  ingest_model model;
  int unsigned seed;
  bit trace;
  longint unsigned cycle;
  `include "chl_tb_results.svh"
  int ready_percent;
  int unsigned dut_counts[NUM_EVENTS];
  longint unsigned next_spectrum;

  // Monitor state
  spectrum received[$];
  spectrum building;
  bit block_bank_known;
  bit block_bank;
  bit start_banks[$];
  longint unsigned start_indices[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      stop_at_watchdog();
    end
  end

  // Count events and record block starts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_EVENTS; k++) if (events[k]) dut_counts[k]++;
      if (block_start) begin
        start_banks.push_back(next_bank);
        start_indices.push_back(block_index);
      end
    end
  end

  // Toggle the bank input at random
  always @(negedge clk) begin
    next_bank  <= $urandom_range(1, 0) == 1;
    spec.ready <= $urandom_range(99, 0) < ready_percent;
  end

  // Collect released spectra
  always @(posedge clk) begin
    if (rst_n && spec.valid && spec.ready) begin
      spec_beat_t beat;
      beat = spec.beat;
      if (beat.kind == SPEC_FILL || beat.group == 0) begin
        if (beat.index[7:0] == 0) begin
          if (start_indices.size() == 0) begin
            check(0, $sformatf("no block start before spectrum %0h", beat.index));
          end else begin
            check(start_indices[0] == beat.index, $sformatf(
                  "block start index %0h, spectrum %0h", start_indices[0], beat.index));
            block_bank = start_banks[0];
            block_bank_known = 1'b1;
            void'(start_indices.pop_front());
            void'(start_banks.pop_front());
          end
        end
        building = new(beat.index);
        building.restart = beat.restart;
        building.fill = beat.kind == SPEC_FILL;
      end
      if (block_bank_known && beat.bank != block_bank) begin
        check(0, $sformatf("bank of spectrum %0h", beat.index));
      end
      if (beat.kind == SPEC_GROUP) begin
        building.present[beat.group] = beat.present;
        building.invalid[beat.group] = beat.invalid;
        building.data[beat.group] = beat.data;
      end
      if (beat.last) received.push_back(building);
    end
  end

  // Compare released spectra with the model
  task automatic compare_spectra();
    while (received.size() > 0 && model.expected.size() > 0) begin
      spectrum got;
      spectrum want;
      bit same;
      got  = received.pop_front();
      want = model.expected.pop_front();
      same = got.index == want.index && got.fill == want.fill && got.restart == want.restart;
      if (same && !want.fill) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (got.present[g] != want.present[g]) same = 0;
          else if (want.present[g] && (got.invalid[g] != want.invalid[g] ||
                                       got.data[g] != want.data[g]))
            same = 0;
        end
      end
      check(same, $sformatf(
            "spectrum %0h fill %0d restart %0d present %h, expected %0h fill %0d restart %0d present %h",
            got.index,
            got.fill,
            got.restart,
            got.present[NUM_GROUPS-1:0],
            want.index,
            want.fill,
            want.restart,
            want.present[NUM_GROUPS-1:0]
            ));
    end
  endtask

  always @(posedge clk) begin
    model.clock();
    compare_spectra();
  end

  // Drive one packet, with its error if any
  task automatic send(packet pkt, int gap_max = 2);
    bit [63:0] beat0;
    bit [63:0] beat1;
    int beats;
    beat0 = {pkt.beam, pkt.index48[47:0]};
    beat1 = {16'h0, 15'h0, pkt.invalid, pkt.count[15:0], pkt.first[15:0]};
    beat1[63:48] = header_crc(beat0, beat1);
    if (pkt.error == ERR_CRC) beat1[63:48] ^= 16'h0100;
    beats = pkt.count / 8;

    drive(beat0, pkt.error == ERR_TLAST_HDR0);
    if (pkt.error != ERR_TLAST_HDR0) begin
      drive(beat1, pkt.error == ERR_TLAST_HDR1);
      if (pkt.error != ERR_TLAST_HDR1) begin
        for (int k = 0; k < beats; k++) begin
          bit last;
          last = k == beats - 1;
          if (pkt.error == ERR_TLAST_EARLY) last = k == beats - 2;
          if (pkt.error == ERR_TLAST_MISSING) last = 0;
          drive(pkt.payload[k], last);
          if (last) break;
        end
        if (pkt.error == ERR_TLAST_MISSING) begin
          drive({$urandom, $urandom}, 1'b0);
          drive({$urandom, $urandom}, 1'b1);
        end
      end
    end
    if (cfg.enable) model.packet_end(pkt);
    repeat ($urandom_range(gap_max, 0)) @(negedge clk);
  endtask

  // Drive on the falling edge, so that the beat is stable when the design samples it
  task automatic drive(bit [63:0] data, bit last);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tlast  = last;
    if (trace) $display("[%0d] beat %h last %0d", cycle, data, last);
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
  endtask

  function automatic packet make(longint unsigned index, int first, int count);
    packet pkt = new(index, BEAM, first, count);
    pkt.invalid = $urandom_range(99, 0) < 3;
    return pkt;
  endfunction

  // Split spectra into packets, shuffle up to four deep, lose and repeat a few
  task automatic traffic(int spectra, int loss_per_mille, int dup_per_mille, int depth,
                         int gap_max = 2);
    packet list[$];
    int delay[$];
    for (int s = 0; s < spectra; s++) begin
      int split;
      int size;
      split = $urandom_range(9, 0);
      size  = split == 0 ? 256 : (split == 1 ? 64 : 128);
      for (int first = 0; first < NUM_CHANNELS; first += size) begin
        if ($urandom_range(999, 0) >= loss_per_mille)
          list.push_back(make(next_spectrum, first, size));
      end
      next_spectrum++;
    end
    // Sort by position plus a random delay, so that no packet moves more than depth places
    for (int i = 0; i < list.size(); i++) delay.push_back(i + $urandom_range(depth, 0));
    for (int i = 1; i < list.size(); i++) begin
      for (int j = i; j > 0 && delay[j-1] > delay[j]; j--) begin
        packet held;
        int key;
        held = list[j];
        key = delay[j];
        list[j] = list[j-1];
        delay[j] = delay[j-1];
        list[j-1] = held;
        delay[j-1] = key;
      end
    end

    // Repeat a packet only after the release has caught up, so that the outcome does not
    // depend on how far it lags
    for (int i = 0; i < list.size(); i++) begin
      send(list[i], gap_max);
      if ($urandom_range(999, 0) < dup_per_mille) begin
        wait_quiet();
        send(list[i], gap_max);
      end
    end
  endtask

  task automatic idle_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until the output has been quiet for a while, so that every release has run
  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = spec.valid ? 0 : quiet + 1;
    end
  endtask

  // Start a phase once the design has released everything that the model has
  task automatic phase(string name);
    wait_quiet();
    compare_spectra();
    check(model.expected.size() == 0 && received.size() == 0, $sformatf(
          "%0d spectra released by the model but not by the design", model.expected.size()));
    $display("[%0d] %s", cycle, name);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!idle || waited < 4) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic apply_config();
    model.beam_id = cfg.beam_id;
    model.resync_limit = int'(cfg.resync_limit);
    model.stale_limit = int'(cfg.stale_limit);
    model.spectrum_period = int'(cfg.spectrum_period);
  endtask

  // Send a stale run that restarts the stream at the block of spectrum index + offset
  task automatic stale_run(longint unsigned index, int offset);
    for (int i = 0; i <= int'(cfg.stale_limit); i++) send(make(index + offset + i, 0, 128));
  endtask

  // Stop the stream and wait until the design is idle
  task automatic disable_stream();
    cfg.enable = 1'b0;
    model.stop();
    wait_idle();
    check(idle, "idle after disable");
  endtask

  // Check that restarts which find no block in progress jump at once and release no fills
  task automatic restart_cases();
    longint unsigned block;
    packet pkt;
    int missing;

    phase("stale run at a block boundary, then a jump ahead");
    cfg.enable = 1'b1;
    block = 64'h2_0000_0000;
    next_spectrum = block - 40;
    traffic(40, 0, 0, 0);
    wait_quiet();
    missing = dut_counts[int'(EV_MISSING)];
    stale_run(block - 256, 8);
    wait_quiet();
    check(received.size() == 0 && model.expected.size() == 0,
          "no release after a stale run at a block boundary");
    next_spectrum = block + 768;
    traffic(20, 0, 0, 1);
    wait_quiet();
    compare_spectra();
    check(dut_counts[int'(EV_MISSING)] == missing, $sformatf(
          "%0d fills after the stale run and the jump, expected none",
          dut_counts[int'(EV_MISSING)] - missing
          ));

    phase("stale run in mid-block, then a jump ahead");
    stale_run(block, 8);
    wait_quiet();
    next_spectrum = block + 1280;
    missing = dut_counts[int'(EV_MISSING)];
    traffic(10, 0, 0, 1);
    wait_quiet();
    compare_spectra();
    check(dut_counts[int'(EV_MISSING)] == missing, $sformatf(
          "%0d fills after the jump from the stale run's block, expected none",
          dut_counts[int'(EV_MISSING)] - missing
          ));

    phase("restart by distance right after start");
    disable_stream();
    cfg.enable = 1'b1;
    block = 64'h3_0000_0000;
    send(make(block + 3, 0, 128));
    send(make(block + 2048 + 5, 0, 128));
    next_spectrum = block + 2048 + 6;
    traffic(10, 0, 0, 1);

    phase("restart by distance into the slot that the restart empties");
    block = 64'h3_0000_1000;
    send(make(block + 3, 0, 128));
    wait_quiet();
    send(make(block + 3, 128, 128));
    send(make(block + 1280 + 3, 0, 128));
    send(make(block + 1280 + 3, 128, 128));
    next_spectrum = block + 1280 + 4;
    traffic(10, 0, 0, 1);

    phase("abandoned restart packet written over a complete spectrum");
    block = 64'h3_0000_2000;
    send(make(block + 3, 0, 128));
    wait_quiet();
    send(make(block + 3, 128, 128));
    pkt = make(block + 1280 + 3, 0, 128);
    pkt.error = ERR_TLAST_EARLY;
    send(pkt);
    next_spectrum = block + 4;
    traffic(10, 0, 0, 1);

    phase("abandoned restart packet written over every group of its slot");
    block = 64'h3_0000_3000;
    send(make(block + 5, 0, 256));
    wait_quiet();
    pkt = make(block + 1280 + 5, 0, 256);
    pkt.error = ERR_TLAST_MISSING;
    send(pkt);
    next_spectrum = block + 6;
    traffic(10, 0, 0, 1);

    phase("restart by distance into a held slot with a block in progress");
    block = next_spectrum + 2048 - next_spectrum % 16;
    send(make(next_spectrum + 3, 0, 128));
    send(make(block + (next_spectrum + 3) % 16, 0, 128));
    wait_quiet();
    next_spectrum = block + (next_spectrum + 3) % 16 + 1;
    traffic(10, 0, 0, 1);

    phase("restart by distance right after another restart");
    block = 64'h3_0000_4000;
    send(make(block + 2, 0, 128));
    send(make(block + 4096 + 6, 128, 128));
    idle_cycles(400);
    send(make(block + 8192 + 4, 0, 128));
    idle_cycles(100);
    next_spectrum = block + 8192 + 5;
    traffic(10, 0, 0, 1);

    phase("stale run right after a restart by distance");
    block = 64'h3_0001_0000;
    send(make(block + 4, 0, 128));
    stale_run(block - 1024, 9);
    idle_cycles(100);
    stale_run(block - 4096, 10);
    idle_cycles(100);
    next_spectrum = block + 8192;
    traffic(10, 0, 0, 1);

    // Count the fills of the block that the stale run completes, then none after the jump
    phase("disable right after a stale run");
    missing = dut_counts[int'(EV_MISSING)] + 256 - int'(next_spectrum % 256);
    stale_run(next_spectrum - 700, 10);
    idle_cycles(20);
    disable_stream();
    compare_spectra();
    check(dut_counts[int'(EV_MISSING)] == missing, $sformatf(
          "%0d fills up to the disable right after a stale run, expected %0d",
          dut_counts[int'(EV_MISSING)],
          missing
          ));

    phase("disable right after a restart by distance");
    cfg.enable = 1'b1;
    block = 64'h4_0000_0000;
    traffic(1, 0, 0, 0);
    send(make(block + 3, 0, 128));
    idle_cycles(20);
    disable_stream();
    phase("restart cases done");
  endtask

  initial begin
    packet pkt;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_chl_ingest: seed %0d, %0d channels", seed, NUM_CHANNELS);
    model = new(NUM_CHANNELS);
    cycle = 0;
    ready_percent = 100;
    block_bank_known = 1'b0;
    foreach (dut_counts[k]) dut_counts[k] = 0;
    cfg = '0;
    cfg.beam_id = BEAM;
    cfg.resync_limit = 16'd64;
    cfg.stale_limit = 16'd4;
    cfg.spectrum_period = '0;
    apply_config();
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(s_axis_tready, "tready high after reset");
    check(idle, "idle after reset");

    $display("[%0d] packets while disabled", cycle);
    next_spectrum = 64'h1000;
    traffic(4, 0, 0, 0);
    idle_cycles(50);
    check(idle, "idle while disabled");

    $display("[%0d] in-order traffic across the 48-bit wrap", cycle);
    cfg.enable = 1'b1;
    next_spectrum = WRAP_START;
    traffic(60, 0, 0, 0);

    phase("reordering, duplicates and loss");
    traffic(300, 10, 5, 4);

    phase("header and length errors");
    for (int e = 0; e < 9; e++) begin
      traffic(2, 0, 0, 0);
      pkt = make(next_spectrum, 0, 128);
      case (e)
        0: pkt.error = ERR_CRC;
        1: pkt.beam = BEAM ^ 16'h0001;
        2: pkt.first = 4;
        3: begin
          pkt.count = 0;
          pkt.error = ERR_TLAST_HDR1;
        end
        4: pkt = make(next_spectrum, 128, 192);
        5: pkt.error = ERR_TLAST_HDR0;
        6: pkt.error = ERR_TLAST_HDR1;
        7: pkt.error = ERR_TLAST_EARLY;
        default: pkt.error = ERR_TLAST_MISSING;
      endcase
      send(pkt);
    end
    traffic(10, 0, 0, 0);

    phase("gap longer than the window");
    next_spectrum += 20;
    traffic(20, 0, 0, 1);

    phase("overflow: a jump of 16 while the head holds data");
    idle_cycles(100);
    send(make(next_spectrum, 0, 128));
    idle_cycles(100);
    send(make(next_spectrum + 16, 0, 128));
    phase("traffic after the overflow");
    next_spectrum += 17;
    traffic(10, 0, 0, 0);

    phase("stale packets");
    idle_cycles(100);
    for (int i = 0; i < 3; i++) send(make(next_spectrum - 30 + i, 0, 128));
    traffic(10, 0, 0, 0);

    phase("resync after a jump past the limit");
    idle_cycles(100);
    next_spectrum += 1000;
    send(make(next_spectrum, 128, 128));
    idle_cycles(800);
    traffic(20, 0, 0, 2);

    phase("restart after a run of stale packets");
    idle_cycles(100);
    next_spectrum -= 500;
    for (int i = 0; i < 5; i++) send(make(next_spectrum + i, 0, 128));
    idle_cycles(800);
    next_spectrum += 5;
    traffic(20, 0, 0, 2);

    phase("pacing clock during an outage");
    cfg.spectrum_period = 24'd60;
    apply_config();
    idle_cycles(3000 + 30 - model.pace_count);
    cfg.spectrum_period = '0;
    apply_config();
    phase("traffic after the outage");
    next_spectrum = model.newest + 3;
    traffic(20, 0, 0, 1);

    phase("back-pressure from the normalizer");
    ready_percent = 50;
    traffic(40, 10, 0, 2, 40);
    idle_cycles(400);
    ready_percent = 100;

    phase("disable in mid-block");
    traffic(5, 0, 0, 0);
    idle_cycles(20);
    cfg.enable = 1'b0;
    model.stop();
    traffic(3, 0, 0, 0);
    wait_idle();
    check(idle, "idle after disable");

    phase("enable again");
    cfg.enable = 1'b1;
    next_spectrum += 3000;
    traffic(30, 10, 0, 2);
    idle_cycles(20);
    cfg.enable = 1'b0;
    model.stop();
    wait_idle();
    idle_cycles(20);

    restart_cases();

    // Final comparison
    compare_spectra();
    check(received.size() == 0, $sformatf("%0d spectra not expected", received.size()));
    check(model.expected.size() == 0, $sformatf("%0d spectra not released", model.expected.size()));
    for (int k = 0; k < NUM_EVENTS; k++) begin
      event_e name;
      name = event_e'(k);
      check(dut_counts[k] == model.counts[k], $sformatf(
            "counter %s: %0d, expected %0d", name.name(), dut_counts[k], model.counts[k]));
      if (model.counts[k] != 0) $display("  counter %s %0d", name.name(), model.counts[k]);
    end
    finish_test("tb_chl_ingest");
  end

endmodule

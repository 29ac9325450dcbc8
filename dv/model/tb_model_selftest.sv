// Reference model self-test

module tb_model_selftest;
  import chl_pkg::*;
  import chl_model_pkg::*;

  parameter int CHANNELS = 256;
  parameter int COARSE = 8;
  localparam longint unsigned TM_BASE = 64'h10_0000_0000;
  localparam longint unsigned S1_BASE = 64'h20_0000_0000;
  localparam longint unsigned CAND_BASE = 64'h30_0000_0000;

  int passed = 0;
  int failed = 0;
  int seed = 1;
  string table_path = "build/model/model_selftest_tables.txt";
  string dump_dir = "";

  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen == expected) begin
      passed++;
      $display("selftest: pass %s = %0d", what, seen);
    end else begin
      failed++;
      $display("selftest: FAIL %s = %0d, expected %0d", what, seen, expected);
    end
  endfunction

  function automatic void expect_true(string what, bit condition);
    expect_equal(what, condition, 1);
  endfunction

  // Build a packet with a correct header CRC unless told otherwise
  function automatic void make_packet(output logic [63:0] beats[$], input longint unsigned index,
                                      input int first, input int count, input int spectrum,
                                      input bit bad_crc = 0);
    logic [63:0] beat0;
    logic [63:0] beat1;
    beats.delete();
    beat0 = {16'h0000, index[47:0]};
    beat1 = {16'h0000, 16'h0000, 16'(count), 16'(first)};
    beat1[63:48] = header_crc(beat0, beat1) ^ (bad_crc ? 16'h0001 : 16'h0000);
    beats.push_back(beat0);
    beats.push_back(beat1);
    for (int k = 0; k < count / GROUP_CHANNELS; k++) begin
      logic [63:0] payload;
      for (int j = 0; j < GROUP_CHANNELS; j++) payload[8*j+:8] = 8'(sample_of(spectrum));
      beats.push_back(payload);
    end
  endfunction

  function automatic int sample_of(int spectrum);
    return 100 + ((spectrum * 7) % 23);
  endfunction

  function automatic void send(chl_ref_model model, longint unsigned index, int half,
                               bit bad_crc = 0);
    logic [63:0] beats[$];
    make_packet(beats, index, half * (CHANNELS / 2), CHANNELS / 2, int'(index % 32), bad_crc);
    model.packet(beats);
  endfunction

  // CRC-16/CCITT-FALSE check value
  task automatic test_crc();
    string text;
    logic [15:0] crc;
    text = "123456789";
    crc  = 16'hFFFF;
    for (int k = 0; k < text.len(); k++) crc = crc16_byte(crc, text[k]);
    expect_equal("crc of 123456789", crc, 16'h29B1);
  endtask

  task automatic test_gain();
    expect_equal("G(0)", gain(0), 1048575);
    expect_equal("G(1)", gain(1), 1048575);
    expect_equal("G(4)", gain(4), 524288);
    expect_equal("G(256)", gain(256), 65536);
    expect_equal("G(257)", gain(257), 65536);
    expect_equal("G(1000)", gain(1000), 33158);
    expect_equal("G(25600)", gain(25600), 6553);
    expect_equal("G(2^24-1)", gain(24'hFFFFFF), 256);
    expect_equal("isqrt(2^50)", isqrt(64'd1 << 50), 64'd1 << 25);
    expect_equal("isqrt(1044480)", isqrt(1044480), 1021);
  endtask

  task automatic test_delays();
    chl_model_cfg cfg;
    cfg = new(CHANNELS, COARSE);
    cfg.dmc[1] = 65535;
    cfg.k1[3] = 65535;
    cfg.dmc[2] = 1000;
    cfg.k1[4] = 3000;
    expect_equal("delta1 clamped", cfg.delta1(3, 1), 511);
    expect_equal("delta1 rounded", cfg.delta1(4, 2), 46);
    cfg.dmf[31] = 65535;
    cfg.k2[2]   = 65535;
    expect_equal("u clamped", cfg.raw_delta2(2, 31), DELAY2_MAX);
    cfg.dmf[15] = 20000;
    cfg.dmf[0]  = 0;
    cfg.k2[1]   = 6553;
    expect_equal("delta2 top", cfg.delta2(1, 15), 2000);
    expect_equal("delta2 spread clamp", cfg.delta2(1, 0), 1872);
    cfg.dmf[5] = 30000;
    expect_equal("delta2 top clamp", cfg.delta2(1, 5), 2000);
  endtask

  // Alternating +-4 for one block, then a spike of 40 at t = 100
  task automatic test_boxcar();
    chl_bxs_model bxs;
    int value[];
    bit flag[];
    int thresh[7];
    hit_t hits[$];
    bxs   = new(1);
    value = new[BLOCK_SPECTRA];
    flag  = new[BLOCK_SPECTRA];
    foreach (thresh[w]) thresh[w] = 1536;
    foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;

    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
    expect_equal("first block hits", hits.size(), 0);
    expect_equal("first block mu", bxs.mu[0], 0);
    expect_equal("first block sigma", bxs.sigma[0], 1024);
    expect_true("first block valid", bxs.valid[0]);

    value[100] = 40;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 256, 0, 0, hits);
    expect_equal("spike hits", hits.size(), 2);
    if (hits.size() == 2) begin
      expect_equal("spike hit 0 t", hits[0].time_offset, 100);
      expect_equal("spike hit 0 width code", hits[0].width_code, 0);
      expect_equal("spike hit 0 snr", hits[0].snr, 2560);
      expect_equal("spike hit 1 t", hits[1].time_offset, 101);
      expect_equal("spike hit 1 width code", hits[1].width_code, 1);
      expect_equal("spike hit 1 snr", hits[1].snr, 1629);
    end
    expect_equal("clipped block mu", bxs.mu[0], -4);
    expect_equal("clipped block sigma", bxs.sigma[0], 1021);
    expect_true("clip stays on", !bxs.clip_off_next[0]);

    // Flag one sample and no boxcar over it may pass
    hits.delete();
    flag[100] = 1;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 512, 0, 0, hits);
    expect_equal("flagged spike hits", hits.size(), 0);

    // Turn the clip off once more than OUT_FRAC / 256 of the samples lie outside, on either side
    for (int c = 0; c < 3; c++) begin
      int high_count;
      int low_count;
      high_count = c == 0 ? 27 : (c == 1 ? 13 : 14);
      low_count  = c == 0 ? 0 : 13;
      bxs = new(1);
      foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;
      foreach (flag[t]) flag[t] = 0;
      hits.delete();
      bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
      for (int k = 0; k < high_count; k++) value[8*k+2] = 40;
      for (int k = 0; k < low_count; k++) value[8*k+6] = -40;
      bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 256, 0, 0, hits);
      expect_equal($sformatf("clip off after %0d high and %0d low outliers", high_count, low_count),
                   bxs.clip_off_next[0], c != 1);
    end

    // Hold the block mean to zero and the mean in use, widened by sigma / 4
    bxs = new(1);
    foreach (flag[t]) flag[t] = 0;
    hits.delete();
    foreach (value[t]) value[t] = (t % 2 == 0) ? 6 : -2;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
    expect_equal("mean taken whole without statistics", bxs.mu[0], 512);
    bxs = new(1);
    foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
    foreach (value[t]) value[t] = (t % 2 == 0) ? 6 : -2;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 256, 0, 0, hits);
    expect_equal("mean held above zero", bxs.mu[0], 256);
    expect_equal("sigma kept whole", bxs.sigma[0], 1024);
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 512, 0, 0, hits);
    expect_equal("mean inside the widened range", bxs.mu[0], 512);
    foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 768, 0, 0, hits);
    expect_equal("mean back to zero", bxs.mu[0], 0);
    foreach (value[t]) value[t] = (t % 2 == 0) ? 2 : -6;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 1024, 0, 0, hits);
    expect_equal("negative mean held", bxs.mu[0], -256);
    foreach (value[t]) value[t] = (t % 2 == 0) ? 5 : -3;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 1280, 0, 0, hits);
    expect_equal("mean at the high bound", bxs.mu[0], 256);

    // Clear the statistics after a block without enough samples
    foreach (flag[t]) flag[t] = t >= 100;
    bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 1536, 0, 0, hits);
    expect_true("short block not valid", !bxs.valid[0]);
    expect_equal("short block mu", bxs.mu[0], 0);
    expect_equal("short block sigma", bxs.sigma[0], 0);
  endtask

  // Absorb the span hits of a storm veto in the next two blocks, before every other clustering step
  task automatic test_span();
    chl_clu_model clu;
    longint unsigned next_sequence;
    logic [255:0] records[$];
    cand_record_t record;
    clu = new(8, 16, 2);
    next_sequence = 0;

    // Veto block 768 for a storm of three opened clusters, which sets E to 1023
    clu.start_block(768);
    clu.hit(1, 770, 0, 900, 10);
    clu.hit(40, 780, 0, 900, 10);
    clu.hit(80, 1014, 0, 900, 10);
    clu.block_end(0, next_sequence, records);
    expect_equal("span storm records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("span storm flags", record.flags, 8'h09);
    end
    expect_equal("span end after the storm", clu.span_end, 1023);
    expect_equal("absorbing blocks after the storm", clu.span_blocks, 2);
    expect_equal("short list after the storm", clu.short_list.size(), 3);

    // Take the bound exactly: a boxcar of 8 ending at 1130 in a trial of sweep 100 holds spectrum 1023
    records.delete();
    clu.storm_limit = 4096;
    clu.start_block(1024);
    expect_true("first block after the storm absorbing", clu.absorbing);
    clu.hit(20, 1130, 3, 900, 100);
    expect_equal("span hit on the bound", clu.span_hits, 1);
    expect_equal("span hit opens no cluster", clu.open_count(), 0);
    expect_equal("span hit is no event", clu.events, 0);
    clu.hit(20, 1131, 3, 900, 100);
    expect_equal("hit one past the bound not a span hit", clu.span_hits, 1);
    expect_equal("hit one past the bound opens", clu.open_count(), 1);
    clu.dm_end(20);

    // Keep a brighter span hit inside a cluster's window out of the cluster and its peak
    clu.hit(50, 1200, 0, 1000, 150);
    clu.hit(51, 1183, 0, 5000, 160);
    expect_equal("span hit in the window", clu.span_hits, 2);
    clu.hit(51, 1184, 0, 900, 160);
    expect_equal("span hit joins no cluster", clu.open_slot[1].count, 2);
    expect_equal("span hit never the peak", clu.open_slot[1].peak_snr, 1000);
    expect_equal("span hit leaves the time range", clu.open_slot[1].time_low, 1184);
    clu.dm_end(51);

    // Test the span ahead of the short list, and count a span hit apart from ABSORBED
    clu.hit(80, 1026, 0, 900, 10);
    expect_equal("span hit ahead of the short list", clu.span_hits, 3);
    expect_equal("span hit not absorbed", clu.absorbed, 0);
    clu.hit(80, 1027, 0, 900, 0);
    expect_equal("hit past the span absorbed by the list", clu.absorbed, 1);
    clu.dm_end(80);

    // Leave a narrow span hit out of the trial's narrow tracking
    clu.hit(100, 1030, 0, 900, 10);
    clu.hit(100, 1100, 6, 900, 10);
    clu.hit(100, 1150, 0, 900, 10);
    expect_equal("span hits of the first absorbing block", clu.span_hits, 4);
    expect_equal("narrow hit after a span hit no event", clu.events, 3);
    clu.dm_end(100);

    // Split a run begun by span hits at a taken hit 229 samples after the first span hit
    clu.hit(109, 1257, 0, 900, 230);
    expect_equal("cluster before the span run", clu.events, 4);
    for (int k = 0; k < 16; k++) clu.hit(110, 1030 + 15 * k, 0, 900, 235);
    expect_equal("span hits of the run", clu.span_hits, 20);
    expect_equal("span hits extend the run but count no event", clu.events, 4);
    clu.hit(110, 1259, 0, 800, 235);
    expect_equal("taken hit splits the run of span hits", clu.events, 5);
    expect_equal("taken hit joins the cluster", clu.open_slot[1].count, 2);
    clu.block_end(0, next_sequence, records);
    expect_equal("records of the first absorbing block", records.size(), 4);
    expect_equal("one absorbing block left", clu.span_blocks, 1);

    // Veto the second absorbing block for a storm, which moves E to 1535 and counts its span hit
    records.delete();
    clu.storm_limit = 2;
    clu.start_block(1280);
    expect_true("second block after the storm absorbing", clu.absorbing);
    clu.hit(10, 1300, 0, 900, 277);
    clu.hit(10, 1301, 0, 900, 277);
    expect_equal("span hit of the second absorbing block", clu.span_hits, 1);
    clu.hit(30, 1400, 0, 900, 10);
    clu.hit(60, 1400, 0, 900, 10);
    clu.hit(90, 1400, 0, 900, 10);
    clu.block_end(0, next_sequence, records);
    expect_equal("second storm records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("second storm flags", record.flags, 8'h09);
      expect_equal("second storm hits with the span hits", record.hits, 5);
    end
    expect_equal("span end moved by the second storm", clu.span_end, 1535);
    expect_equal("absorbing blocks started again", clu.span_blocks, 2);

    // Absorb on the moved bound for two blocks. In the third, only a trial whose sweep is below the
    // sweep bound still absorbs, and a trial of a longer sweep on the same bound does not.
    clu.storm_limit = 4096;
    for (int block = 1; block <= 3; block++) begin
      longint unsigned index;
      index = 1280 + 256 * block;
      records.delete();
      clu.start_block(index);
      expect_equal($sformatf("block %0d after the second storm absorbing", block), clu.absorbing, block < 3);
      clu.hit(120, index + 100, 2, 900, index + 100 - 1535 - 3);
      clu.hit(121, index + 101, 2, 900, index + 100 - 1535 - 3);
      expect_equal($sformatf("span hits of block %0d after the second storm", block), clu.span_hits, 1);
      if (block == 3) begin
        clu.hit(300, index + 150, 2, 900, 2600);
        expect_equal("long-sweep hit of the third block taken", clu.span_hits, 1);
      end
      clu.block_end(0, next_sequence, records);
    end

    // Set no span at an overflow veto, and leave the span of a storm as it is
    for (int storm_first = 0; storm_first <= 1; storm_first++) begin
      clu = new(8, 16, storm_first ? 2 : 4096);
      records.delete();
      clu.start_block(0);
      if (storm_first) begin
        for (int k = 0; k < 3; k++) clu.hit(20 * k, 10, 0, 900, 0);
        clu.block_end(0, next_sequence, records);
        clu.storm_limit = 4096;
        clu.start_block(256);
      end
      for (int k = 0; k < 34; k++) clu.hit(20 * k + 5, 300, 0, 900, 0);
      clu.block_end(0, next_sequence, records);
      record = records[records.size()-1];
      expect_equal($sformatf("overflow flags, storm before %0d", storm_first), record.flags, 8'h11);
      expect_equal($sformatf("span end after the overflow, storm before %0d", storm_first), clu.span_end,
                   storm_first ? 255 : 0);
      expect_equal($sformatf("absorbing blocks after the overflow, storm before %0d", storm_first), clu.span_blocks,
                   storm_first);
    end

    // Set the span at a storm that overflows as well
    clu = new(8, 16, 2);
    records.delete();
    clu.start_block(512);
    for (int k = 0; k < 34; k++) clu.hit(20 * k, 600, 0, 900, 0);
    clu.block_end(0, next_sequence, records);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("storm and overflow flags", record.flags, 8'h19);
    end
    expect_equal("span end after storm and overflow", clu.span_end, 767);
    expect_equal("absorbing blocks after storm and overflow", clu.span_blocks, 2);

    // Clear the span at a block that starts the stream
    clu.storm_limit = 4096;
    records.delete();
    clu.start_block(4096, 1);
    expect_true("stream start not absorbing", !clu.absorbing);
    clu.hit(3, 700, 0, 900, 8000);
    expect_equal("stream start span hits", clu.span_hits, 0);
    expect_equal("stream start clears the span", clu.span_blocks, 0);
  endtask

  // Take the next mean unheld exactly when the trial's samples reach the last storm-vetoed spectrum
  task automatic test_span_mean();
    chl_bxs_model bxs;
    int value[];
    bit flag[];
    int thresh[7];
    hit_t hits[$];
    value = new[BLOCK_SPECTRA];
    flag  = new[BLOCK_SPECTRA];
    foreach (thresh[w]) thresh[w] = 1536;

    // A block of mean 2 after one of mean 0: held to 256 below the span, 512 within it
    for (int c = 0; c < 6; c++) begin
      longint unsigned index;
      int sweep;
      bit set_span;
      bit unheld;
      bxs = new(1);
      hits.delete();
      foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;
      bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
      set_span = c != 0;
      if (set_span) bxs.span_set(0);
      if (c == 5) bxs.drop_statistics();
      index = c < 3 ? 256 : 768;
      sweep = c == 1 ? 0 : (c == 2 ? 1 : (c == 3 ? 512 : 513));
      if (c == 0) sweep = 8000;
      if (c == 5) sweep = 300;
      unheld = c == 2 || c == 4;
      foreach (value[t]) value[t] = (t % 2 == 0) ? 6 : -2;
      if (c == 5) begin
        // Form the statistics again from a stream start
        bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 0, 0, 0, hits);
        foreach (value[t]) value[t] = (t % 2 == 0) ? 4 : -4;
        bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, 256, 0, 0, hits);
        foreach (value[t]) value[t] = (t % 2 == 0) ? 6 : -2;
        index = 512;
      end
      bxs.search_dm(0, value, flag, 0, thresh, 128, 48, 26, index, 0, sweep, hits);
      expect_equal($sformatf("mean at block %0d, sweep %0d, span set %0d, stream start %0d", index, sweep, set_span,
                             c == 5), bxs.mu[0], unheld ? 512 : 256);
      expect_equal($sformatf("sigma at block %0d, sweep %0d unchanged by the span", index, sweep), bxs.sigma[0], 1024);
    end
  endtask

  // A cluster carried into the next block, a long chain and an absorbed hit
  task automatic test_clustering();
    chl_clu_model clu;
    chl_cluster listed;
    longint unsigned next_sequence;
    logic [255:0] records[$];
    cand_record_t record;
    clu = new(8, 16, 4096);
    next_sequence = 0;

    // Carry a cluster whose peak lies in the block and whose range reaches its end
    clu.start_block(0);
    for (int dm = 0; dm < 16; dm++) begin
      if (dm == 5) clu.hit(5, 250, 0, 2000, 100);
      if (dm == 6) clu.hit(6, 252, 1, 2500, 110);
      clu.dm_end(dm);
    end
    clu.block_end(0, next_sequence, records);
    expect_equal("carried block records", records.size(), 0);
    expect_equal("carried clusters", clu.parked_count(), 1);

    // Carry it again, because its peak moved into the second block, with a later hit of its sweep
    clu.start_block(256);
    for (int dm = 0; dm < 16; dm++) begin
      if (dm == 7) clu.hit(7, 258, 0, 3000, 120);
      if (dm == 9) clu.hit(9, 500, 0, 1000, 380);
      clu.dm_end(dm);
    end
    clu.block_end(0, next_sequence, records);
    expect_equal("second block records", records.size(), 0);
    expect_equal("carried again with the peak", clu.parked_count(), 1);

    // Queue it in the third block, where its sweep reaches the end but its peak stays behind
    clu.start_block(512);
    for (int dm = 0; dm < 16; dm++) begin
      if (dm == 9) begin
        clu.hit(9, 515, 0, 1000, 380);
        clu.hit(9, 530, 0, 1000, 380);
      end
      if (dm == 12) clu.hit(12, 760, 0, 1000, 900);
      clu.dm_end(dm);
    end
    clu.block_end(0, next_sequence, records);
    expect_equal("third block records", records.size(), 1);
    expect_equal("no carry without the peak", clu.parked_count(), 0);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("record peak", record.peak_index, 258);
      expect_equal("record dm", record.dm, 7);
      expect_equal("record width", record.width, 1);
      expect_equal("record flags", record.flags, 8'h02);
      expect_equal("record snr", record.snr, 3000);
      expect_equal("record hits", record.hits, 7);
      expect_equal("record dm low", record.dm_low, 5);
      expect_equal("record dm high", record.dm_high, 12);
      expect_equal("record time low", $signed(record.time_low), -8);
      expect_equal("record time high", $signed(record.time_high), 502);
      expect_equal("record sequence", record.sequence_number, 0);
    end
    expect_equal("short list after the queue", clu.short_list.size(), 1);

    // Absorb the sweep of a higher trial up to the end of the fourth block, and keep the entry by its reach
    records.delete();
    clu.start_block(768);
    for (int dm = 0; dm < 32; dm++) begin
      if (dm == 14) begin
        for (int k = 0; k <= 16; k++) clu.hit(14, 770 + 15 * k, 0, 900, 950);
        clu.hit(14, 1020, 0, 900, 950);
      end
      clu.dm_end(dm);
    end
    clu.block_end(0, next_sequence, records);
    expect_equal("fourth block records", records.size(), 0);
    expect_equal("sweep absorbed", clu.absorbed, 18);
    expect_equal("kept in the short list", clu.short_list.size(), 1);
    if (clu.short_list.size() == 1) begin
      expect_equal("entry unchanged by absorbing", clu.short_list[0].time_high, 760);
      expect_equal("entry reach", clu.short_list[0].reach(16), 1118);
    end

    // Absorb on in the fifth block, and open clusters beyond the entry's DM range
    clu.start_block(1024);
    for (int dm = 0; dm < 32; dm++) begin
      if (dm == 12) clu.hit(12, 1030, 0, 1500, 900);
      if (dm == 14) clu.hit(14, 1044, 0, 1500, 950);
      if (dm == 21) clu.hit(21, 1040, 0, 1200, 1100);
      if (dm == 30) clu.hit(30, 1045, 2, 1800, 1300);
      clu.dm_end(dm);
    end
    clu.block_end(0, next_sequence, records);
    expect_equal("absorbed in the next block", clu.absorbed, 20);
    expect_equal("fifth block records", records.size(), 2);
    if (records.size() == 2) begin
      record = records[0];
      expect_equal("DM range not widened", record.dm, 21);
      record = records[1];
      expect_equal("new cluster peak", record.peak_index, 1045);
      expect_equal("new cluster width", record.width, 4);
      expect_equal("new cluster sequence", record.sequence_number, 2);
    end
    expect_equal("listed cluster short of its reach dropped", clu.short_list.size(), 2);

    // Bound the sweep window on both sides of a peak at trial 20 with a sweep of 300
    clu = new(8, 16, 4096);
    clu.start_block(768);
    clu.hit(20, 1000, 3, 2000, 300);
    clu.hit(12, 775, 3, 900, 100);
    expect_equal("one below the window ahead opens", clu.open_count(), 2);
    clu.hit(12, 776, 3, 900, 100);
    expect_equal("window ahead joins", clu.open_slot[0].count, 2);
    clu.hit(26, 1124, 3, 900, 400);
    expect_equal("window behind joins", clu.open_slot[0].count, 3);
    expect_equal("raised top trial takes its sweep", clu.open_slot[0].sweep_high, 400);
    clu.hit(27, 1225, 3, 900, 500);
    expect_equal("one past the window behind opens", clu.open_count(), 3);
    clu.hit(28, 1270, 6, 900, 500);
    expect_equal("wider hit widens the window", clu.open_slot[0].count, 4);

    // Join a hit past the window of the peak when it lies within DELTA_T of the time range
    clu = new(8, 16, 4096);
    clu.start_block(768);
    clu.hit(10, 900, 0, 2000, 100);
    clu.hit(10, 917, 0, 900, 100);
    expect_equal("last sample of the window joins", clu.open_slot[0].count, 2);
    clu.hit(10, 933, 0, 900, 100);
    expect_equal("hit near the time range joins", clu.open_slot[0].count, 3);
    expect_equal("time range follows the run", clu.open_slot[0].time_high, 933);
    clu.hit(10, 950, 0, 900, 100);
    expect_equal("hit past the window and the range opens", clu.open_count(), 2);
    clu.hit(11, 890, 0, 900, 100);
    clu.hit(11, 880, 0, 900, 100);
    expect_equal("hit before the window joins by the range", clu.open_slot[0].count, 5);
    clu.hit(12, 863, 0, 900, 100);
    expect_equal("hit before the window and the range opens", clu.open_count(), 3);

    // Keep an entry whose reach is the end of the block and drop one a sample short
    for (int short_by = 0; short_by <= 1; short_by++) begin
      chl_cluster entry;
      clu = new(8, 16, 4096);
      records.delete();
      entry = new(40, 600, 0, 2000, 200);
      entry.add(44, 610, 0, 900, 200 + 344 - short_by);
      clu.short_list.push_back(entry);
      clu.start_block(768);
      clu.block_end(0, next_sequence, records);
      expect_equal($sformatf("entry reaching the end less %0d kept", short_by), clu.short_list.size(), 1 - short_by);
    end

    // Keep an entry from a vetoed block for one block only, whatever its reach
    clu = new(8, 16, 0);
    records.delete();
    clu.start_block(256);
    clu.hit(3, 300, 0, 900, 10);
    clu.hit(3, 306, 0, 900, 10);
    clu.dm_end(12);
    clu.block_end(0, next_sequence, records);
    expect_equal("vetoed block records", records.size(), 1);
    expect_equal("queued cluster of the vetoed block listed", clu.short_list.size(), 1);
    if (clu.short_list.size() == 1) clu.short_list[0].sweep_high = 8000;
    clu.start_block(512);
    clu.block_end(0, next_sequence, records);
    expect_equal("entry of the vetoed block dropped after one block", clu.short_list.size(), 0);

    // Queue a cluster carried into a stream start without listing it, and list one carried into a flushed block
    for (int flushed = 0; flushed <= 1; flushed++) begin
      clu = new(8, 16, 4096);
      records.delete();
      clu.start_block(0);
      clu.hit(5, 250, 0, 2000, 100);
      clu.hit(5, 252, 0, 1000, 100);
      clu.block_end(0, next_sequence, records);
      expect_equal($sformatf("carried before the %s block", flushed ? "flushed" : "restart"), clu.parked_count(), 1);
      if (flushed) clu.start_block(256, 0, 1);
      else clu.start_block(1024, 1, 0);
      clu.block_end(0, next_sequence, records);
      expect_equal($sformatf("records of the %s block", flushed ? "flushed" : "restart"), records.size(), 1);
      expect_equal($sformatf("short list after the %s block", flushed ? "flushed" : "restart"), clu.short_list.size(),
                   flushed);
    end

    // Saturate the earliest hit time of a record that reaches far back
    clu = new(8, 16, 4096);
    records.delete();
    clu.start_block(65536);
    clu.hit(5, 65546, 0, 1000);
    clu.open_slot[0].time_low = 65546 - 40000;
    clu.block_end(0, next_sequence, records);
    expect_equal("far-reaching cluster records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("time low saturated", $signed(record.time_low), -32768);
      expect_equal("time high beside it", $signed(record.time_high), 0);
    end

    // Keep at most 32 listed clusters, the queued ones first
    for (int queued = 31; queued <= 32; queued++) begin
      chl_cluster sweep;
      clu = new(8, 16, 4096);
      records.delete();
      sweep = new(1000, 250, 0, 2000);
      clu.short_list.push_back(sweep);
      clu.start_block(0);
      for (int dm = 0; dm < 1024; dm++) begin
        if (dm % 20 == 0 && dm / 20 < queued) clu.hit(dm, 100, 0, 900);
        clu.dm_end(dm);
      end
      clu.block_end(0, next_sequence, records);
      expect_equal($sformatf("records of %0d clusters", queued), records.size(), queued);
      expect_equal($sformatf("short list after %0d queued", queued), clu.short_list.size(), 32);
      if (clu.short_list.size() == 32)
        expect_equal($sformatf("swept cluster listed after %0d queued", queued), clu.short_list[31] == sweep,
                     queued == 31);
    end

    // Count narrow hits apart and run splits at the run span, but no absorbed hit
    clu = new(8, 16, 4096);
    listed = new(30, 1100, 0, 900);
    clu.short_list.push_back(listed);
    clu.start_block(1024);
    clu.hit(10, 1030, 0, 900);
    clu.hit(10, 1046, 0, 900);
    clu.hit(10, 1063, 0, 900);
    clu.dm_end(10);
    expect_equal("narrow hit 17 after the last one", clu.events, 2);
    clu.hit(12, 1030, 4, 900);
    clu.hit(12, 1100, 4, 900);
    clu.dm_end(12);
    expect_equal("wide hits apart", clu.events, 3);
    clu.hit(14, 1030, 0, 900);
    clu.hit(14, 1040, 6, 900);
    clu.hit(14, 1050, 0, 900);
    clu.dm_end(14);
    expect_equal("narrow hit 20 after the last narrow one", clu.events, 4);
    for (int k = 0; k <= 30; k++) clu.hit(20, 1030 + 8 * k, 6, 901 + k);
    clu.dm_end(20);
    expect_equal("run split at 224", clu.events, 5);
    clu.hit(30, 1030, 0, 900);
    clu.hit(30, 1090, 0, 900);
    clu.hit(30, 1130, 0, 900);
    expect_equal("absorbed narrow hit left out", clu.events, 7);
    expect_equal("narrow hit absorbed", clu.absorbed, 1);

    // Leave out an event that joins a carried cluster
    clu = new(8, 16, 4096);
    records.delete();
    clu.start_block(0);
    clu.hit(50, 250, 0, 900);
    clu.hit(50, 252, 0, 900);
    for (int dm = 50; dm < 60; dm++) clu.dm_end(dm);
    clu.block_end(0, next_sequence, records);
    expect_equal("cluster carried for the event case", clu.parked_count(), 1);
    clu.start_block(256);
    clu.hit(49, 258, 6, 950);
    clu.hit(49, 270, 6, 900);
    clu.dm_end(49);
    clu.hit(50, 258, 0, 900);
    clu.hit(50, 280, 0, 900);
    expect_equal("event joining a carried cluster", clu.events, 0);
    clu.hit(50, 340, 0, 900);
    expect_equal("event opening a cluster", clu.events, 1);

    // Allow two events at a limit of 2
    clu = new(8, 16, 2);
    records.delete();
    clu.start_block(0);
    clu.hit(5, 10, 0, 900);
    clu.hit(5, 20, 0, 900);
    clu.dm_end(5);
    clu.hit(50, 10, 0, 900);
    clu.hit(50, 26, 0, 900);
    clu.block_end(0, next_sequence, records);
    expect_equal("events at the limit", clu.events, 2);
    expect_equal("records at the limit", records.size(), 2);

    // Veto a third event, and list the cluster that was to be carried
    clu = new(8, 16, 2);
    records.delete();
    clu.start_block(768);
    for (int dm = 0; dm < 128; dm++) begin
      if (dm == 1) begin
        clu.hit(1, 770, 0, 900);
        clu.hit(1, 800, 0, 900);
      end
      if (dm == 40) begin
        clu.hit(40, 780, 0, 900);
        clu.hit(40, 797, 0, 900);
      end
      if (dm == 80) begin
        clu.hit(80, 790, 0, 900);
        clu.hit(80, 1014, 0, 900);
      end
      clu.dm_end(dm);
    end
    clu.block_end(1, next_sequence, records);
    expect_equal("storm events", clu.events, 6);
    expect_equal("storm records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("veto flags", record.flags, 8'h0D);
      expect_equal("veto peak", record.peak_index, 768);
      expect_equal("veto hits", record.hits, 6);
      expect_equal("veto dm", record.dm, 0);
    end
    expect_equal("no carry from a vetoed block", clu.parked_count(), 0);
    expect_equal("short list after the veto", clu.short_list.size(), 5);
    if (clu.short_list.size() == 5) expect_equal("uncarried cluster listed last", clu.short_list[4].time_high, 1014);

    // Absorb its hit in the next block rather than open a cluster
    records.delete();
    clu.start_block(1024);
    clu.hit(80, 1026, 0, 900);
    clu.dm_end(80);
    clu.block_end(0, next_sequence, records);
    expect_equal("hit after the veto absorbed", clu.absorbed, 1);
    expect_equal("records after the veto", records.size(), 0);

    // Veto for overflow alone when 34 first hits find 32 slots under a high storm limit
    clu = new(8, 16, 4096);
    records.delete();
    clu.start_block(1024);
    for (int k = 0; k < 34; k++) clu.hit(20 * k, 1030, 0, 900);
    clu.block_end(0, next_sequence, records);
    expect_equal("full block records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("overflow flags", record.flags, 8'h11);
      expect_equal("overflow veto hits", record.hits, 34);
    end

    // Raise no storm from many close hits in one run per trial
    clu = new(8, 16, 2);
    records.delete();
    clu.start_block(1280);
    for (int dm = 40; dm < 44; dm++) for (int k = 0; k < 125; k++) clu.hit(dm, 1300 + k, 6, 900 + (k < 62 ? k : 62));
    clu.block_end(0, next_sequence, records);
    expect_equal("one bright cluster records", records.size(), 1);
    if (records.size() == 1) begin
      record = records[0];
      expect_equal("bright cluster not vetoed", record.flags, 8'h00);
      expect_equal("bright cluster hits", record.hits, 500);
    end
  endtask

  // Feed one spectrum of equal samples straight to the normalizer
  function automatic void feed(chl_ref_model model, longint unsigned index, int x);
    chl_spectrum spectrum;
    spectrum = new(index, CHANNELS);
    foreach (spectrum.group_present[g]) spectrum.group_present[g] = 1;
    foreach (spectrum.samples[c]) spectrum.samples[c] = 8'(x);
    model.normalize(spectrum);
  endfunction

  // Exact accumulators, warm-up steps and the reset time constant
  task automatic test_normalizer();
    chl_model_cfg cfg;
    chl_ref_model model;
    int position;
    cfg = new(CHANNELS, COARSE);
    expect_equal("ALPHA_SHIFT reset value", cfg.alpha_shift, 6);

    // Run the accumulator cases below at the slowest setting
    cfg.alpha_shift = 12;

    // Check the step shift against a = min(A, floor(log2 w) + 1)
    expect_equal("step w=1 A=12", warm_step(1, 12), 1);
    expect_equal("step w=2 A=12", warm_step(2, 12), 2);
    expect_equal("step w=3 A=12", warm_step(3, 12), 2);
    expect_equal("step w=4 A=12", warm_step(4, 12), 3);
    expect_equal("step w=31 A=12", warm_step(31, 12), 5);
    expect_equal("step w=32 A=12", warm_step(32, 12), 6);
    expect_equal("step w=63 A=12", warm_step(63, 12), 6);
    expect_equal("step w=64 A=12", warm_step(64, 12), 12);
    expect_equal("step w=5 A=2", warm_step(5, 2), 2);
    expect_equal("step w=63 A=4", warm_step(63, 4), 4);
    expect_equal("step w=64 A=6", warm_step(64, 6), 6);

    model = new(cfg);
    model.enable();

    // Seed with 100: M = 100 * 2^20, V = 4096 * 25600, g = G(25600)
    feed(model, 0, 100);
    expect_equal("seed M", model.mean_acc[0], 104857600);
    expect_equal("seed V", model.var_acc[0], 104857600);
    expect_equal("seed g", model.gain_now[0], 6553);
    expect_equal("seed n", model.tile_value[0], 0);

    // Take 104 at w=1, a=1: d=1024, r=6, M += 1024*2^11, V += (4096-25600)*2^11
    feed(model, 1, 104);
    expect_equal("w=1 n", model.tile_value[CHANNELS], 6);
    expect_equal("w=1 M", model.mean_acc[0], 106954752);
    expect_equal("w=1 V", model.var_acc[0], 60817408);
    expect_equal("w=1 g = G(14848)", model.gain_now[0], 8605);
    expect_equal("w=1 warm", model.warm[0], 2);

    // Take 96 at w=2, a=2: d=-1536, r=-13, M += -1536*2^10, V += (9216-14848)*2^10
    feed(model, 2, 96);
    expect_equal("w=2 n", model.tile_value[2*CHANNELS], -13);
    expect_equal("w=2 M", model.mean_acc[0], 105381888);
    expect_equal("w=2 V", model.var_acc[0], 55050240);
    expect_equal("w=2 g = G(13440)", model.gain_now[0], 9044);

    // Settle at w=64 with M three units of Q8.8 above 100
    for (int s = 3; s < 80; s++) feed(model, s, 100);
    expect_equal("warm after 80 samples", model.warm[0], 64);
    model.mean_acc[0] = 104857600 + 3 * 4096;
    model.var_acc[0] = 104857600;
    model.gain_now[0] = gain(25600);

    // Take 100 at a=12: d=-3 moves M by exactly -3, V by -25600
    position = 80 % TILE_SPECTRA;
    feed(model, 80, 100);
    expect_equal("a=12 n", model.tile_value[position*CHANNELS], 0);
    expect_equal("a=12 M", model.mean_acc[0], 104857600 + 3 * 4096 - 3);
    expect_equal("a=12 V", model.var_acc[0], 104857600 - 25600);
    expect_equal("a=12 m", model.mean_acc[0] >> 12, 25602);

    // Take 101 at a=12 with m=25602, v=25593: d=254, M += 254, V += 252-25593
    feed(model, 81, 101);
    expect_equal("a=12 rising M", model.mean_acc[0], 104857600 + 3 * 4096 - 3 + 254);
    expect_equal("a=12 rising V", model.var_acc[0], 104857600 - 25600 + 252 - 25593);
    expect_equal("clipped so far", model.counter("CLIPPED"), 0);
  endtask

  // Reorder window, normalization and a time-major beat
  task automatic test_ingest();
    chl_model_cfg cfg;
    chl_ref_model model;
    logic [63:0] beats[$];
    logic [255:0] beat;
    int errors_before;
    cfg = new(CHANNELS, COARSE);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    cfg.chmask[5] = 1;
    model = new(cfg);
    model.enable();

    // Send spectra 0 to 31 with reordering, a duplicate, a stale packet and a bad CRC
    for (int s = 0; s < 32; s++) begin
      if (s == 2) continue;
      send(model, s, 1);
      if (s == 4) send(model, 4, 1);
      send(model, s, 0);
      if (s == 3) begin
        send(model, 2, 0);
        send(model, 2, 1);
      end
      if (s == 9) send(model, 0, 0);
      if (s == 10) send(model, 11, 0, 1);
    end
    expect_equal("packets admitted", model.counter("PACKETS"), 64);
    expect_equal("duplicates", model.counter("DUPLICATE"), 1);
    expect_equal("stale", model.counter("STALE"), 1);
    expect_equal("crc errors", model.counter("CRC_ERROR"), 1);
    expect_equal("spectra released", model.released, 32);
    expect_equal("tiles made", model.tiles_made, 1);

    // Hand-computed channel series, channel 5 masked, every step in warm-up
    beat = 256'hfff01103f51507f9eb0bfdef0e01f31205f8170afdf00d00f31004f91a130b00;
    errors_before = model.errors;
    model.axi_write(TM_BASE, beat, 0);
    model.axi_write(TM_BASE + 5 * BEAT_BYTES, '0, 0);
    expect_equal("time-major beats match", model.errors, errors_before);
    $display("selftest: a corrupt beat follows and must be reported");
    model.axi_write(TM_BASE + 7 * BEAT_BYTES, beat ^ 256'h1, 0);
    expect_equal("corrupt beat caught", model.errors, errors_before + 1);
    $display("selftest: a stray address follows and must be reported");
    model.axi_write(TM_BASE + 64'h100000 * BEAT_BYTES, beat, 0);
    expect_equal("stray address caught", model.errors, errors_before + 2);

    // A gap releases fills once the newest index is eight ahead
    for (int s = 32; s < 40; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    send(model, 50, 0);
    expect_equal("fills after gap", model.counter("MISSING"), 3);
    expect_equal("head after gap", model.head, 43);

    // A far packet restarts at its block after the block in progress
    send(model, 5000, 0);
    expect_equal("resync", model.counter("RESYNC"), 1);
    expect_equal("blocks completed", model.blocks_made, 1);
    expect_equal("restart head", model.head, 4993);
    expect_equal("history start", model.history_start, 4864);
  endtask

  // Near-Gaussian noise from the sum of four uniform draws
  function automatic real noise();
    real total;
    total = 0.0;
    for (int k = 0; k < 4; k++) total += real'($urandom() % 65536) / 65536.0;
    return (total - 2.0) * 1.7320508;
  endfunction

  // Write a small table set for 1.2 to 1.5 GHz
  function automatic void write_tables(string path);
    int  fd;
    real inverse[CHANNELS];
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("selftest: cannot write %s", path);
      return;
    end
    $fwrite(fd, "# selftest tables\n");
    for (int c = 0; c < CHANNELS; c++) begin
      real frequency;
      frequency  = 1.2 + 0.3 * c / (CHANNELS - 1);
      inverse[c] = 1.0 / (frequency * frequency);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      $fwrite(fd, "1 %0d %h\n", c, 16'($rtoi((inverse[c/32*32] - inverse[c]) * 20000.0 + 0.5)));
    end
    for (int s = 0; s < CHANNELS / 32; s++) begin
      $fwrite(fd, "2 %0d %h\n", s, 16'($rtoi((inverse[0] - inverse[32*s]) * 20000.0 + 0.5)));
    end
    for (int d = 0; d < COARSE; d++) $fwrite(fd, "3 %0d %h\n", d, 16'(640 * d));
    for (int dm = 0; dm < 16 * COARSE; dm++) $fwrite(fd, "4 %0d %h\n", dm, 16'(40 * dm));
    for (int w = 0; w < NUM_WIDTHS; w++) $fwrite(fd, "5 %0d %h\n", w, 16'(6 * 256));
    $fclose(fd);
  endfunction

  // Direct sum over channels at the full delay, without the two-stage split
  function automatic longint direct_sum(chl_ref_model model, chl_block block, int delays[], int t);
    longint total;
    total = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      longint index;
      chl_block source;
      int back;
      index = longint'(block.index) + t - delays[c];
      if (index < longint'(block.history_start)) continue;
      back   = int'((longint'(block.index) + 255 - index) / 256);
      source = model.blocks[block.number-back];
      total += $signed(source.tiles[(index%256)/32].data[c*32+index%32]);
    end
    return total;
  endfunction

  // Twelve blocks with one pulse, fed back through every observation point
  task automatic test_end_to_end();
    localparam int BLOCKS = 12;
    localparam int PULSE_DM = 60;
    localparam int PULSE_WIDTH = 4;
    localparam longint unsigned PULSE_INDEX = 8 * 256 + 40;
    chl_model_cfg cfg;
    chl_ref_model model;
    chl_dump dump;
    byte unsigned spectrum[];
    chl_tile tiles[$];
    chl_block pending[$];
    int delays[CHANNELS];
    int compared;
    int differ;
    bit found;
    int errors_before;

    write_tables(table_path);
    cfg = new(CHANNELS, COARSE);
    cfg.load_tables(table_path);
    expect_equal("table errors", cfg.table_errors, 0);
    expect_equal("DMF entry loaded", cfg.dmf[1], 40);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    cfg.cand_records = 64;
    model = new(cfg);
    model.enable();
    if (dump_dir != "") begin
      dump = new(dump_dir);
      dump.settings(cfg);
      dump.pulse(PULSE_INDEX, PULSE_DM, PULSE_WIDTH, 3.0);
    end
    for (int c = 0; c < CHANNELS; c++)
      delays[c] = cfg.delta1(c, PULSE_DM / 16) + cfg.delta2(c / 32, PULSE_DM);
    $display("selftest: end to end, %0d blocks, pulse at %0d dm %0d sweep %0d", BLOCKS,
             PULSE_INDEX, PULSE_DM, delays[CHANNELS-1] - delays[0]);

    // Stream noise with a dispersed pulse
    spectrum = new[CHANNELS];
    for (longint unsigned index = 0; index < BLOCKS * 256; index++) begin
      for (int half = 0; half < 2; half++) begin
        logic [63:0] beats [$];
        logic [63:0] beat0;
        logic [63:0] beat1;
        beat0 = {16'h0000, index[47:0]};
        beat1 = {16'h0000, 16'h0000, 16'(CHANNELS / 2), 16'(half * CHANNELS / 2)};
        beat1[63:48] = header_crc(beat0, beat1);
        beats.push_back(beat0);
        beats.push_back(beat1);
        for (int k = 0; k < CHANNELS / 2 / 8; k++) begin
          logic [63:0] payload;
          for (int j = 0; j < 8; j++) begin
            int  c;
            real value;
            c = half * CHANNELS / 2 + 8 * k + j;
            value = 64.0 + 8.0 * noise();
            if (longint'(index) >= longint'(PULSE_INDEX) - delays[c] &&
                longint'(index) < longint'(PULSE_INDEX) - delays[c] + PULSE_WIDTH)
              value += 3.0;
            if (value < 0.0) value = 0.0;
            if (value > 255.0) value = 255.0;
            payload[8*j+:8] = 8'($rtoi(value + 0.5));
            spectrum[c] = payload[8*j+:8];
          end
          beats.push_back(payload);
        end
        model.packet(beats);
      end
      if (dump != null) dump.spectrum(index, spectrum);
      if (index % 512 == 511) $display("selftest: %0d spectra sent", index + 1);
    end
    model.disable_stream();
    expect_equal("end to end blocks", model.blocks_made, BLOCKS);

    // Write back every time-major beat and stage-1 beat
    tiles = model.tm_pending;
    foreach (tiles[k])
      for (int c = 0; c < CHANNELS; c++) begin
        logic [255:0] beat;
        for (int s = 0; s < 32; s++) beat[8*s+:8] = tiles[k].data[c*32+s];
        model.axi_write(TM_BASE + ((tiles[k].number % cfg.tm_tiles) * CHANNELS + c) * 32, beat, 0);
      end
    pending = model.s1_pending;
    foreach (pending[k]) begin
      model.stage1(pending[k]);
      for (int q = 0; q < COARSE * CHANNELS / 32; q++) begin
        for (int b = 0; b < 16; b++) begin
          logic [255:0] beat;
          for (int j = 0; j < 16; j++) beat[16*j+:16] = pending[k].s1[q*256+16*b+j];
          model.axi_write(
              S1_BASE + (longint'(q) * cfg.s1_blocks + pending[k].number %
                            cfg.s1_blocks) * 512 + b * 32,
              beat, 0);
        end
      end
    end
    expect_equal("write-back errors", model.errors, 0);

    // Dedispersed samples against the direct sum, then fed back
    compared = 0;
    differ   = 0;
    for (int n = 0; n < BLOCKS; n++) begin
      chl_block block;
      block = model.blocks[n];
      model.stage2(block);
      for (int dm = 0; dm < 16 * COARSE; dm++) begin
        int sweep[];
        sweep = new[CHANNELS];
        foreach (sweep[c]) sweep[c] = cfg.delta1(c, dm / 16) + cfg.delta2(c / 32, dm);
        for (int t = 0; t < 256; t++) begin
          dd_sample_t sample;
          if (!block.dd_flag[dm*256+t] && (dm % 13 == 0 || dm == PULSE_DM) && t % 3 == 0) begin
            compared++;
            if (block.dd_value[dm*256+t] != direct_sum(model, block, sweep, t)) differ++;
          end
          sample = '0;
          sample.dm = DM_W'(dm);
          sample.sweep = SWEEP_W'(sweep[CHANNELS-1]);
          sample.time_offset = BLOCK_W'(t);
          sample.value = S2_SUM_W'(block.dd_value[dm*256+t]);
          sample.flag = block.dd_flag[dm*256+t];
          sample.dm_first = (t == 0);
          sample.dm_last = (t == 255);
          sample.block_last = (dm == 16 * COARSE - 1) && (t == 255);
          sample.block_index = block.index;
          sample.bank = 1'(cfg.bank);
          model.dd_sample(sample);
        end
      end
    end
    $display("selftest: %0d unflagged samples compared with the direct sum", compared);
    expect_true("direct sums compared", compared > 3000);
    expect_equal("direct sum mismatches", differ, 0);

    // Hits, records and triggers fed back
    begin
      hit_t expected[$];
      for (int n = 0; n < BLOCKS; n++) begin
        foreach (model.blocks[n].hits[k]) expected.push_back(model.blocks[n].hits[k]);
      end
      foreach (expected[k]) model.hit(expected[k]);
      $display("selftest: %0d hit stream items", expected.size());
    end
    found = 0;
    for (longint unsigned seq = 0; seq < model.next_sequence; seq++) begin
      cand_record_t record;
      record = model.expected_record[seq];
      $display("selftest: record %0d peak %0d dm %0d width %0d snr %0d hits %0d flags %0h", seq,
               record.peak_index, record.dm, record.width, record.snr, record.hits, record.flags);
      if (record.dm >= PULSE_DM - 1 && record.dm <= PULSE_DM + 1 &&
          record.peak_index + PULSE_WIDTH >= PULSE_INDEX + PULSE_WIDTH - 1 &&
          record.peak_index <= PULSE_INDEX + 2 * PULSE_WIDTH - 1 && record.snr > 8 * 256)
        found = 1;
      if (dump != null) dump.candidate(record);
      model.axi_write(CAND_BASE + (seq % cfg.cand_records) * 32, record, 0);
      model.record(record);
      model.trigger(record.peak_index, {
                    record.sequence_number[15:0], record.snr, record.flags, record.width, record.dm
                    });
    end
    expect_true("pulse found by the model", found);
    if (dump != null) dump.close();

    // A stray hit after the end must be caught
    model.final_check();
    expect_equal("end to end errors", model.errors, 0);
    errors_before = model.errors;
    $display("selftest: a stray hit follows and must be reported");
    model.hit('0);
    model.final_check();
    expect_equal("stray hit caught", model.errors, errors_before + 1);
  endtask

  // Generated reduced tables load cleanly and need no clamp
  task automatic test_generated_tables();
    chl_model_cfg cfg;
    int clamps;
    string path;
    path = "dv/tests/cases/tables_reduced.txt";
    void'($value$plusargs("tables=%s", path));
    cfg = new(CHANNELS, COARSE);
    cfg.load_tables(path);
    expect_equal("generated table errors", cfg.table_errors, 0);
    clamps = 0;
    for (int dm = 0; dm < 16 * COARSE; dm++)
      for (int s = 0; s < CHANNELS / 32; s++)
        if (cfg.delta2(s, dm) != cfg.raw_delta2(s, dm)) clamps++;
    for (int d = 0; d < COARSE; d++)
      for (int c = 0; c < CHANNELS; c++) if (cfg.delta1(c, d) == DELAY1_MAX) clamps++;
    expect_equal("generated table clamps", clamps, 0);
    expect_true("generated DMF ascending", cfg.dmf[16*COARSE-1] > cfg.dmf[0]);
  endtask

  // Flagged and timed-out reads, the sums and flags they change, and the record fault flag
  task automatic test_read_errors();
    chl_model_cfg cfg;
    chl_ref_model model;
    chl_clu_model clu;
    chl_block block;
    logic [255:0] records[$];
    cand_record_t record;
    longint unsigned seq_number;
    int subbands;
    int expected;
    int differ;
    int errors_before;

    cfg = new(CHANNELS, COARSE);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    cfg.mem_timeout = 3000;
    subbands = CHANNELS / 32;
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 2 * 256; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    expect_equal("read error blocks", model.blocks_made, 2);
    block = model.blocks[0];

    // Stage 1 reads block 0 from subband 0, and an SLVERR beat of channel 40 zeroes it for that block
    model.read_request(0, TM_BASE, 1, 10);
    model.read_beat(0, 2'b00);
    model.read_request(1, TM_BASE + 40 * BEAT_BYTES, 1, 20);
    model.read_beat(1, 2'b10);
    expect_true("stage-1 read marks the descriptor", model.descriptor_fault(block));
    model.stage1(block);
    differ = 0;
    for (int t = 0; t < 32; t++) begin
      expected = 0;
      for (int c = 32; c < 64; c++) if (c != 40) expected += $signed(block.tiles[0].data[c*32+t]);
      if (block.s1[(0 * subbands + 1) * 256 + t] != shortint'(expected)) differ++;
    end
    expect_equal("sums without the flagged channel", differ, 0);
    differ = 0;
    for (int t = 0; t < 32; t++) if (block.tiles[0].data[40*32+t] != 0) differ++;
    expect_true("flagged channel held data", differ > 0);

    // A stage-2 read held past MEM_TIMEOUT fails its coarse group, and its late beat is discarded
    model.read_request(2, S1_BASE + longint'(2 * subbands) * cfg.s1_blocks * 512, 1, 100);
    model.read_tick(3100);
    expect_true("group in time", !block.group_error.exists(2));
    model.read_tick(3101);
    expect_true("group failed after the timeout", block.group_error.exists(2));
    expect_true("other groups kept", !block.group_error.exists(1));
    errors_before = model.errors;
    $display("selftest: a request on a quarantined ID follows and must be reported");
    model.read_request(2, S1_BASE, 1, 3200);
    expect_equal("quarantined ID caught", model.errors, errors_before + 1);
    model.read_beat(2, 2'b00);
    model.read_beat(2, 2'b00);
    model.read_request(2, S1_BASE, 1, 3300);
    expect_equal("ID free after the late beat", model.errors, errors_before + 1);

    // Every delay is 0, so the window of subband 0 is slot 0 and the first half of slot 1. An error on the beat
    // after it flags nothing, and one on its last beat fails the group.
    model.read_request(4, S1_BASE + (longint'(3 * subbands) * cfg.s1_blocks + 1) * 512 + 8 * BEAT_BYTES, 1, 3400);
    model.read_beat(4, 2'b10);
    expect_true("beat after the window flags nothing", !block.group_error.exists(3));
    expect_equal("beat after the window counted", model.counter("S1_READ_FAILED_OUTSIDE"), 1);
    model.read_request(5, S1_BASE + (longint'(3 * subbands) * cfg.s1_blocks + 1) * 512 + 7 * BEAT_BYTES, 1, 3500);
    model.read_beat(5, 2'b10);
    expect_true("last beat of the window fails the group", block.group_error.exists(3));

    // A fault on any hit sets the flag of its cluster and of the whole release
    clu = new(8, 16, 16384);
    seq_number = 0;
    clu.start_block(0);
    clu.hit(10, 100, 2, 3000, 0, 1);
    clu.hit(90, 30, 1, 2000, 0, 0);
    clu.block_end(0, seq_number, records);
    expect_equal("fault records", records.size(), 2);
    record = records[0];
    expect_true("faulty hit flags its cluster", record.flags[CAND_FLAG_FAULT]);
    record = records[1];
    expect_true("clean cluster not flagged", !record.flags[CAND_FLAG_FAULT]);
    records.delete();
    clu.start_block(256);
    clu.hit(50, 300, 1, 2000, 0);
    clu.block_end(1, seq_number, records);
    record = records[0];
    expect_true("block fault flags every record", record.flags[CAND_FLAG_FAULT]);
  endtask

  // A stale run restarts at the block of its last packet, which is dropped, and a later jump finds no block open
  task automatic test_stale_run();
    chl_model_cfg cfg;
    chl_ref_model model;
    longint unsigned packets;
    longint unsigned missing;
    longint unsigned released;
    cfg = new(CHANNELS, COARSE);
    cfg.stale_limit = 2;
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 300; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    packets = model.counter("PACKETS");
    send(model, 2, 0);
    send(model, 2, 1);
    expect_equal("stale run below the limit", model.counter("RESYNC"), 0);
    send(model, 3, 0);
    expect_equal("stale packets", model.counter("STALE"), 3);
    expect_equal("stale run restart", model.counter("RESYNC"), 1);
    expect_equal("last stale packet dropped", model.counter("PACKETS"), packets);
    expect_equal("restart at its block", model.head, 0);
    expect_equal("window emptied", model.window.size(), 0);
    expect_equal("block in progress completed", model.released, 512);

    // Nothing of block 0 has left, so the jump releases only the new block's spectra before the packet
    missing = model.counter("MISSING");
    released = model.released;
    send(model, 5000, 0);
    expect_equal("jump restart", model.counter("RESYNC"), 2);
    expect_equal("jump admitted", model.counter("PACKETS"), packets + 1);
    expect_equal("fills of the new block only", model.counter("MISSING"), missing + 5000 - 8 - 4864 + 1);
    expect_equal("released from the new block", model.released, released + 5000 - 8 - 4864 + 1);
  endtask

  // Step shift for every ALPHA_SHIFT, with A = min(ALPHA_SHIFT, 12)
  task automatic test_alpha_limit();
    int full_step[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 12, 12, 12};
    int warm_step_5[16] = '{0, 1, 2, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3};
    chl_model_cfg cfg;
    chl_ref_model model;
    for (int alpha = 0; alpha < 16; alpha++) begin
      expect_equal($sformatf("step w=64 ALPHA_SHIFT=%0d", alpha), warm_step(64, alpha), full_step[alpha]);
      expect_equal($sformatf("step w=5 ALPHA_SHIFT=%0d", alpha), warm_step(5, alpha), warm_step_5[alpha]);
    end

    // Settle at ALPHA_SHIFT 15 with M three units of Q8.8 above 100
    cfg = new(CHANNELS, COARSE);
    cfg.alpha_shift = 15;
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 80; s++) feed(model, s, 100);
    model.mean_acc[0] = 104857600 + 3 * 4096;
    model.var_acc[0] = 104857600;
    model.gain_now[0] = gain(25600);

    // Take 100 at a=12: d=-3 moves M by exactly -3, V by -25600
    feed(model, 80, 100);
    expect_equal("ALPHA_SHIFT=15 M", model.mean_acc[0], 104857600 + 3 * 4096 - 3);
    expect_equal("ALPHA_SHIFT=15 V", model.var_acc[0], 104857600 - 25600);

    // Take 101 with m=25602, v=25593: d=254, M += 254, V += 252-25593
    feed(model, 81, 101);
    expect_equal("ALPHA_SHIFT=15 rising M", model.mean_acc[0], 104857600 + 3 * 4096 - 3 + 254);
    expect_equal("ALPHA_SHIFT=15 rising V", model.var_acc[0], 104857600 - 25600 + 252 - 25593);
  endtask

  // Restart by distance while the head is still at the first spectrum of its block
  task automatic test_restart_at_start();
    chl_model_cfg cfg;
    chl_ref_model model;
    cfg = new(CHANNELS, COARSE);
    model = new(cfg);
    model.enable();

    // Start at offset 3 of block 256: head 256, newest 259, nothing released
    send(model, 259, 0);
    send(model, 259, 1);
    expect_equal("start head", model.head, 256);
    expect_equal("start released", model.released, 0);

    // Jump 4096 ahead to offset 3 of block 4352: no block in progress, so nothing of block 256 leaves
    send(model, 4355, 0);
    expect_equal("restart at start resync", model.counter("RESYNC"), 1);
    expect_equal("restart at start released", model.released, 0);
    expect_equal("restart at start fills", model.counter("MISSING"), 0);
    expect_equal("restart at start incomplete", model.counter("INCOMPLETE"), 0);
    expect_equal("restart at start packets", model.counter("PACKETS"), 3);
    expect_equal("restart at start head", model.head, 4352);
    expect_equal("restart at start history", model.history_start, 4352);
    expect_equal("restart at start window", model.window.size(), 1);

    // Complete 4355 and reach 4363: fills 4352 to 4354, then 4355 with data
    send(model, 4355, 1);
    send(model, 4363, 0);
    expect_equal("after restart released", model.released, 4);
    expect_equal("after restart fills", model.counter("MISSING"), 3);
    expect_equal("after restart blocks", model.blocks_made, 0);

    // Disable with block 4352 in progress: 4356 to 4607 leave, 4363 incomplete and the rest fills
    model.disable_stream();
    expect_equal("disable released", model.released, 256);
    expect_equal("disable fills", model.counter("MISSING"), 3 + 251);
    expect_equal("disable incomplete", model.counter("INCOMPLETE"), 1);
    expect_equal("disable blocks", model.blocks_made, 1);
  endtask

  // The pacing clock raises the newest index by one a period
  task automatic test_pacing_steps();
    chl_model_cfg cfg;
    chl_ref_model model;
    int released_after[13] = '{0, 0, 0, 0, 0, 1, 2, 4, 4, 5, 6, 7, 8};
    int fills_after[13] = '{0, 0, 0, 0, 0, 1, 2, 3, 3, 4, 5, 6, 7};
    cfg = new(CHANNELS, COARSE);
    cfg.spectrum_period = 100;
    model = new(cfg);
    expect_equal("pace before start", model.pace(), 0);
    model.enable();

    // Start at offset 3: newest 259 reaches head 256 + 8 after five periods, then 4 to 7 follow
    send(model, 259, 0);
    send(model, 259, 1);
    for (int k = 0; k <= 12; k++) begin
      if (k > 0) void'(model.pace());
      expect_equal($sformatf("new stream released after %0d periods", k), model.released, released_after[k]);
      expect_equal($sformatf("new stream fills after %0d periods", k), model.counter("MISSING"), fills_after[k]);
    end

    // Outage after complete spectra up to 300: 301 leaves when newest reaches 309, nine periods on
    for (int s = 269; s <= 300; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    expect_equal("head before outage", model.head, 301);
    expect_equal("newest before outage", model.newest, 300);
    for (int k = 1; k <= 8; k++) void'(model.pace());
    expect_equal("outage head after 8 periods", model.head, 301);
    void'(model.pace());
    expect_equal("outage head after 9 periods", model.head, 302);
    expect_equal("outage fills after 9 periods", model.counter("MISSING"), 12 + 1);

    // A packet at 312 raises newest past the pacing clock and releases 302 to 304, then one period 305
    send(model, 312, 0);
    expect_equal("newest after packet", model.newest, 312);
    expect_equal("head after packet", model.head, 305);
    void'(model.pace());
    expect_equal("head after packet and 1 period", model.head, 306);
    expect_equal("fills after packet and 1 period", model.counter("MISSING"), 12 + 5);
  endtask

  // Quarantined IDs make requests fail at once, which the model finds in the read and write order
  task automatic test_quarantine();
    chl_model_cfg cfg;
    chl_ref_model model;
    chl_block block;
    int errors_before;
    cfg = new(CHANNELS, COARSE);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    cfg.mem_timeout = 100;
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 2 * 256; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    block = model.blocks[0];

    // Stage 1 passes over subband 0 channels 16 to 31 before any quarantine, then over the rest of
    // the subband and subband 1 while every read ID is quarantined
    for (int id = 0; id < RD_SLOTS; id++) model.read_request(id, TM_BASE + 2 * id * BEAT_BYTES, 1, 10);
    expect_equal("beats passed over in order", block.tm_read_failed.size(), 0);
    for (longint unsigned cycle = 11; cycle <= 111; cycle++) model.read_tick(cycle);
    expect_true("every read ID quarantined", model.read_spans.active);
    model.read_beat(3, 2'b00);
    model.read_tick(150);
    expect_true("read ID released", !model.read_spans.active);
    model.read_request(3, TM_BASE + 64 * BEAT_BYTES, 1, 200);
    expect_true("timed-out beat failed", block.tm_read_failed.exists(0));
    expect_true("beat before the quarantine kept", !block.tm_read_failed.exists(1));
    expect_true("subband 0 beat failed at once", block.tm_read_failed.exists(CHANNELS + 20));
    expect_true("subband 1 beat failed at once", block.tm_read_failed.exists(7 * CHANNELS + 40));
    expect_true("subband 2 beat requested", !block.tm_read_failed.exists(64));
    expect_equal("beats failed at once", model.counter("TM_READ_QUARANTINED"), 8 * 32 - 31 + 8 * 32);

    // A group whose window beats were never requested failed at once
    model.settle_group_reads(block, 3);
    expect_true("group failed at once", block.group_error.exists(3));
    model.settle_group_reads(block, 4);
    expect_true("group without quarantine kept", !block.group_error.exists(4));

    // Tiles not written when stage 1 starts their block failed at once during a write quarantine
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 2 * 256; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    for (int id = 0; id < WR_SLOTS; id++) model.write_request(id, 10);
    for (longint unsigned cycle = 11; cycle <= 111; cycle++) model.read_tick(cycle);
    expect_true("every write ID quarantined", model.write_spans.active);
    errors_before = model.errors;
    $display("selftest: a write request on a quarantined ID follows and must be reported");
    model.write_request(0, 120);
    expect_equal("quarantined write ID caught", model.errors, errors_before + 1);
    model.write_response(0);
    model.write_response(0);
    model.read_tick(150);
    model.read_request(0, TM_BASE, 1, 200);
    expect_true("tile failed at once", model.blocks[0].tiles[7].failed);
    expect_true("tile of the next block kept", !model.blocks[1].tiles[0].failed);
    expect_equal("write beats failed at once", model.counter("TM_WRITE_QUARANTINED"), 8 * CHANNELS);

    // A record that takes its slot without a write leaves the slot as it was
    cfg.cand_records = 4;
    model = new(cfg);
    for (int k = 0; k < 4; k++) model.ring_initial(k, {224'h0, 32'(k + 7)});
    for (int k = 0; k < 3; k++)
      model.expected_record[k] = make_record(3000 + k, k, 1, 0, 2560, 1, k, k, 0, 0, k);
    model.next_sequence = 3;
    for (int id = 0; id < WR_SLOTS; id++) model.write_request(id, 10);
    for (longint unsigned cycle = 11; cycle <= 111; cycle++) model.read_tick(cycle);
    for (int id = 0; id < WR_SLOTS; id++) model.write_response(id);
    model.read_tick(150);
    model.axi_write(CAND_BASE, model.expected_record[0], 0);
    model.axi_write(CAND_BASE + 2 * BEAT_BYTES, model.expected_record[2], 0);
    model.record(model.expected_record[0]);
    model.record({224'h0, 32'd8});
    model.record(model.expected_record[2]);
    model.settle_records(1);
    expect_equal("record failed at once", model.counter("RECORD_WRITE_QUARANTINED"), 1);
    expect_equal("no ring-full drop", model.ring_full_drops, 0);
    expect_equal("slots after a record failed at once", model.errors, 0);
  endtask

  // A slot whose record write failed holds its earlier contents
  task automatic test_failed_slot();
    chl_model_cfg cfg;
    chl_ref_model model;
    int errors_before;
    cfg = new(CHANNELS, COARSE);
    cfg.cand_base = CAND_BASE;
    cfg.cand_records = 4;
    model = new(cfg);
    for (int k = 0; k < 4; k++) model.ring_initial(k, {224'h0, 32'(k + 7)});
    for (int k = 0; k < 6; k++)
      model.expected_record[k] = make_record(4000 + k, k, 1, 0, 2560, 1, k, k, 0, 0, k);
    model.next_sequence = 3;
    model.axi_write(CAND_BASE, model.expected_record[0], 0);
    model.axi_write(CAND_BASE + BEAT_BYTES, model.expected_record[1], 1);
    model.axi_write(CAND_BASE + 2 * BEAT_BYTES, model.expected_record[2], 0);
    model.record(model.expected_record[0]);
    model.record({224'h0, 32'd8});
    model.record(model.expected_record[2]);
    expect_equal("slot left as it was", model.errors, 0);

    // Around the ring, slot 0 keeps record 0 when the write of record 4 fails
    model.next_sequence = 6;
    model.axi_write(CAND_BASE + 3 * BEAT_BYTES, model.expected_record[3], 0);
    model.axi_write(CAND_BASE, model.expected_record[4], 1);
    model.axi_write(CAND_BASE + BEAT_BYTES, model.expected_record[5], 0);
    model.record(model.expected_record[3]);
    model.record(model.expected_record[0]);
    model.record(model.expected_record[5]);
    expect_equal("older record kept", model.errors, 0);
    errors_before = model.errors;
    $display("selftest: the failed record read from its slot follows and must be reported");
    model.host_slot = 0;
    model.record(model.expected_record[4]);
    expect_equal("failed record caught", model.errors, errors_before + 1);
  endtask

  // Tiles of fills only are neither written nor read, stage 1 sums them as zeros and every channel is masked
  task automatic test_empty_tiles();
    chl_model_cfg cfg;
    chl_ref_model model;
    chl_block block;
    int errors_before;
    int differ;
    longint unsigned kurtosis;

    cfg = new(CHANNELS, COARSE);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    foreach (cfg.k1[c]) cfg.k1[c] = 16'(c % 32 * 256);
    foreach (cfg.dmc[d]) cfg.dmc[d] = 16'(d * 256);
    model = new(cfg);
    model.enable();

    // Data in spectra 0 to 19, then a jump that leaves the rest of block 0 to fills
    for (int s = 0; s < 20; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    send(model, 300, 0);
    expect_equal("empty tile blocks", model.blocks_made, 1);
    expect_equal("empty tiles of block 0 and the first of block 1", model.counter("EMPTY_TILES"), 8);
    expect_equal("tiles to write", model.tm_pending.size(), 1);
    block = model.blocks[0];
    expect_true("tile 0 holds data", !block.tiles[0].empty);
    expect_true("tile 1 empty", block.tiles[1].empty && !block.tiles[1].failed);

    // A write or a stage-1 read of an empty tile is reported
    errors_before = model.errors;
    $display("selftest: a write of an empty tile follows and must be reported");
    model.axi_write(TM_BASE + (CHANNELS + 3) * BEAT_BYTES, '0, 0);
    expect_equal("empty tile write caught", model.errors, errors_before + 1);
    model.read_request(0, TM_BASE + 5 * BEAT_BYTES, 1, 10);
    model.read_beat(0, 2'b00);
    expect_equal("tile 0 read", model.errors, errors_before + 1);
    $display("selftest: a read of an empty tile follows and must be reported");
    model.read_request(1, TM_BASE + (2 * CHANNELS + 5) * BEAT_BYTES, 1, 20);
    model.read_beat(1, 2'b00);
    expect_equal("empty tile read caught", model.errors, errors_before + 2);

    // Sums of subband 1 at coarse DM 3 from tile 0 alone
    model.stage1(block);
    differ = 0;
    for (int t = 0; t < 256; t++) begin
      int expected;
      expected = 0;
      for (int c = 32; c < 64; c++) begin
        int i;
        i = t - cfg.delta1(c, 3);
        if (i >= 0 && i < 32) expected += $signed(block.tiles[0].data[c*32+i]);
      end
      if (block.s1[(3 * CHANNELS / 32 + 1) * 256 + t] != shortint'(expected)) differ++;
    end
    expect_equal("sums with empty tiles as zeros", differ, 0);

    // A full tile of data, then a jump that leaves tiles 1 and 2 to fills and releases spectrum 96
    model = new(cfg);
    model.enable();
    for (int s = 0; s < 32; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    kurtosis = model.counter("KURTOSIS");
    send(model, 96 + REORDER_DEPTH, 0);
    expect_equal("fill tiles", model.counter("EMPTY_TILES"), 2);
    expect_equal("every channel of a fill tile masked", model.counter("KURTOSIS") - kurtosis, 2 * CHANNELS);
  endtask

  // Pacing releases during an outage, ring-full and trigger drops
  task automatic test_pacing_and_rings();
    chl_model_cfg cfg;
    chl_ref_model model;
    int errors_before;
    cfg = new(CHANNELS, COARSE);
    cfg.tm_base = TM_BASE;
    cfg.s1_base = S1_BASE;
    cfg.cand_base = CAND_BASE;
    cfg.cand_records = 4;
    cfg.spectrum_period = 2100;
    model = new(cfg);
    model.enable();

    // Send too few spectra for the tile statistic, so every channel of tile 0 is masked and its beats are 0
    for (int s = 0; s < 12; s++) begin
      send(model, s, 0);
      send(model, s, 1);
    end
    expect_equal("released before outage", model.released, 12);
    model.axi_write(TM_BASE + 3 * BEAT_BYTES, '0, 0);
    expect_equal("paced tile checked", model.errors, 0);
    expect_equal("paced release", model.released, 32);
    expect_equal("paced fills", model.counter("MISSING"), 20);
    expect_equal("masked tile is not empty", model.counter("EMPTY_TILES"), 0);

    // Six records, a ring of four and a host that has read nothing
    for (int k = 0; k < 6; k++)
      model.expected_record[k] = make_record(1000 + k, k, 1, 0, 2560, 1, k, k, 0, 0, k);
    model.next_sequence = 6;
    model.axi_write(CAND_BASE + BEAT_BYTES, model.expected_record[1], 0);
    model.axi_write(CAND_BASE, model.expected_record[0], 0);
    model.axi_write(CAND_BASE + 2 * BEAT_BYTES, model.expected_record[2], 0);
    expect_equal("responses out of order accepted", model.errors, 0);
    model.axi_write(CAND_BASE + 3 * BEAT_BYTES, model.expected_record[4], 0);
    model.settle_records(1);
    expect_equal("ring-full drop accepted", model.errors, 0);
    expect_equal("ring-full drops", model.ring_full_drops, 1);
    model.record(model.expected_record[0]);
    model.record(model.expected_record[1]);
    expect_equal("host reads checked", model.errors, 0);
    model.trigger(1000, {16'd0, 16'd2560, 8'd0, 8'd1, 16'd0});
    model.trigger(1002, {16'd2, 16'd2560, 8'd0, 8'd1, 16'd2});
    expect_equal("trigger drops", model.trigger_drops, 1);
    expect_equal("triggers checked", model.errors, 0);
    errors_before = model.errors;
    $display("selftest: a wrong trigger follows and must be reported");
    model.trigger(1003, {16'd3, 16'd2560, 8'd0, 8'd1, 16'd4});
    expect_equal("wrong trigger caught", model.errors, errors_before + 1);

    // A drop before the ring can be full is an error
    model = new(cfg);
    for (int k = 0; k < 3; k++)
      model.expected_record[k] = make_record(2000 + k, k, 1, 0, 2560, 1, k, k, 0, 0, k);
    model.next_sequence = 3;
    model.axi_write(CAND_BASE, model.expected_record[0], 0);
    $display("selftest: an early ring-full drop follows and must be reported");
    model.axi_write(CAND_BASE + BEAT_BYTES, model.expected_record[2], 0);
    model.settle_records(1);
    expect_equal("early drop caught", model.errors, 1);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("tables_out=%s", table_path));
    void'($value$plusargs("dump=%s", dump_dir));
    $display("selftest: seed %0d", seed);
    void'($urandom(seed));
    test_crc();
    test_gain();
    test_delays();
    test_boxcar();
    test_clustering();
    test_span();
    test_span_mean();
    test_normalizer();
    test_ingest();
    test_stale_run();
    test_alpha_limit();
    test_restart_at_start();
    test_pacing_steps();
    if (CHANNELS == 256 && COARSE == 8) test_generated_tables();
    test_pacing_and_rings();
    test_empty_tiles();
    test_read_errors();
    test_quarantine();
    test_failed_slot();
    test_end_to_end();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "model self-test failed");
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $fatal(1, "selftest: watchdog expired");
  end
endmodule

// Tier model self-test

module tb_tier_selftest;
  import chl_pkg::*;
  import chl_model_pkg::*;
  // Name the model's NUM_TIERS, which chl_pkg gives as well
  import chl_model_pkg::NUM_TIERS;

  localparam int WIDE = 4096;
  localparam int MISMATCH_LINES = 30;

  int passed = 0;
  int failed = 0;
  string vector_dir = "build/model/tier";

  int num_channels;
  int num_coarse;
  int seed;
  chl_model_cfg base[2];
  chl_tier_tables tables[2][NUM_TIERS];
  chl_tier_model tiers[NUM_TIERS];
  longint unsigned seq_number;

  // Expected lines, one ahead
  int expect_fd;
  string held_line;
  bit line_held;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MISMATCH_LINES) $display("selftest: FAIL %s", what);
    end
  endfunction

  // Readout hash, as the vector script computes it
  function automatic bit [31:0] mix(bit [31:0] value);
    value = value ^ (value >> 15);
    value = value * 32'h2C1B3C6D;
    value = value ^ (value >> 12);
    value = value * 32'h297A2D39;
    value = value ^ (value >> 15);
    return value;
  endfunction

  function automatic int base_sample(longint unsigned index, int channel);
    bit [31:0] spectrum;
    bit [31:0] h;
    spectrum = index[31:0];
    h = spectrum * 32'h9E3779B1 + 32'(channel) * 32'h85EBCA77 + 32'(seed) * 32'hC2B2AE3D;
    h = mix(h);
    if ((32'(spectrum >> 3) + 32'(channel)) % 53 == 0) return h[7] ? 120 : -120;
    return int'(h % 97) - 48;
  endfunction

  function automatic bit channel_masked(longint unsigned tile_index, int channel);
    bit [31:0] h;
    h = tile_index[31:0] * 32'h632BE5AB + 32'(channel) * 32'h1B873593 + 32'(seed);
    return mix(h) % 29 == 0;
  endfunction

  // Take the next expected line of a kind, tier and block, or leave it for a later pass
  function automatic bit next_line(string kind, int tier, int number, output string line);
    string word;
    int line_tier;
    int line_number;
    if (!line_held) begin
      held_line = "";
      if ($fgets(held_line, expect_fd) == 0) return 0;
      line_held = 1;
    end
    if ($sscanf(held_line, "%s %d %d", word, line_tier, line_number) != 3) return 0;
    if (word != kind || line_tier != tier || line_number != number) return 0;
    line = held_line;
    line_held = 0;
    return 1;
  endfunction

  // Ring beats of the block's tier tiles: address, strobe and the strobed bytes
  function automatic void check_tm(chl_tier_pass pass, int number);
    string line;
    string word;
    int tier;
    int block;
    longint unsigned addr;
    logic [31:0] strobe;
    logic [255:0] bytes;
    int lines;
    int beats;
    int empty_tiles;
    logic [AXI_DATA_W-1:0] seen[longint unsigned];
    foreach (pass.tm_beats[k]) seen[{pass.tm_beats[k].addr[31:0], pass.tm_beats[k].strobe}] = pass.tm_beats[k].data;
    lines = 0;
    while (next_line("tm", pass.tier, number, line)) begin
      longint unsigned key;
      int first_byte;
      void'($sscanf(line, "%s %d %d %h %h %h", word, tier, block, addr, strobe, bytes));
      key = {addr[31:0], strobe};
      lines++;
      first_byte = 0;
      while (!strobe[first_byte]) first_byte++;
      if (!seen.exists(key)) begin
        check(0, $sformatf("tier %0d block %0d: no beat at 0x%0h with strobe %08h", tier, block, addr, strobe));
        continue;
      end
      for (int b = 0; b < 32; b++) begin
        if (!strobe[b]) continue;
        if (seen[key][8*b+:8] == bytes[8*(b-first_byte)+:8]) passed++;
        else check(0, $sformatf("tier %0d block %0d: beat 0x%0h byte %0d = %02h, expected %02h", tier, block, addr, b,
                        seen[key][8*b+:8], bytes[8*(b-first_byte)+:8]));
      end
    end
    if (lines > 0) check(lines == pass.tm_beats.size(),
                         $sformatf("tier %0d block %0d: %0d ring beats, expected %0d", pass.tier, number,
                                   pass.tm_beats.size(), lines));

    // Compare the beat count and the empty tier tiles of every pass, listed or not
    if (!next_line("tmcount", pass.tier, number, line)) begin
      check(0, $sformatf("tier %0d block %0d: no ring beat count in the vectors", pass.tier, number));
      return;
    end
    void'($sscanf(line, "%s %d %d %d %d", word, tier, block, beats, empty_tiles));
    check(beats == pass.tm_beats.size() && empty_tiles == pass.empty_tiles,
          $sformatf("tier %0d block %0d: %0d ring beats and %0d empty tier tiles, expected %0d and %0d", tier, block,
                    pass.tm_beats.size(), pass.empty_tiles, beats, empty_tiles));
  endfunction

  // Stage-1 sums and their ring beats, stream by stream
  function automatic void check_s1(chl_tier_pass pass, int number);
    string line;
    string word;
    int tier;
    int block;
    int stream;
    longint unsigned addr;
    logic [WIDE-1:0] sums;
    int length;
    int beats;
    int streams;
    length = pass.length();
    beats = length / 16;
    streams = 0;
    while (next_line("s1", pass.tier, number, line)) begin
      void'($sscanf(line, "%s %d %d %d %h %h", word, tier, block, stream, addr, sums));
      streams++;
      for (int t = 0; t < length; t++) begin
        if (16'(pass.s1_value[stream*length+t]) == sums[16*t+:16]) passed++;
        else check(0, $sformatf("tier %0d block %0d: S1 stream %0d t %0d = %0d, expected %0d", tier, block, stream, t,
                        pass.s1_value[stream*length+t], $signed(sums[16*t+:16])));
      end
      for (int b = 0; b < beats; b++) begin
        tier_beat_t beat;
        beat = pass.s1_beats[stream*beats+b];
        if (beat.addr == addr + 32 * b && beat.data == sums[256*b+:256] && beat.strobe == '1) passed++;
        else check(0, $sformatf("tier %0d block %0d: stage-1 beat %0d of stream %0d at 0x%0h, expected 0x%0h", tier, block,
                        b, stream, beat.addr, addr + 32 * b));
      end
    end
    check(streams == num_coarse / 2 * (num_channels / SUBBAND_CHANNELS),
          $sformatf("tier %0d block %0d: %0d stage-1 streams in the vectors", pass.tier, number, streams));
  endfunction

  // Dedispersed samples, lead-in first, with their flags and each trial's fault
  function automatic void check_dd(chl_tier_pass pass, int number, ref int unflagged);
    string line;
    string word;
    int tier;
    int block;
    int trial;
    int fault;
    logic [WIDE-1:0] words;
    int samples;
    int trials;
    samples = pass.samples();
    trials = 0;
    while (next_line("dd", pass.tier, number, line)) begin
      int bad;
      void'($sscanf(line, "%s %d %d %d %d %h", word, tier, block, trial, fault, words));
      trials++;
      if (pass.trial_fault[trial] == fault) passed++;
      else check(0, $sformatf("tier %0d block %0d: trial %0d fault %0d, expected %0d", tier,
                                                        block, trial, pass.trial_fault[trial], fault));
      bad = 0;
      for (int k = 0; k < samples; k++) begin
        logic [19:0] expected;
        logic [19:0] seen;
        expected = words[20*k+:20];
        seen = {1'b0, pass.dd_flag[trial*samples+k], 18'(pass.dd_value[trial*samples+k])};
        if (!expected[18]) unflagged++;
        if (seen != expected) begin
          bad++;
          check(0, $sformatf("tier %0d block %0d: trial %0d t %0d flag %0d value %0d, expected flag %0d value %0d",
                             tier, block, trial, k - TIER_LEAD, seen[18], $signed(seen[17:0]), expected[18],
                             $signed(expected[17:0])));
        end
      end
      if (bad == 0) passed++;
    end
    check(trials == pass.dd_flag.size() / samples, $sformatf("tier %0d block %0d: %0d trials in the vectors",
                                                             pass.tier, number, trials));
  endfunction

  // Fill one trial of a hand-made pass: the lead-in and the block alternate +8 and -8 unless told otherwise
  function automatic chl_tier_pass directed_pass(int tier, longint unsigned number, longint unsigned index);
    chl_tier_pass pass;
    pass = new(tier, number, index);
    pass.dd_value = new[pass.samples()];
    pass.dd_flag = new[pass.samples()];
    pass.trial_fault = new[1];
    foreach (pass.dd_value[k]) pass.dd_value[k] = (k % 2 == 0) ? 8 : -8;
    return pass;
  endfunction

  // Hand-computed cases of the tier arithmetic, search and clustering
  task automatic test_directed();
    chl_tier_bxs_model bxs;
    chl_tier_clu_model clu;
    chl_tier_pass pass;
    int thresh[NUM_WIDTHS];
    logic [255:0] records[$];
    cand_record_t record;
    longint unsigned seq;
    longint unsigned index;
    longint first;
    int hits;

    // Tier samples: rounding, arithmetic shift and the limit
    check(tier_sample(3, 1) == 2 && tier_sample(-3, 1) == -1 && tier_sample(-5, 3) == -1 && tier_sample(6, 3) == 2,
          "tier sample rounding");
    check(tier_sample(508, 2) == 127 && tier_sample(-508, 2) == -127 && tier_sample(254, 1) == 127,
          "tier sample limit");
    check(tier_first_dm(8, 1) == 128 && tier_first_dm(8, 3) == 256 && tier_first_dm(64, 2) == 1536,
          "global number of a tier's first trial");
    check(tier_default_tiles(1) == 40 && tier_default_tiles(2) == 28 && tier_default_tiles(3) == 22,
          "reset values of TIERk_TM_TILES");
    check(tier_counter_index(1, 0) == 29 && tier_counter_index(3, 5) == 46, "tier counter numbers");

    // Statistics of tier 2 over the four passes of super-block 40, none formed before its last pass
    foreach (thresh[w]) thresh[w] = 1536;
    bxs = new(2, 1);
    index = 40 * 256 * 4;
    for (int k = 0; k < 4; k++) begin
      pass = directed_pass(2, k, index + k * BLOCK_SPECTRA);
      if (k == 0) for (int t = 0; t < TIER_LEAD; t++) pass.dd_value[t] = 5000;
      bxs.search_trial(0, 200, pass, thresh, 128, 8'h30, 8'h1A, 50);
      check(pass.hits.size() == 0, $sformatf("tier 2 pass %0d of the first super-block raises no hit", k));
      if (k == 0) check(bxs.n[0] == 64 && bxs.sum2[0] == 4096, "the lead-in is not accumulated");
      if (k < 3) check(!bxs.valid[0], $sformatf("no statistics after pass %0d of the super-block", k));
    end
    check(bxs.valid[0] && bxs.mu[0] == 0 && bxs.sigma[0] == 2048 && bxs.n[0] == 0,
          $sformatf("statistics of the super-block: valid %0d mu %0d sigma %0d", bxs.valid[0], bxs.mu[0], bxs.sigma[0]));

    // A width-2 boxcar across the lead-in at offset 64 (B = 200, Div = 2896, S/N = floor(51200 * 256 / 2896)),
    // and a width-4 boxcar at offset 66 (B = 108, Div = 4096, S/N = floor(27648 * 256 / 4096))
    pass = directed_pass(2, 4, index + 4 * BLOCK_SPECTRA);
    pass.dd_value[TIER_LEAD-2] = -100;
    pass.dd_value[TIER_LEAD-1] = 100;
    pass.dd_value[TIER_LEAD] = 100;
    pass.dd_value[TIER_LEAD+1] = -100;
    bxs.search_trial(0, 200, pass, thresh, 128, 8'h30, 8'h1A, 50);
    check(pass.hits.size() == 2, $sformatf("two hits, the first across the lead-in, %0d seen", pass.hits.size()));
    if (pass.hits.size() == 2) begin
      check(pass.hits[0].time_offset == 64 && pass.hits[0].width_code == 1 && pass.hits[0].snr == 4525 &&
                pass.hits[0].dm == 200 && pass.hits[0].tier == 2,
            $sformatf("hit offset %0d width code %0d snr %0d dm %0d", pass.hits[0].time_offset,
                      pass.hits[0].width_code, pass.hits[0].snr, pass.hits[0].dm));
      check(pass.hits[1].time_offset == 66 && pass.hits[1].width_code == 2 && pass.hits[1].snr == 1728,
            $sformatf("hit offset %0d width code %0d snr %0d", pass.hits[1].time_offset, pass.hits[1].width_code,
                      pass.hits[1].snr));
    end

    // A stream start in the middle of the super-block discards the accumulation of its first pass
    bxs.stream_start();
    for (int k = 5; k < 8; k++) begin
      pass = directed_pass(2, k, index + k * BLOCK_SPECTRA);
      pass.dd_value[TIER_LEAD+3] = (k == 5) ? 3000 : 8;
      bxs.search_trial(0, 200, pass, thresh, 128, 8'h30, 8'h1A, 50);
      check(pass.hits.size() == 0, $sformatf("no hit in pass %0d after the stream start", k));
    end
    check(bxs.valid[0] && bxs.sigma[0] > 2048,
          $sformatf("statistics from the three passes after the stream start: sigma %0d", bxs.sigma[0]));

    // Clustering of tier 2: a record at D j + D - 1 with times in base spectra and the tier in its flags
    clu = new(2, 8, 16, 16);
    seq = 7;
    index = 64'd1_048_576;
    first = longint'(index / 4);
    clu.start_pass(10, index, 1, 0);
    clu.hit(200, first + 5, 2, 3000, 100, 0);
    clu.hit(201, first + 3, 0, 2000, 101, 0);
    clu.dm_end(201);
    clu.dm_end(220);
    clu.end_pass(0, 11, seq, records);
    check(records.size() == 1, $sformatf("one tier record, %0d seen", records.size()));
    if (records.size() == 1) begin
      record = records[0];
      check(record.peak_index == 4 * (first + 5) + 3 && record.dm == 200 && record.width == 4 &&
                record.flags == 8'h40 && record.snr == 3000 && record.hits == 2 && record.dm_low == 200 &&
                record.dm_high == 201 && $signed(record.time_low) == -8 && record.time_high == 0 &&
                record.sequence_number == 7,
            $sformatf("tier record %064h", records[0]));
    end

    // A cluster carried into the tier's pass of the next block is released there, with the carried flag
    records.delete();
    clu.start_pass(11, index + 256, 0, 0);
    clu.hit(210, first + 64 + 62, 1, 4000, 120, 0);
    clu.end_pass(0, 12, seq, records);
    check(records.size() == 0 && clu.context_valid, "the cluster at the pass end is carried in the context");
    clu.start_pass(12, index + 512, 0, 0);
    clu.dm_end(230);
    clu.end_pass(0, 13, seq, records);
    check(records.size() == 1 && records[0][95:88] == 8'h42 && records[0][63:0] == 4 * (first + 126) + 3,
          $sformatf("carried tier record %064h", records.size() > 0 ? records[0] : 256'h0));

    // A context stamped for another block is dropped with its carried cluster
    records.delete();
    clu.start_pass(13, index + 768, 0, 0);
    clu.hit(210, first + 192 + 63, 1, 4000, 120, 0);
    clu.end_pass(0, 14, seq, records);
    clu.start_pass(15, index + 1280, 0, 0);
    clu.end_pass(0, 16, seq, records);
    check(records.size() == 0, $sformatf("a context of block 14 is dropped at block 15, %0d records", records.size()));

    // Seventeen opened clusters veto the pass for a storm, and the next two passes absorb by the span
    records.delete();
    clu.start_pass(16, index + 1536, 0, 0);
    for (int k = 0; k < 17; k++) clu.hit(128 + 20 * k, first + 384 + k, 0, 2000, 10 * k, 0);
    clu.end_pass(0, 17, seq, records);
    check(records.size() == 1 && records[0][95:88] == 8'h49 && records[0][63:0] == index + 1536 &&
              records[0][127:112] == 17,
          $sformatf("storm veto record %064h", records.size() > 0 ? records[0] : 256'h0));
    clu.start_pass(17, index + 1792, 0, 0);
    hits = clu.span_hits;
    clu.hit(140, first + 448 + 5, 0, 2000, 10, 0);
    clu.hit(141, first + 448 + 40, 0, 2000, 10, 0);
    check(clu.span_hits == hits + 1, $sformatf("one span hit at E + S + w - 1 and none past it, %0d",
                                                clu.span_hits - hits));
    $display("selftest: directed tier cases done, %0d passed, %0d failed", passed, failed);
  endtask

  // Noise of 8 units around 64, from a fixed sequence
  int noise_state = 12345;
  function automatic real noise();
    real sum;
    sum = 0.0;
    for (int k = 0; k < 4; k++) begin
      noise_state = noise_state * 1103515245 + 12345;
      sum += real'((noise_state >>> 16) & 16'h7FFF) / 32768.0 - 0.5;
    end
    return sum * 1.732;
  endfunction

  // The tier part of a top-level run on the reference model: a stream with every tier enabled, a pulse in
  // tier 1, and every expectation fed back through the observation calls in pass order
  task automatic test_checker();
    localparam int BLOCKS = 16;
    localparam int TIER_TRIAL = 40;
    localparam int PULSE_WIDTH = 8;
    localparam longint unsigned PULSE_INDEX = 14 * 256 + 100;
    localparam longint unsigned GAP_INDEX = 2 * 256;
    localparam int GAP_SPECTRA = 128;
    chl_model_cfg cfg;
    chl_ref_model model;
    chl_tier_mirror mirror;
    chl_tier_checker tier_part;
    chl_tier_tables tier_tables[NUM_TIERS];
    int delays[];
    int channels;
    int errors_before;
    bit found;
    int tier_records;
    longint unsigned empty_addr;
    longint unsigned data_addr;

    cfg = new(256, 8);
    cfg.load_tables("dv/tests/cases/tables_reduced.txt");
    cfg.tm_base = 64'h10_0000_0000;
    cfg.s1_base = 64'h20_0000_0000;
    cfg.cand_base = 64'h30_0000_0000;
    cfg.cand_records = 256;
    channels = cfg.num_channels;
    mirror = new(cfg.num_coarse);
    for (int k = 0; k < NUM_TIERS; k++) tier_tables[k] = mirror.bank[0][k];
    check(load_tier_tables("dv/tests/cases/tables_tiers_reduced.txt", tier_tables) > 0, "tier tables loaded");
    model = new(cfg);
    tier_part = new(model, mirror);
    model.tiers = tier_part;
    for (int k = 0; k < NUM_TIERS; k++)
      tier_part.rings(k + 1, 64'h40_0000_0000 + 64'h1_0000_0000 * k, tier_default_tiles(k + 1),
                    64'h50_0000_0000 + 64'h1_0000_0000 * k, TIER_S1_MIN_BLOCKS);
    tier_part.tier_ctrl(32'h7, 4'hF);
    model.enable();

    // Delays of the tier 1 pulse in base spectra
    delays = new[channels];
    foreach (delays[c])
      delays[c] = 2 * (tier_tables[0].delta1(cfg, c, TIER_TRIAL / 16) + tier_tables[0].delta2(cfg, c / 32, TIER_TRIAL));
    $display("selftest: checker stream, %0d blocks, pulse at %0d in tier 1 trial %0d (global %0d), sweep %0d",
             BLOCKS, PULSE_INDEX, TIER_TRIAL, tier_first_dm(8, 1) + TIER_TRIAL, delays[channels-1]);
    $display("selftest: spectra %0d to %0d left out, so they become fills", GAP_INDEX, GAP_INDEX + GAP_SPECTRA - 1);

    for (longint unsigned index = 0; index < BLOCKS * 256; index++) begin
      if (index >= GAP_INDEX && index < GAP_INDEX + GAP_SPECTRA) continue;
      for (int half = 0; half < 2; half++) begin
        logic [63:0] beats[$];
        logic [63:0] beat0;
        logic [63:0] beat1;
        beat0 = {16'h0000, index[47:0]};
        beat1 = {16'h0000, 16'h0000, 16'(channels / 2), 16'(half * channels / 2)};
        beat1[63:48] = header_crc(beat0, beat1);
        beats.push_back(beat0);
        beats.push_back(beat1);
        for (int k = 0; k < channels / 2 / 8; k++) begin
          logic [63:0] payload;
          for (int j = 0; j < 8; j++) begin
            int c;
            real value;
            c = half * channels / 2 + 8 * k + j;
            value = 64.0 + 8.0 * noise();
            if (longint'(index) >= longint'(PULSE_INDEX) - delays[c] &&
                longint'(index) < longint'(PULSE_INDEX) - delays[c] + PULSE_WIDTH)
              value += 3.0;
            payload[8*j+:8] = 8'($rtoi(value + 0.5));
          end
          beats.push_back(payload);
        end
        model.packet(beats);
      end
    end
    model.disable_stream();
    check(model.blocks_made == BLOCKS, $sformatf("%0d blocks made", model.blocks_made));

    // Four empty base tiles give two empty tier tiles in tier 1, one in tier 2 and none in tier 3
    check(model.counter("EMPTY_TILES") == GAP_SPECTRA / 32 && model.counter("EMPTY_TIER_TILES") == 3 &&
              tier_part.tiers[0].count["EMPTY_TIER_TILES"] == 2 && tier_part.tiers[1].count["EMPTY_TIER_TILES"] == 1 &&
              !tier_part.tiers[2].count.exists("EMPTY_TIER_TILES"),
          $sformatf("%0d empty tiles and %0d empty tier tiles", model.counter("EMPTY_TILES"),
                    model.counter("EMPTY_TIER_TILES")));

    // Tier ring beats back, as written, after a burst check that passes and one that must fail
    errors_before = model.errors;
    tier_part.tm_burst(2, tier_part.tiers[1].tm_base + 256 * 5, 8);
    check(model.errors == errors_before, "an aligned tier burst is accepted");
    tier_part.tm_burst(2, tier_part.tiers[1].tm_base + 32 * 4, 8);
    check(model.errors == errors_before + 1, "a tier burst that is not 256-byte aligned is reported");
    model.errors = errors_before;
    for (int k = 0; k < NUM_TIERS; k++) begin
      longint unsigned keys[$];
      foreach (tier_part.tm_expected[k][key]) keys.push_back(key);
      foreach (keys[n]) begin
        while (tier_part.tm_expected[k].exists(keys[n])) begin
          logic [AXI_DATA_W-1:0] data;
          longint unsigned addr;
          data = tier_part.tm_expected[k][keys[n]][0].data;
          addr = tier_part.tiers[k].tm_base[63:32] << 32 | keys[n][63:32];
          tier_part.tm_write(k + 1, addr, data, keys[n][31:0], 0);
        end
      end
    end

    // Block by block: the base pass, then the passes of tiers 1 to 3
    for (int n = 0; n < BLOCKS; n++) begin
      chl_block block;
      block = model.blocks[n];
      foreach (block.tiles[t]) begin
        if (block.tiles[t].empty) continue;
        for (int c = 0; c < channels; c++) begin
          logic [255:0] beat;
          for (int s = 0; s < 32; s++) beat[8*s+:8] = block.tiles[t].data[c*32+s];
          model.axi_write(cfg.tm_base + ((block.tiles[t].number % cfg.tm_tiles) * channels + c) * 32, beat, 0);
        end
      end
      model.stage1(block);
      for (int q = 0; q < cfg.num_coarse * cfg.num_subbands(); q++)
        for (int b = 0; b < 16; b++) begin
          logic [255:0] beat;
          for (int j = 0; j < 16; j++) beat[16*j+:16] = block.s1[q*256+16*b+j];
          model.axi_write(cfg.s1_base + (longint'(q) * cfg.s1_blocks + block.number % cfg.s1_blocks) * 512 + b * 32,
                          beat, 0);
        end
      model.stage2(block);
      for (int dm = 0; dm < cfg.num_dms(); dm++)
        for (int t = 0; t < 256; t++) begin
          dd_sample_t sample;
          sample = '0;
          sample.dm = DM_W'(dm);
          sample.sweep = SWEEP_W'(block.tables.sweep(dm));
          sample.time_offset = BLOCK_W'(t);
          sample.value = S2_SUM_W'(block.dd_value[dm*256+t]);
          sample.flag = block.dd_flag[dm*256+t];
          sample.fault = model.trial_fault(block, dm);
          sample.dm_first = (t == 0);
          sample.dm_last = (t == 255);
          sample.block_last = (dm == cfg.num_dms() - 1) && (t == 255);
          sample.block_index = block.index;
          sample.bank = 1'(cfg.bank);
          model.dd_sample(sample);
        end
      foreach (block.hits[k]) model.hit(block.hits[k]);

      // Read tier 1's first tier tile of the gap block, which is empty, and the first one after the gap
      if (block.index == GAP_INDEX) begin
        chl_tier_model tier1;
        tier1 = tier_part.tiers[0];
        empty_addr = tier1.tm_base + 32 * ((tier1.tile_of_time[GAP_INDEX / 2 / 32] % tier1.tm_tiles) * channels + 7);
        data_addr = tier1.tm_base + 32 * ((tier1.tile_of_time[GAP_INDEX / 2 / 32 + 2] % tier1.tm_tiles) * channels + 7);
        errors_before = model.errors;
        model.read_request(0, data_addr, 1, 0);
        model.read_beat(0, 2'b00);
        check(model.errors == errors_before, "a tier read of a tier tile with data is accepted");
        $display("selftest: a tier read of an empty tier tile follows and must be reported");
        model.read_request(0, empty_addr, 1, 0);
        model.read_beat(0, 2'b00);
        check(model.errors == errors_before + 1, "a tier read of an empty tier tile is reported");
        model.errors = errors_before;
      end

      for (int k = 0; k < NUM_TIERS; k++) begin
        chl_tier_pass pass;
        tier_part.start_stage1(k);
        pass = tier_part.stage2_passes[k][0];
        foreach (pass.s1_beats[b]) tier_part.s1_write(k + 1, pass.s1_beats[b].addr, pass.s1_beats[b].data, 0);
        tier_part.start_stage2(k);
        foreach (pass.dd_flag[place])
          tier_part.dd_sample(k + 1, tier_part.tiers[k].first_dm + place / pass.samples(), place % pass.samples(),
                            pass.dd_value[place], pass.dd_flag[place], pass.trial_fault[place/pass.samples()]);
        foreach (pass.hits[h]) tier_part.hit(pass.hits[h]);
      end
    end

    // Records of every pass in sequence order, through the ring, the host and the trigger port
    found = 0;
    tier_records = 0;
    for (longint unsigned number = 0; number < model.next_sequence; number++) begin
      cand_record_t record;
      record = model.expected_record[number];
      if (record.flags[6:5] != 0) begin
        tier_records++;
        $display("selftest: tier %0d record %0d peak %0d dm %0d width %0d snr %0d hits %0d flags %02h",
                 record.flags[6:5], number, record.peak_index, record.dm, record.width, record.snr, record.hits,
                 record.flags);
      end
      if (record.flags[6:5] == 1 && record.dm >= tier_first_dm(8, 1) + TIER_TRIAL - 1 &&
          record.dm <= tier_first_dm(8, 1) + TIER_TRIAL + 1 && record.snr > 8 * 256 &&
          record.peak_index + 2 * PULSE_WIDTH >= PULSE_INDEX + PULSE_WIDTH &&
          record.peak_index <= PULSE_INDEX + 2 * PULSE_WIDTH)
        found = 1;
      model.axi_write(cfg.cand_base + (number % cfg.cand_records) * 32, record, 0);
      model.record(record);
      model.trigger(record.peak_index, {record.sequence_number[15:0], record.snr, record.flags, record.width, record.dm});
    end
    check(found, "tier 1 pulse found as a tier 1 record");
    model.final_check();
    tier_part.final_check();
    check(model.errors == 0, $sformatf("checker stream errors %0d", model.errors));
    for (int k = 1; k <= NUM_TIERS; k++)
      $display("selftest: tier %0d: %0d passes, %0d hits, %0d records", k, tier_part.counter(k, 4),
               tier_part.counter(k, 0), tier_part.counter(k, 3));
    check(tier_part.counter(1, 4) == BLOCKS && tier_part.counter(3, 4) == BLOCKS, "every block searched in every tier");

    // A tier sample that differs must be reported
    errors_before = model.errors;
    tier_part.dd_sample(1, 0, 0, 0, 0, 0);
    check(model.errors > errors_before, "a stray tier sample is reported");
  endtask

  initial begin
    string path;
    string line;
    string word;
    int fd;
    int blocks;
    int passes;
    int unflagged;
    chl_tier_block pending[NUM_TIERS];
    byte unsigned readout[];
    longint unsigned index;
    int number;
    int bank;

    test_directed();
    test_checker();
    if ($value$plusargs("vectors=%s", path)) vector_dir = path;
    fd = $fopen({vector_dir, "/tier_stimulus.txt"}, "r");
    expect_fd = $fopen({vector_dir, "/tier_expected.txt"}, "r");
    if (fd == 0 || expect_fd == 0) begin
      $display("selftest: FAIL cannot open the tier vectors in %s", vector_dir);
      $display("0 passed, 1 failed");
      $fatal(1, "no vectors");
    end
    line_held = 0;
    blocks = 0;
    passes = 0;
    unflagged = 0;
    seq_number = 0;

    while ($fgets(line, fd) != 0) begin
      void'($sscanf(line, "%s", word));
      if (word == "config") begin
        int tm_tiles;
        int s1_blocks;
        int mask_frac;
        void'($sscanf(line, "%s %d %d %d %d %d %d", word, num_channels, num_coarse, seed, tm_tiles, s1_blocks,
                      mask_frac));
        for (int b = 0; b < 2; b++) begin
          base[b] = new(num_channels, num_coarse);
          base[b].mask_frac = mask_frac;
          base[b].bank = b;
          for (int k = 0; k < NUM_TIERS; k++) tables[b][k] = new(k + 1, num_coarse);
        end
        for (int k = 0; k < NUM_TIERS; k++) tiers[k] = new(base[0], k + 1);
        $display("selftest: %0d channels, %0d coarse DMs, seed %0d", num_channels, num_coarse, seed);
      end else if (word == "rings") begin
        int tier;
        longint unsigned tm_base;
        int tm_tiles;
        longint unsigned s1_base;
        int s1_blocks;
        void'($sscanf(line, "%s %d %h %d %h %d", word, tier, tm_base, tm_tiles, s1_base, s1_blocks));
        tiers[tier-1].tm_base = tm_base;
        tiers[tier-1].tm_tiles = tm_tiles;
        tiers[tier-1].s1_base = s1_base;
        tiers[tier-1].s1_blocks = s1_blocks;
        tiers[tier-1].size_rings();
      end else if (word == "table") begin
        int table_bank;
        int select;
        int entry;
        int value;
        void'($sscanf(line, "%s %d %d %d %h", word, table_bank, select, entry, value));
        if (select >> TIER_SELECT_SHIFT == 0) begin
          base[0].set_entry(select, entry, value);
          base[1].set_entry(select, entry, value);
        end else begin
          check(tables[table_bank][(select>>TIER_SELECT_SHIFT)-1].set_entry(select & 7, entry, value),
                $sformatf("tier table line taken: %s", line));
        end
      end else if (word == "block") begin
        int stream_start;
        string enables;
        string history;
        string flush;
        void'($sscanf(line, "%s %d %d %d %d %s %s %s", word, number, index, stream_start, bank, enables, history,
                      flush));
        readout = new[num_channels * BLOCK_SPECTRA];
        for (int c = 0; c < num_channels; c++) begin
          for (int t = 0; t < BLOCK_SPECTRA; t++) begin
            int value;
            value = base_sample(index + t, c);
            if (channel_masked(index + (t / TILE_SPECTRA) * TILE_SPECTRA, c)) value = 0;
            readout[c*BLOCK_SPECTRA+t] = byte'(value);
          end
        end
        for (int k = 0; k < NUM_TIERS; k++) begin
          pending[k] = new(number, index, base[bank], tables[bank][k]);
          pending[k].stream_start = stream_start;
          pending[k].enabled = enables[k] == "1";
          pending[k].history_move = history[k] == "1";
          pending[k].flush = flush[k] == "1";
          pending[k].readout = readout;
        end
      end else if (word == "mask") begin
        int start;
        int count;
        void'($sscanf(line, "%s %d %d", word, start, count));
        for (int k = 0; k < NUM_TIERS; k++) begin
          for (int t = start; t < start + count; t++) begin
            pending[k].spectrum_mask[t] = 1;
            for (int c = 0; c < num_channels; c++) pending[k].readout[c*BLOCK_SPECTRA+t] = 0;
          end
        end
      end else if (word == "fail") begin
        string kind;
        int tier;
        int first;
        int second;
        int fields;
        fields = $sscanf(line, "%s %s %d %d %d", word, kind, tier, first, second);
        if (kind == "tm") pending[tier-1].tm_write_failed[first] = 1;
        else if (kind == "s1") pending[tier-1].s1_write_failed[first] = 1;
        else if (kind == "group") pending[tier-1].group_read_failed[first] = 1;
        else if (kind == "read" && fields == 5)
          pending[tier-1].tm_read_failed[longint'(first)*num_channels+second] = 1;
        else check(0, $sformatf("stimulus line understood: %s", line));
      end else if (word == "end") begin

        // Run the block's passes in pass order and compare each, leaving the search to the cases above
        for (int k = 0; k < NUM_TIERS; k++) begin
          chl_tier_pass pass;
          pass = tiers[k].take_block(pending[k], seq_number, 0);
          if (pass == null) continue;
          passes++;
          check_tm(pass, number);
          check_s1(pass, number);
          check_dd(pass, number, unflagged);
        end
        blocks++;
        if (blocks % 10 == 0) $display("selftest: %0d blocks, %0d passes compared", blocks, passes);
      end else begin
        check(0, $sformatf("stimulus line understood: %s", line));
      end
    end
    $fclose(fd);

    // Every expected line taken, and the run long enough to mean something
    if (!line_held) begin
      held_line = "";
      line_held = $fgets(held_line, expect_fd) != 0;
    end
    check(!line_held, $sformatf("expected line left over: %s", held_line));
    check(blocks >= 80 && passes > 0 && unflagged > 100000,
          $sformatf("%0d blocks, %0d passes and %0d unflagged samples compared", blocks, passes, unflagged));
    foreach (tiers[k]) check(tiers[k].errors == 0, $sformatf("tier %0d model errors %0d", k + 1, tiers[k].errors));
    foreach (tiers[k]) begin
      longint unsigned empty_tiles;
      empty_tiles = tiers[k].count.exists("EMPTY_TIER_TILES") ? tiers[k].count["EMPTY_TIER_TILES"] : 0;
      $display("selftest: tier %0d: %0d empty tier tiles", k + 1, empty_tiles);
      check(empty_tiles > 0, $sformatf("tier %0d met an empty tier tile", k + 1));
    end
    $display("selftest: %0d blocks, %0d passes, %0d unflagged samples compared", blocks, passes, unflagged);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tier self-test failed");
    $finish;
  end
endmodule

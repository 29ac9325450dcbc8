// Stage-1 dedispersion testbench

module tb_chl_sb1
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 256,
    parameter int NUM_COARSE = 8,
    parameter bit FULL_RUN = 1'b0
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int TM_TILES = 32;
  localparam int TM_BEATS = TM_TILES * NUM_CHANNELS;
  localparam int S1_BLOCKS = 36;
  localparam int SERIES_BEATS = 16;
  localparam int STREAM_BEATS = SERIES_BEATS * S1_BLOCKS;
  localparam int COMPUTE_CYCLES = NUM_SUBBANDS * NUM_COARSE * 128;
  localparam int NUM_STREAMS = NUM_COARSE * NUM_SUBBANDS;
  // Tier rings of other sizes than the base, so that every modulo differs
  localparam int TIER_TM_TILES[NUM_TIERS] = '{26, 21, 19};
  localparam int TIER_S1_BLOCKS[NUM_TIERS] = '{36, 38, 37};
  // Runs that stage 1 keeps in flight
  localparam int RUN_SLOTS = 16;
  localparam longint WATCHDOG_CYCLES = FULL_RUN ? 2_000_000 : 8_000 * NUM_SUBBANDS * NUM_COARSE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events;
  logic [FAULT_W-1:0] faults;

  chl_stage_if stage ();
  chl_mem_rd_if tm_rd ();
  chl_mem_wr_if s1_wr ();
  chl_tbl_rd_if #(
      .ADDR_W(CHAN_W),
      .DATA_W(FACTOR_W)
  ) k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_rd ();

  logic poison_valid;
  logic [RECENT_W-1:0] poison_block;
  logic [$clog2(NUM_COARSE)-1:0] poison_coarse;
  logic [$clog2(NUM_SUBBANDS)-1:0] poison_subband;
  logic poison_failed;
  logic [TIER_W-1:0] poison_tier;
  logic [RING_POS_W-1:0] poison_slot;
  logic [TIER_PART_W-1:0] poison_part;
  logic [NUM_TIERS-1:0] tier_clamp;

  chl_sb1 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .stage(stage),
      .tm_rd(tm_rd),
      .s1_wr(s1_wr),
      .poison_valid(poison_valid),
      .poison_block(poison_block),
      .poison_coarse(poison_coarse),
      .poison_subband(poison_subband),
      .poison_failed(poison_failed),
      .poison_tier(poison_tier),
      .poison_slot(poison_slot),
      .poison_part(poison_part),
      .k1_rd(k1_rd),
      .dmc_rd(dmc_rd),
      .events(events),
      .tier_clamp(tier_clamp),
      .faults(faults)
  );

  always #5 clk = ~clk;

  // Random source, identical in every simulator
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rnd_beat();
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < AXI_DATA_W / 32; i++) beat[32*i+:32] = rnd();
    return beat;
  endfunction

  // Loop bounds held in variables so that the simulator does not unroll the model
  int coarse_count = NUM_COARSE;
  int channel_count = NUM_CHANNELS;
  int subband_count = NUM_SUBBANDS;
  int beat_count = SERIES_BEATS;

  // Test state
  longint cycle = 0;
  `include "chl_tb_results.svh"
  int read_ready_pct = 80;
  int data_ready_pct = 70;
  int read_error_pct = 0;
  int ack_error_pct = 0;
  int read_latency_min = 3;
  int read_latency_max = 60;
  int read_timeout_pct = 0;
  int read_timeout = 200;
  int ack_latency_min = 2;
  int ack_latency_max = 80;

  logic [FACTOR_W-1:0] k1_table[2][NUM_CHANNELS];
  logic [FACTOR_W-1:0] dmc_table[2][NUM_PASSES][MAX_COARSE];
  // Time-major rings of the base and the tiers
  logic [AXI_DATA_W-1:0] tm_mem[NUM_PASSES][TM_BEATS];
  // Failed beats of each ring, one set for each of two blocks in flight
  bit read_error_beat[2][NUM_PASSES][TM_BEATS];
  // Subbands with a failed tile beat, and one beat made to fail in the first set only
  bit read_error_subband[2][NUM_SUBBANDS];
  int forced_error_address = -1;
  // Tile slots of each ring whose write failed
  bit failed_tile[NUM_PASSES][TM_TILES];
  int error_set = 0;
  logic [AXI_DATA_W-1:0] s1_mem[longint];
  int s1_writes[longint];
  int read_requests = 0;
  int bad_requests = 0;
  int timeouts = 0;
  int clamp_events = 0;
  int tier_clamp_events[NUM_TIERS] = '{0, 0, 0};
  int table_faults = 0;
  longint issue_cycles = 0;

  // The pass on offer, as the requests and reports must name it
  int pass_tier = 0;
  int pass_slot[2] = '{0, 0};
  int pass_part[2] = '{0, 0};
  int pass_series_beats = SERIES_BEATS;
  int bad_table_reads = 0;
  // Split write bursts at random lengths, as a page or stream end splits them
  bit split_bursts = 1'b0;

  function automatic int ring_tiles(int tier);
    return tier == 0 ? TM_TILES : TIER_TM_TILES[tier-1];
  endfunction

  function automatic int stream_beats(int tier);
    return SERIES_BEATS * (tier == 0 ? S1_BLOCKS : TIER_S1_BLOCKS[tier-1]);
  endfunction

  function automatic int pass_coarse(int tier);
    return tier == 0 ? NUM_COARSE : NUM_COARSE / 2;
  endfunction

  function automatic int pass_outputs(int tier);
    return BLOCK_SPECTRA >> tier;
  endfunction

  // Beat of a stream in the ring of a tier, wrapping at the stream's end
  function automatic longint s1_key(int tier, int stream, longint beat);
    return (longint'(tier) << 40) + longint'(stream) * stream_beats(tier) +
        beat % stream_beats(tier);
  endfunction

  function automatic int pass_cycles(int tier);
    int chunks;
    chunks = (pass_outputs(tier) + S1_LANES - 1) / S1_LANES;
    return NUM_SUBBANDS * pass_coarse(tier) * chunks * SUBBAND_CHANNELS;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      stop_at_watchdog();
    end
    if (events[EV_TABLE_CLAMP]) clamp_events++;
    for (int k = 0; k < NUM_TIERS; k++) if (tier_clamp[k]) tier_clamp_events[k]++;
    if (faults[FAULT_TABLE]) table_faults++;
    if (k1_rd.en) issue_cycles++;
  end

  // Measure how closely a load write follows the last compute read of the same RAM
  longint last_read[8];
  longint closest_write = -1;

  always @(posedge clk) begin
    for (int ram = 0; ram < 8; ram++) begin
      if (dut.u_buffer.ram_read[ram]) last_read[ram] = cycle;
      if (dut.u_buffer.ram_write[ram] && last_read[ram] > 0 &&
          (closest_write < 0 || cycle - last_read[ram] < closest_write))
        closest_write = cycle - last_read[ram];
    end
  end

  // Table reads with two cycles of latency
  logic [FACTOR_W-1:0] k1_stage;
  logic [FACTOR_W-1:0] dmc_stage;

  always @(posedge clk) begin
    if (k1_rd.en) k1_stage <= k1_table[k1_rd.bank][k1_rd.addr];
    if (dmc_rd.en) begin
      int tier;
      int coarse;
      tier   = int'(dmc_rd.addr[COARSE_W+:TIER_W]);
      coarse = int'(dmc_rd.addr[COARSE_W-1:0]);
      dmc_stage <= dmc_table[dmc_rd.bank][tier][coarse];
      if (tier != pass_tier || coarse >= pass_coarse(pass_tier)) bad_table_reads++;
    end
    k1_rd.data  <= k1_stage;
    dmc_rd.data <= dmc_stage;
  end

  // Read responder, beats returned out of order
  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    logic [RUN_W-1:0] beat;
    int tier;
    int address;
    bit timed_out;
  } read_beat_t;

  read_beat_t read_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      tm_rd.req_ready <= 1'b0;
      tm_rd.rsp_valid <= 1'b0;
      read_pending.delete();
    end else begin
      tm_rd.rsp_valid <= 1'b0;
      if (tm_rd.req_valid && tm_rd.req_ready) begin
        longint due;
        int returned;
        read_requests++;
        if (tm_rd.req.ring != RING_TM || tm_rd.req.stream != 0 ||
            tm_rd.req.beats != SUBBAND_CHANNELS || tm_rd.req.tier != TIER_W'(pass_tier))
          bad_requests++;
        due = cycle + rnd_range(read_latency_min, read_latency_max);
        // A timed-out run returns its first beats, and the rest as errors at the timeout
        returned = SUBBAND_CHANNELS;
        if (rnd_range(1, 100) <= read_timeout_pct) begin
          returned = rnd_range(0, SUBBAND_CHANNELS - 1);
          timeouts++;
        end
        for (int k = 0; k < SUBBAND_CHANNELS; k++) begin
          read_beat_t entry;
          entry.timed_out = k >= returned;
          entry.due = entry.timed_out ? cycle + read_timeout : due + rnd_range(0, 8);
          entry.tag = tm_rd.req.tag;
          entry.beat = RUN_W'(k);
          entry.tier = int'(tm_rd.req.tier);
          entry.address = (int'(tm_rd.req.offset) + k) % (ring_tiles(entry.tier) * NUM_CHANNELS);
          read_pending.push_back(entry);
        end
      end
      tm_rd.req_ready <= rnd_range(1, 100) <= read_ready_pct;
      if (read_pending.size() > 0) begin
        int pick;
        pick = rnd_range(0, read_pending.size() > 16 ? 15 : read_pending.size() - 1);
        if (read_pending[pick].due <= cycle) begin
          bit error;
          error = rnd_range(1, 100) <= read_error_pct || read_pending[pick].timed_out ||
              (error_set == 0 && read_pending[pick].tier == 0 &&
               read_pending[pick].address == forced_error_address);
          tm_rd.rsp_valid <= 1'b1;
          tm_rd.rsp_tag <= read_pending[pick].tag;
          tm_rd.rsp_beat <= read_pending[pick].beat;
          tm_rd.rsp_error <= error;
          tm_rd.rsp_data  <= error ? rnd_beat() :
              tm_mem[read_pending[pick].tier][read_pending[pick].address];
          if (error) begin
            read_error_beat[error_set][read_pending[pick].tier][read_pending[pick].address] = 1'b1;
            read_error_subband[error_set][(read_pending[pick].address%NUM_CHANNELS)/
                SUBBAND_CHANNELS] = 1'b1;
          end
          read_pending.delete(pick);
        end
      end
    end
  end

  // Write responder, bursts acknowledged out of order
  typedef struct {
    int tier;
    logic [STREAM_W-1:0] stream;
    logic [OFFSET_W-1:0] offset;
    logic [TAG_W-1:0] tag;
    int run;
    int beats;
    int received;
    int acked;
    int burst_end;
  } write_req_t;

  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    int run;
    logic [3:0] beats;
    bit error;
    bit held;
  } ack_t;

  // A burst whose acknowledgement is held back, by run number in the pass and burst in the run
  typedef struct {
    int run;
    int burst;
    int cycles;
    bit error;
  } hold_t;

  write_req_t write_queue[$];
  ack_t ack_pending[$];
  int write_errors = 0;
  int bad_writes = 0;
  int bad_reports = 0;

  // Run results reported for the stage-2 poison map, one set for each of two blocks in flight
  bit run_error[2][NUM_STREAMS];
  int run_reports[2][NUM_STREAMS];
  bit run_reported_failed[2][NUM_STREAMS];
  int run_wrong_block = 0;
  int blocks_started = 0;
  int slot_uses[NUM_TIERS] = '{0, 0, 0};
  int tier_reports = 0;
  int read_poisoned_runs = 0;

  // Runs of the pass in request order, counted in flight from request to their last acknowledgement
  hold_t holds[$];
  int run_stream[$];
  int stream_run[int];
  int run_beats_acked[$];
  longint run_report_cycle[$];
  int runs_in_flight = 0;
  int max_in_flight = 0;
  int held_acks_sent = 0;

  // A base run is filed under its block, a tier run under its tier's slot use
  function automatic int expected_report_number();
    if (pass_tier == 0) return blocks_started - 1;
    return slot_uses[pass_tier-1] - 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      blocks_started <= 0;
      slot_uses <= '{0, 0, 0};
    end else begin
      // Blocks are numbered by their base passes and slot uses by the tier passes at part 0
      if (stage.start && pass_tier == 0) blocks_started <= blocks_started + 1;
      if (stage.start && pass_tier != 0 && pass_part[0] == 0) begin
        slot_uses[pass_tier-1] <= slot_uses[pass_tier-1] + 1;
      end
      if (poison_valid) begin
        if (stream_run.exists(poison_coarse * NUM_SUBBANDS + poison_subband))
          run_report_cycle[stream_run[poison_coarse*NUM_SUBBANDS+poison_subband]] = cycle;
        run_reports[error_set][poison_coarse*NUM_SUBBANDS+poison_subband]++;
        run_reported_failed[error_set][poison_coarse*NUM_SUBBANDS+poison_subband] = poison_failed;
        if (poison_block != RECENT_W'(expected_report_number())) run_wrong_block++;
        if (pass_tier != 0) tier_reports++;
        if (poison_tier != TIER_W'(pass_tier) || poison_slot != RING_POS_W'(pass_slot[error_set]) ||
            poison_part != TIER_PART_W'(pass_part[error_set]))
          bad_reports++;
      end
    end
  end

  task automatic clear_runs();
    foreach (run_error[set, q]) begin
      run_error[set][q] = 1'b0;
      run_reports[set][q] = 0;
      run_reported_failed[set][q] = 1'b0;
    end
    foreach (read_error_subband[set, s]) read_error_subband[set][s] = 1'b0;
    run_wrong_block = 0;
    bad_reports = 0;
    run_stream.delete();
    stream_run.delete();
    run_beats_acked.delete();
    run_report_cycle.delete();
    runs_in_flight = 0;
    max_in_flight  = 0;
  endtask

  // Every run is reported once per block. It fails when one of its bursts failed, or when a tile
  // beat of its subband failed in that block, whatever its coarse DM.
  task automatic check_runs(int blocks, int streams = NUM_STREAMS);
    int count_wrong = 0;
    int result_wrong = 0;
    int failed_runs = 0;
    int read_runs = 0;
    for (int set = 0; set < blocks; set++) begin
      for (int q = 0; q < streams; q++) begin
        bit read_failed;
        bit expect_failed;
        read_failed   = read_error_subband[set][q%NUM_SUBBANDS];
        expect_failed = run_error[set][q] || read_failed;
        if (run_reports[set][q] != 1) count_wrong++;
        if (run_reported_failed[set][q] != expect_failed) begin
          if (result_wrong < 5) begin
            $display(
                "  block %0d stream %0d reported failed %0b, expected %0b (write %0b, read %0b)",
                set, q, run_reported_failed[set][q], expect_failed, run_error[set][q], read_failed);
          end
          result_wrong++;
        end
        failed_runs += int'(expect_failed);
        read_runs += int'(read_failed);
      end
    end
    read_poisoned_runs += read_runs;
    $display("  %0d runs failed, %0d of them for a failed tile read", failed_runs, read_runs);
    check(count_wrong == 0, $sformatf("%0d streams not reported once per block", count_wrong));
    check(result_wrong == 0, $sformatf("%0d run results wrong", result_wrong));
    check(run_wrong_block == 0, $sformatf("%0d runs reported against another block", run_wrong_block
          ));
    check(bad_reports == 0, $sformatf(
          "%0d runs reported with another tier, slot or part", bad_reports));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_wr.req_ready  <= 1'b0;
      s1_wr.data_ready <= 1'b0;
      s1_wr.ack_valid  <= 1'b0;
      write_queue.delete();
      ack_pending.delete();
    end else begin
      s1_wr.ack_valid <= 1'b0;
      if (s1_wr.req_valid && s1_wr.req_ready) begin
        write_req_t entry;
        if (s1_wr.req.ring != RING_S1 || s1_wr.req.beats != RUN_W'(pass_series_beats) ||
            s1_wr.req.tier != TIER_W'(pass_tier) || s1_wr.req.beats == 0 ||
            s1_wr.req.beats > SERIES_BEATS)
          bad_writes++;
        entry.tier = int'(s1_wr.req.tier);
        entry.stream = s1_wr.req.stream;
        entry.offset = s1_wr.req.offset;
        entry.tag = s1_wr.req.tag;
        entry.run = run_stream.size();
        entry.beats = int'(s1_wr.req.beats);
        entry.received = 0;
        entry.acked = 0;
        entry.burst_end = split_bursts ? int'(rnd_range(1, AXI_MAX_BURST)) : AXI_MAX_BURST;
        write_queue.push_back(entry);
        stream_run[int'(s1_wr.req.stream)] = run_stream.size();
        run_stream.push_back(int'(s1_wr.req.stream));
        run_beats_acked.push_back(0);
        run_report_cycle.push_back(-1);
        runs_in_flight++;
        if (runs_in_flight > max_in_flight) max_in_flight = runs_in_flight;
      end
      if (s1_wr.data_valid && s1_wr.data_ready) begin
        longint beat;
        longint key;
        beat = longint'(write_queue[0].offset) + write_queue[0].received;
        key = s1_key(write_queue[0].tier, int'(write_queue[0].stream), beat);
        s1_mem[key] = s1_wr.data;
        s1_writes[key] = s1_writes.exists(key) ? s1_writes[key] + 1 : 1;
        write_queue[0].received++;
        if (write_queue[0].received == write_queue[0].burst_end ||
            write_queue[0].received == write_queue[0].beats) begin
          ack_t ack;
          int   burst;
          ack.due = cycle + rnd_range(ack_latency_min, ack_latency_max);
          ack.tag = write_queue[0].tag;
          ack.run = write_queue[0].run;
          ack.beats = 4'(write_queue[0].received - write_queue[0].acked);
          ack.error = rnd_range(1, 100) <= ack_error_pct;
          ack.held = 1'b0;
          // Hold a chosen burst back, and fail it when it stands for a timeout
          burst = write_queue[0].acked / AXI_MAX_BURST;
          foreach (holds[h]) begin
            if (holds[h].run == ack.run && holds[h].burst == burst) begin
              ack.due   = cycle + holds[h].cycles;
              ack.error = holds[h].error;
              ack.held  = 1'b1;
            end
          end
          if (ack.error) run_error[error_set][write_queue[0].stream] = 1'b1;
          ack_pending.push_back(ack);
          write_queue[0].acked = write_queue[0].received;
          write_queue[0].burst_end = write_queue[0].received +
              (split_bursts ? int'(rnd_range(1, AXI_MAX_BURST)) : AXI_MAX_BURST);
        end
        if (write_queue[0].received == write_queue[0].beats) void'(write_queue.pop_front());
      end
      s1_wr.req_ready  <= rnd_range(1, 100) <= 80;
      s1_wr.data_ready <= write_queue.size() > 0 && rnd_range(1, 100) <= data_ready_pct;
      if (ack_pending.size() > 0) begin
        int pick;
        pick = rnd_range(0, ack_pending.size() - 1);
        if (ack_pending[pick].due <= cycle) begin
          s1_wr.ack_valid <= 1'b1;
          s1_wr.ack_tag   <= ack_pending[pick].tag;
          s1_wr.ack_beats <= ack_pending[pick].beats;
          s1_wr.ack_error <= ack_pending[pick].error;
          if (ack_pending[pick].error) write_errors++;
          if (ack_pending[pick].held) held_acks_sent++;
          run_beats_acked[ack_pending[pick].run] += int'(ack_pending[pick].beats);
          if (run_beats_acked[ack_pending[pick].run] == pass_series_beats) runs_in_flight--;
          ack_pending.delete(pick);
        end
      end
    end
  end


  // Table generation
  typedef enum {
    TABLES_PLAIN,
    TABLES_LIMIT,
    TABLES_CLAMP,
    TABLES_SHORT
  } table_mode_e;

  // A tier pass keeps the shared K1 of a plain table set and draws only its own DMC. Short
  // tables keep every delay below 32 samples, so the sums read the last history tile only.
  function automatic bit fill_tables(bit bank, table_mode_e mode, int tier = 0);
    bit clamp;
    for (int d = 0; d < coarse_count; d++) begin
      case (mode)
        TABLES_PLAIN: dmc_table[bank][tier][d] = FACTOR_W'(rnd_range(0, 65535));
        TABLES_SHORT: dmc_table[bank][tier][d] = FACTOR_W'(rnd_range(0, 4095));
        default: dmc_table[bank][tier][d] = 16'hffff;
      endcase
    end
    if (tier == 0 || mode != TABLES_PLAIN) begin
      for (int c = 0; c < channel_count; c++) begin
        case (mode)
          TABLES_PLAIN, TABLES_SHORT: k1_table[bank][c] = FACTOR_W'(rnd_range(0, 500));
          TABLES_LIMIT: k1_table[bank][c] = FACTOR_W'(rnd_range(400, 511));
          default: k1_table[bank][c] = FACTOR_W'(rnd_range(0, 1200));
        endcase
        if (c % SUBBAND_CHANNELS == 0 && mode == TABLES_PLAIN) k1_table[bank][c] = '0;
      end
      if (mode == TABLES_LIMIT) k1_table[bank][NUM_CHANNELS-1] = 16'd511;
    end
    clamp = 1'b0;
    for (int d = 0; d < pass_coarse(tier); d++) begin
      for (int c = 0; c < channel_count; c++) begin
        if (raw_delay(k1_table[bank][c], dmc_table[bank][tier][d]) > DELAY1_MAX) clamp = 1'b1;
      end
    end
    return clamp;
  endfunction

  function automatic int raw_delay(logic [FACTOR_W-1:0] factor, logic [FACTOR_W-1:0] dm);
    longint product;
    product = longint'(factor) * longint'(dm) + 32768;
    return int'(product >> DELAY_FRAC);
  endfunction

  // Reference sample of the pass's tier, zero before the history start, from a failed tile
  // write or from a failed beat. The index counts samples of the tier.
  function automatic logic signed [7:0] tm_sample(blk_desc_t desc, int set, int channel,
                                                  longint index);
    longint rel;
    int tier;
    int tile;
    int pos;
    int address;
    if (index < longint'(desc.history_start)) return 8'sd0;
    tier = int'(desc.tier);
    rel  = index - ((longint'(desc.index) >> tier) - 512);
    tile = int'(rel / TILE_SPECTRA);
    pos  = (int'(desc.tm_tile) - 16 + tile + 2 * ring_tiles(tier)) % ring_tiles(tier);
    if (failed_tile[tier][pos]) return 8'sd0;
    address = pos * NUM_CHANNELS + channel;
    if (read_error_beat[set][tier][address]) return 8'sd0;
    return tm_mem[tier][address][8*(rel%TILE_SPECTRA)+:8];
  endfunction

  // Compare every stage-1 sum of the pass with the reference, at position P + t of its stream
  task automatic check_block(blk_desc_t desc, int set, bit expect_clamp, logic [FAULT_W-1:0] fault);
    int mismatches = 0;
    int missing = 0;
    int rewrites = 0;
    int tier;
    int outputs;
    longint first;
    longint position;
    tier = int'(desc.tier);
    outputs = pass_outputs(tier);
    first = longint'(desc.index) >> tier;
    position = longint'(desc.s1_block) * BLOCK_SPECTRA + (tier == 0 ? 0 : desc.s1_part * outputs);
    for (int d = 0; d < pass_coarse(tier); d++) begin
      for (int s = 0; s < subband_count; s++) begin
        logic signed [15:0] sums[BLOCK_SPECTRA];
        for (int t = 0; t < outputs; t++) sums[t] = '0;
        for (int k = 0; k < SUBBAND_CHANNELS; k++) begin
          int c;
          int delta;
          c = s * SUBBAND_CHANNELS + k;
          delta = raw_delay(k1_table[desc.bank][c], dmc_table[desc.bank][tier][d]);
          if (delta > DELAY1_MAX) delta = DELAY1_MAX;
          for (int t = 0; t < outputs; t++) begin
            sums[t] += 16'(tm_sample(desc, set, c, first + t - delta));
          end
        end
        for (int b = 0; b < outputs / beat_count; b++) begin
          longint key;
          key = s1_key(tier, d * NUM_SUBBANDS + s, position / beat_count + b);
          if (!s1_mem.exists(key)) begin
            missing++;
          end else begin
            if (s1_writes[key] != 1) rewrites++;
            for (int j = 0; j < beat_count; j++) begin
              if (s1_mem[key][16*j+:16] !== sums[16*b+j]) begin
                if (mismatches < 5) begin
                  $display("  d=%0d s=%0d t=%0d got %0d expected %0d", d, s, 16 * b + j,
                           $signed(s1_mem[key][16*j+:16]), sums[16*b+j]);
                end
                mismatches++;
              end
            end
          end
        end
      end
    end
    check(missing == 0, $sformatf("%0d stage-1 beats never written", missing));
    check(rewrites == 0, $sformatf("%0d stage-1 beats written more than once", rewrites));
    check(mismatches == 0, $sformatf("%0d stage-1 sums differ", mismatches));
    check(fault[FAULT_TABLE] == expect_clamp, $sformatf(
          "table fault %0b, expected %0b", fault[FAULT_TABLE], expect_clamp));
  endtask

  // Run one base block through the stage
  task automatic run_block(string name, longint index, longint history, bit bank, int tm_tile,
                           int s1_block, table_mode_e mode,
                           logic [TILES_PER_BLOCK-1:0] tile_fault = '0);
    run_pass(name, 0, index, history, bank, tm_tile, s1_block, 0, mode, tile_fault);
  endtask

  // Run one pass of a block through the stage. For a tier pass the history start and the
  // tile slot count tier samples and tier tiles, and tile_fault holds the block's tier tiles.
  task automatic run_pass(string name, int tier, longint index, longint history, bit bank,
                          int tm_tile, int s1_block, int s1_part, table_mode_e mode,
                          logic [TILES_PER_BLOCK-1:0] tile_fault = '0);
    blk_desc_t desc;
    bit expect_clamp;
    int zero_tiles;
    int window_tiles;
    int expected_requests;
    int clamp_before;
    int tier_clamp_before[NUM_TIERS];
    int faults_before;
    int errors_before;
    int tier_clamps;
    longint start_cycle;
    longint issue_before;
    longint first;
    logic [FAULT_W-1:0] fault;
    int error_beats;

    expect_clamp = fill_tables(bank, mode, tier);
    foreach (read_error_beat[set, ring, i]) read_error_beat[set][ring][i] = 1'b0;
    error_set = 0;
    s1_mem.delete();
    s1_writes.delete();
    desc = '0;
    desc.tier = TIER_W'(tier);
    desc.s1_part = TIER_PART_W'(s1_part);
    desc.index = INDEX_W'(index);
    desc.history_start = INDEX_W'(history);
    desc.bank = bank;
    desc.tm_tile = RING_POS_W'(tm_tile);
    desc.s1_block = RING_POS_W'(s1_block);
    desc.tile_fault = tile_fault;
    window_tiles = 16 + (TILES_PER_BLOCK >> tier);
    for (int k = 0; k < TILES_PER_BLOCK >> tier; k++) begin
      if (tile_fault[k]) failed_tile[tier][(tm_tile+k)%ring_tiles(tier)] = 1'b1;
    end
    first = index >> tier;
    zero_tiles = 0;
    for (int t = 0; t < window_tiles; t++) begin
      int pos;
      pos = (tm_tile + 2 * ring_tiles(tier) - 16 + t) % ring_tiles(tier);
      if (first - 512 + 32 * t < history || failed_tile[tier][pos]) zero_tiles++;
    end
    expected_requests = NUM_SUBBANDS * (window_tiles - zero_tiles);
    $display("pass %s: tier %0d, index %0d, history %0d, bank %0d, tile %0d, slot %0d part %0d",
             name, tier, index, history, bank, tm_tile, s1_block, s1_part);

    read_requests = 0;
    bad_requests = 0;
    bad_writes = 0;
    bad_table_reads = 0;
    clear_runs();
    clamp_before = clamp_events;
    tier_clamp_before = tier_clamp_events;
    faults_before = table_faults;
    errors_before = write_errors;
    issue_before = issue_cycles;

    @(posedge clk);
    pass_tier = tier;
    pass_slot[0] = s1_block;
    pass_part[0] = tier == 0 ? 0 : s1_part;
    pass_series_beats = SERIES_BEATS >> tier;
    stage.desc  <= desc;
    stage.avail <= 1'b1;
    @(posedge clk iff stage.start);
    stage.avail <= 1'b0;
    start_cycle = cycle;
    @(posedge clk iff stage.done);
    fault = stage.fault;
    $display("  tier %0d pass done after %0d cycles, %0d compute cycles (%0d nominal)", tier,
             cycle - start_cycle, issue_cycles - issue_before, pass_cycles(tier));
    $display("  closest load write after a compute read of the same RAM: %0d cycles",
             closest_write);
    closest_write = -1;
    repeat (2) @(posedge clk);
    error_beats = 0;
    foreach (read_error_beat[set, ring, i]) error_beats += int'(read_error_beat[set][ring][i]);
    if (error_beats > 0) $display("  %0d tile beats returned with errors", error_beats);

    check(read_requests == expected_requests, $sformatf(
          "%0d tile requests, expected %0d", read_requests, expected_requests));
    check(bad_requests == 0, "tile request fields");
    check(bad_writes == 0, "write request fields");
    check(bad_table_reads == 0, "DMC reads of the pass's tier and coarse DMs");
    check(issue_cycles - issue_before == pass_cycles(tier), "compute cycle count");
    check(fault[FAULT_BRESP] == (write_errors != errors_before), "write error fault");
    check(fault[FAULT_RRESP] == (error_beats > 0), "read error fault");
    check(clamp_events - clamp_before == int'(expect_clamp && tier == 0), "clamp event count");
    tier_clamps = 0;
    for (int k = 0; k < NUM_TIERS; k++) begin
      tier_clamps += tier_clamp_events[k] - tier_clamp_before[k];
      if (k + 1 != tier) check(tier_clamp_events[k] == tier_clamp_before[k], "other tier clamps");
    end
    check(tier_clamps == int'(expect_clamp && tier != 0), "tier clamp event count");
    check(table_faults - faults_before == int'(expect_clamp), "table fault pulse count");
    check_runs(1, pass_coarse(tier) * NUM_SUBBANDS);
    if (!FULL_RUN || $test$plusargs("check")) begin
      check_block(desc, 0, expect_clamp, fault);
      check(s1_mem.size() == pass_coarse(tier) * NUM_SUBBANDS * pass_outputs(tier) / beat_count,
            $sformatf("%0d stage-1 beats written", s1_mem.size()));
    end
    $display("  %0d passed, %0d failed so far", passed, failed);
  endtask

  // Offer the next block while one runs, so that it starts as soon as the first is done
  task automatic run_back_to_back(string name, longint index, int tm_tile, int s1_block,
                                  bit restart = 1'b0);
    blk_desc_t desc[2];
    bit expect_clamp[2];
    logic [FAULT_W-1:0] fault[2];
    longint done_cycle;
    longint issue_before;
    int timeouts_before;
    int error_beats;
    int expected_requests;

    foreach (read_error_beat[set, ring, i]) read_error_beat[set][ring][i] = 1'b0;
    error_set = 0;
    s1_mem.delete();
    s1_writes.delete();
    pass_tier = 0;
    pass_series_beats = SERIES_BEATS;
    for (int b = 0; b < 2; b++) begin
      pass_slot[b] = (s1_block + b) % S1_BLOCKS;
      pass_part[b] = 0;
      expect_clamp[b] = fill_tables(1'(b), TABLES_PLAIN);
      desc[b] = '0;
      desc[b].index = INDEX_W'(index + BLOCK_SPECTRA * b);
      desc[b].bank = 1'(b);
      desc[b].tm_tile = RING_POS_W'((tm_tile + TILES_PER_BLOCK * b) % TM_TILES);
      desc[b].s1_block = RING_POS_W'((s1_block + b) % S1_BLOCKS);
    end
    // A restart at the second block sets its history start, so its first 16 tiles read as zero
    if (restart) desc[1].history_start = desc[1].index;
    expected_requests = NUM_SUBBANDS * (restart ? 24 + 8 : 2 * 24);
    $display("blocks %s: index %0d and %0d, tile %0d, slot %0d, restart %0b", name, index,
             index + BLOCK_SPECTRA, tm_tile, s1_block, restart);

    read_requests = 0;
    bad_requests = 0;
    bad_writes = 0;
    bad_table_reads = 0;
    issue_before = issue_cycles;
    timeouts_before = timeouts;
    clear_runs();

    @(posedge clk);
    stage.desc  <= desc[0];
    stage.avail <= 1'b1;
    @(posedge clk iff stage.start);
    stage.desc <= desc[1];
    @(posedge clk iff stage.done);
    fault[0]   = stage.fault;
    done_cycle = cycle;
    @(posedge clk iff stage.start);
    stage.avail <= 1'b0;
    error_set = 1;
    $display("  second block started %0d cycles after the first was done", cycle - done_cycle);
    check(cycle - done_cycle == 1, "second block starts in the cycle after done");
    @(posedge clk iff stage.done);
    fault[1] = stage.fault;
    $display("  done, %0d compute cycles (%0d nominal), %0d runs timed out",
             issue_cycles - issue_before, 2 * COMPUTE_CYCLES, timeouts - timeouts_before);
    $display("  closest load write after a compute read of the same RAM: %0d cycles",
             closest_write);
    closest_write = -1;
    repeat (2) @(posedge clk);
    error_beats = 0;
    foreach (read_error_beat[set, ring, i]) error_beats += int'(read_error_beat[set][ring][i]);

    check(read_requests == expected_requests, $sformatf(
          "%0d tile requests, expected %0d", read_requests, expected_requests));
    check(bad_requests == 0, "tile request fields");
    check(bad_writes == 0, "write request fields");
    check(bad_table_reads == 0, "DMC reads of the base coarse DMs");
    check(issue_cycles - issue_before == 2 * COMPUTE_CYCLES, "compute cycle count");
    check((fault[0][FAULT_RRESP] || fault[1][FAULT_RRESP]) == (error_beats > 0),
          "read error fault");
    check_runs(2);
    for (int b = 0; b < 2; b++) check_block(desc[b], b, expect_clamp[b], fault[b]);
    $display("  %0d passed, %0d failed so far", passed, failed);
  endtask

  // Hold write acknowledgements back while the later runs are acknowledged after two cycles,
  // then acknowledge every run late so that the run table fills. Each held run is reported once
  // with its own result, after at least RUN_SLOTS later runs, and the table fills again.
  task automatic held_acks(string name, longint index, int tm_tile, int s1_block, bit bank);
    int in_flight_after;
    ack_latency_min = 2;
    ack_latency_max = 2;
    held_acks_sent  = 0;
    $display("held write acknowledgements: %0d bursts", holds.size());
    foreach (holds[h]) begin
      $display("  run %0d burst %0d held %0d cycles, failed %0b", holds[h].run, holds[h].burst,
               holds[h].cycles, holds[h].error);
    end
    fork
      run_block(name, index, 0, bank, tm_tile, s1_block, TABLES_PLAIN);
      begin
        wait (held_acks_sent == holds.size());
        $display("  held acknowledgements sent at cycle %0d, %0d runs requested, %0d in flight",
                 cycle, run_stream.size(), runs_in_flight);
        max_in_flight   = runs_in_flight;
        ack_latency_min = 2600;
        ack_latency_max = 2600;
      end
    join
    in_flight_after = max_in_flight;
    ack_latency_min = 2;
    ack_latency_max = 80;

    foreach (holds[h]) begin
      int stream;
      int passed_by;
      stream = run_stream[holds[h].run];
      passed_by = 0;
      for (int run = holds[h].run + 1; run < run_stream.size(); run++) begin
        if (run_report_cycle[run] >= 0 && run_report_cycle[run] < run_report_cycle[holds[h].run])
          passed_by++;
      end
      $display("  run %0d (stream %0d) reported at cycle %0d, %0d later runs reported before it",
               holds[h].run, stream, run_report_cycle[holds[h].run], passed_by);
      check(run_reports[0][stream] == 1, $sformatf(
            "held run reported %0d times", run_reports[0][stream]));
      check(
          run_reported_failed[0][stream] == (run_error[0][stream] ||
                                               read_error_subband[0][stream%NUM_SUBBANDS]),
          "held run reported with its own result");
      check(passed_by >= RUN_SLOTS, $sformatf("%0d later runs passed the held run", passed_by));
    end
    $display("  at most %0d runs in flight after the held acknowledgements", in_flight_after);
    check(in_flight_after == RUN_SLOTS, $sformatf(
          "%0d runs in flight after the held ones", in_flight_after));
    holds.delete();
  endtask

  // Fail one beat of a tile of the first block, which the second block reads again cleanly
  task automatic failed_read_twice(longint index, int tm_tile, int s1_block);
    int channel;
    int subbands_failed[2];
    channel = int'(rnd_range(0, NUM_CHANNELS - 1));
    forced_error_address = ((tm_tile + 2) % TM_TILES) * NUM_CHANNELS + channel;
    $display("tile slot %0d channel %0d fails for the first block only", (tm_tile + 2) % TM_TILES,
             channel);
    run_back_to_back("back to back, one failed tile read", index, tm_tile, s1_block);
    forced_error_address = -1;
    foreach (subbands_failed[set]) begin
      subbands_failed[set] = 0;
      for (int s = 0; s < NUM_SUBBANDS; s++) subbands_failed[set] += read_error_subband[set][s];
    end
    check(subbands_failed[0] == 1 && read_error_subband[0][channel/SUBBAND_CHANNELS],
          "the first block read the failed beat in its subband");
    check(subbands_failed[1] == 0, "the second block read the tile without error");
  endtask

  // Reset in the middle of a pass, then check that every port is quiet
  task automatic reset_mid_block(int delay, int tier = 0);
    blk_desc_t desc;
    int busy_ports;
    void'(fill_tables(1'b0, TABLES_PLAIN, tier));
    desc = '0;
    desc.tier = TIER_W'(tier);
    desc.index = INDEX_W'(256 * 50);
    desc.tm_tile = RING_POS_W'(5);
    $display("reset %0d cycles into a tier %0d pass", delay, tier);
    @(posedge clk);
    pass_tier = tier;
    stage.desc  <= desc;
    stage.avail <= 1'b1;
    @(posedge clk iff stage.start);
    stage.avail <= 1'b0;
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    busy_ports = 0;
    repeat (4) begin
      @(posedge clk);
      busy_ports += int'(tm_rd.req_valid) + int'(s1_wr.req_valid) + int'(s1_wr.data_valid) +
          int'(stage.start) + int'(stage.done) + int'(events != '0) + int'(faults != '0) +
          int'(tier_clamp != '0);
    end
    check(busy_ports == 0, $sformatf("%0d port cycles active in reset", busy_ports));
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Ring positions of a run of consecutive blocks: the tile slot of each pass's first tile and
  // the stage-1 position in sums, which a pass advances only when its tier is enabled
  int seq_tile[NUM_PASSES];
  longint seq_position[NUM_PASSES];
  longint seq_history[NUM_PASSES];

  // Run the base pass of a block and the passes of its enabled tiers, one after the other
  task automatic run_tier_block(string name, longint index, bit bank, logic [NUM_TIERS-1:0] tiers,
                                logic [NUM_PASSES-1:0][TILES_PER_BLOCK-1:0] tile_fault = '0,
                                int clamp_pass = -1);
    for (int tier = 0; tier < NUM_PASSES; tier++) begin
      if (tier == 0 || tiers[tier-1]) begin
        int slots;
        int outputs;
        slots   = stream_beats(tier) / SERIES_BEATS;
        outputs = pass_outputs(tier);
        run_pass(name, tier, index, seq_history[tier], bank, seq_tile[tier] % ring_tiles(tier),
                 int'((seq_position[tier] / BLOCK_SPECTRA) % slots),
                 int'((seq_position[tier] % BLOCK_SPECTRA) / outputs),
                 clamp_pass == tier ? TABLES_CLAMP : TABLES_PLAIN, tile_fault[tier]);
        seq_tile[tier] += TILES_PER_BLOCK >> tier;
        seq_position[tier] += outputs;
      end
    end
  endtask

  // Tier passes between base passes, over ring wraps, history starts, faults and errors
  task automatic tier_passes();
    logic [NUM_PASSES-1:0][TILES_PER_BLOCK-1:0] tile_fault;
    longint index;
    $display("tier passes of consecutive blocks");
    // A reset clears the tile faults that the stage keeps
    reset_mid_block(int'(rnd_range(200, 2000)), 1);
    foreach (failed_tile[ring, p]) failed_tile[ring][p] = 1'b0;
    seq_tile = '{30, 3, 19, 5};
    seq_position = '{34 * 256, 35 * 256, 37 * 256 + 128, 36 * 256 + 160};
    seq_history = '{0, 0, 0, 0};
    index = 256 * 200;

    tile_fault = '0;
    tile_fault[1] = 8'b0000_0010;
    tile_fault[3] = 8'b0000_0001;
    run_tier_block("tier block A, failed tier tiles", index, 1'b0, 3'b111, tile_fault);

    read_ready_pct = 30;
    data_ready_pct = 20;
    split_bursts = 1'b1;
    tile_fault = '0;
    tile_fault[2] = 8'b0000_0010;
    run_tier_block("tier block B, back-pressure, tier-2 clamp", index + 256, 1'b1, 3'b111,
                   tile_fault, 2);

    read_ready_pct = 80;
    data_ready_pct = 70;
    read_error_pct = 2;
    ack_error_pct = 5;
    seq_history = '{index + 256, (index + 256) >> 1, (index + 256) >> 2, (index - 256) >> 3};
    run_tier_block("tier block C, history in the window, errors", index + 512, 1'b0, 3'b111);

    read_error_pct = 0;
    ack_error_pct = 0;
    split_bursts = 1'b0;
    seq_history[1] = (index + 768) >> 1;
    tile_fault = '0;
    tile_fault[3] = 8'b0000_0001;
    run_tier_block("tier block D, tier-1 stream start, tier 2 off", index + 768, 1'b1, 3'b101,
                   tile_fault, 1);

    read_latency_max = 128;
    read_timeout_pct = 10;
    run_tier_block("tier block E, slow memory, timeouts", index + 1024, 1'b0, 3'b111);
    read_latency_max = 60;
    read_timeout_pct = 0;

    reset_mid_block(int'(rnd_range(100, 3000)), 3);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ seed;
    void'(rnd());
    $display("tb_chl_sb1: %0d channels, %0d coarse DMs, seed %0d", NUM_CHANNELS, NUM_COARSE, seed);

    cfg = '0;
    cfg.tm_tiles = RING_POS_W'(TM_TILES);
    cfg.s1_blocks = RING_POS_W'(S1_BLOCKS);
    stage.avail = 1'b0;
    stage.desc = '0;
    k1_rd.data = '0;
    dmc_rd.data = '0;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      cfg.tier_tm_tiles[tier-1]  = RING_POS_W'(TIER_TM_TILES[tier-1]);
      cfg.tier_s1_blocks[tier-1] = RING_POS_W'(TIER_S1_BLOCKS[tier-1]);
    end
    foreach (tm_mem[ring, i]) tm_mem[ring][i] = rnd_beat();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (FULL_RUN) begin
      run_block("full size", 256 * 1000, 0, 1'b1, 9, 3, TABLES_PLAIN);
      for (int tier = 1; tier <= NUM_TIERS; tier++) begin
        run_pass("full size", tier, 256 * 1000, 0, 1'b1, 7 * tier, 3, 1, TABLES_PLAIN);
      end
    end else begin
      run_block("plain", 256 * 40, 0, 1'b0, int'(rnd_range(0, TM_TILES - 1)), int'(rnd_range(
                0, S1_BLOCKS - 1)), TABLES_PLAIN);

      read_error_pct = 2;
      ack_error_pct  = 5;
      run_block("history at block, errors", 256 * 41, 256 * 41, 1'b1, 3, 35, TABLES_LIMIT);

      read_error_pct = 0;
      ack_error_pct  = 0;
      data_ready_pct = 5;
      read_ready_pct = 30;
      run_block("stalled writes, clamps", 256 * 42, 256 * 41, 1'b0, 30, 17, TABLES_CLAMP);

      data_ready_pct = 90;
      read_ready_pct = 100;
      reset_mid_block(int'(rnd_range(100, 700)));
      reset_mid_block(int'(rnd_range(1500, 7000)));
      run_block("stream start", 0, 0, 1'b1, 16, 1, TABLES_PLAIN);

      // Responses as early as the responder allows, for the closest load after a release
      read_latency_min = 0;
      read_latency_max = 2;
      run_block("fast memory", 256 * 60, 0, 1'b1, 7, 20, TABLES_PLAIN);

      // Latency up to 2 us at 64 MHz, and runs that time out
      read_latency_min = 3;
      read_latency_max = 128;
      read_timeout_pct = 10;
      run_block("slow memory, timeouts", 256 * 61, 0, 1'b0, 15, 21, TABLES_PLAIN);
      run_back_to_back("back to back, slow memory", 256 * 62, 23, 22);
      check(timeouts > 0, "some tile runs timed out");

      read_latency_max = 60;
      read_timeout_pct = 0;
      run_back_to_back("back to back, restart", 256 * 64, 7, 24, 1'b1);

      // A tile read by both blocks fails only for the first
      failed_read_twice(256 * 66, 7, 26);
      check(read_poisoned_runs > 0, "some runs poisoned by failed tile reads");

      // Failed tile writes read as zero in this and the next two blocks
      foreach (failed_tile[ring, p]) failed_tile[ring][p] = 1'b0;
      ack_error_pct = 10;
      run_block("failed last tile", 256 * 70, 0, 1'b0, 28, 30, TABLES_PLAIN, 8'b1000_0000);
      run_block("failed tiles 0 and 2", 256 * 71, 0, 1'b1, 4, 31, TABLES_PLAIN, 8'b0000_0101);
      run_block("two blocks after", 256 * 72, 0, 1'b0, 12, 32, TABLES_PLAIN);
      ack_error_pct = 0;

      tier_passes();
      check(tier_reports > 0, "tier runs reported against their slot uses");
      run_block("base after tier passes", 256 * 300, 0, 1'b1, 11, 5, TABLES_PLAIN);

      // Start the history one sample into tile 0, then into tile 7. Each such tile is not read,
      // and the short delays keep every sum clear of it.
      run_block("history one sample into tile 0", 256 * 310, 256 * 310 - 511, 1'b0, 19, 8,
                TABLES_SHORT);
      run_block("history one sample into tile 7", 256 * 311, 256 * 311 - 511 + 32 * 7, 1'b1, 27, 9,
                TABLES_SHORT);

      // A write acknowledged after 3,000 cycles, once in time and once as a timeout, and three
      // held runs in one pass
      holds.push_back('{run: 2, burst: 0, cycles: 3000, error: 1'b0});
      held_acks("held acknowledgement", 256 * 320, 5, 10, 1'b0);
      holds.push_back('{run: 3, burst: 1, cycles: 3000, error: 1'b1});
      held_acks("timed-out write", 256 * 321, 13, 11, 1'b1);
      holds.push_back('{run: 1, burst: 1, cycles: 3600, error: 1'b0});
      holds.push_back('{run: 2, burst: 0, cycles: 3000, error: 1'b1});
      holds.push_back('{run: 4, burst: 0, cycles: 4200, error: 1'b0});
      held_acks("three held runs", 256 * 322, 21, 12, 1'b0);
    end

    finish_test("tb_chl_sb1");
  end

endmodule

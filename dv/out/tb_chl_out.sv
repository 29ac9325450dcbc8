// Candidate output testbench

module tb_chl_out;
  import chl_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int TRIG_DEPTH = 16;
  localparam int NUM_COARSE = 64;
  localparam int NUM_DMS = 16 * NUM_COARSE;
  localparam int NUM_TIER_DMS = 8 * NUM_COARSE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;

  chl_cand_if cand ();
  chl_mem_wr_if wr ();

  logic trig_valid;
  logic trig_ready;
  logic [AXIS_W-1:0] trig_data;
  logic trig_last;
  logic [RING_POS_W-1:0] write_index;
  logic [31:0] sequence_number;
  logic cand_irq;
  logic [NUM_EVENTS-1:0] events;

  chl_out #(
      .NUM_COARSE(NUM_COARSE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .cand_in(cand),
      .cand_wr(wr),
      .m_axis_trig_tvalid(trig_valid),
      .m_axis_trig_tready(trig_ready),
      .m_axis_trig_tdata(trig_data),
      .m_axis_trig_tlast(trig_last),
      .write_index(write_index),
      .sequence_number(sequence_number),
      .cand_irq(cand_irq),
      .events(events)
  );

  always #8 clk = !clk;

  // Results
  longint unsigned cycle = 0;
  `include "chl_tb_results.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      stop_at_watchdog();
    end
  end

  // Phase settings
  int source_gap_max;
  int req_ready_pct;
  int data_ready_pct;
  int ack_delay_max;
  int ack_error_pct;
  int trig_ready_pct;
  int host_read_gap;
  bit engine_on;

  // Tier of a candidate, from bits 6:5 of its flags
  function automatic int cand_tier(input cand_t c);
    return int'(c.flags[6:5]);
  endfunction

  // Global trial number of a trial within the pass
  function automatic int global_trial(input int tier, input int trial);
    if (tier == 0) return trial;
    return NUM_DMS + NUM_TIER_DMS * (tier - 1) + trial;
  endfunction

  // Hit time in base spectra: D times the offset in tier samples, limited to 16 bits
  function automatic logic [15:0] record_time(input int tier, input logic signed [15:0] offset);
    int scaled;
    scaled = int'(offset) * (1 << tier);
    if (scaled > 32767) scaled = 32767;
    if (scaled < -32768) scaled = -32768;
    return 16'(scaled);
  endfunction

  // Build the expected record
  function automatic logic [AXI_DATA_W-1:0] expected_record(input cand_t c, input logic [31:0] seq);
    logic [AXI_DATA_W-1:0] r;
    bit veto;
    int tier;
    longint unsigned factor;
    veto = c.flags[CAND_FLAG_VETO];
    tier = cand_tier(c);
    factor = longint'(1) << tier;
    r = '0;
    r[63:0] = c.peak_index;
    r[95:88] = c.flags;
    r[127:112] = c.hits;
    r[223:192] = seq;
    if (!veto) begin
      r[63:0]    = factor * c.peak_index + factor - 1;
      r[79:64]   = 16'(global_trial(tier, int'(c.dm)));
      r[87:80]   = 8'(1 << c.width_code);
      r[111:96]  = c.snr;
      r[143:128] = 16'(global_trial(tier, int'(c.dm_low)));
      r[159:144] = 16'(global_trial(tier, int'(c.dm_high)));
      r[175:160] = record_time(tier, c.time_low);
      r[191:176] = record_time(tier, c.time_high);
    end
    return r;
  endfunction

  // Reference model state
  logic [RING_POS_W-1:0] model_slot;
  logic [RING_POS_W-1:0] model_index;
  logic [31:0] model_seq;
  int model_trig_count;
  logic [AXI_DATA_W-1:0] ring_expect[$];
  logic [RING_POS_W-1:0] slot_expect[$];
  logic [AXIS_W-1:0] trig_expect[$];
  int issued;
  int committed;
  bit record_acked[int];
  int tag_owner[int];
  int count_candidates;
  int tier_records[4];
  int tier_vetoes[4];
  int saturated_times;
  int trigger_tiers_seen;
  int count_ring_full;
  int count_trig_drop;
  int seen_candidates;
  int seen_ring_full;
  int seen_trig_drop;
  int irq_pending;
  longint unsigned irq_oldest;
  int irq_seen;
  logic [RING_POS_W-1:0] last_write_index;

  function automatic logic [RING_POS_W-1:0] ring_step(input logic [RING_POS_W-1:0] position);
    return (position + 1 >= cfg.cand_records) ? '0 : position + 1'b1;
  endfunction

  task automatic model_reset();
    model_slot = '0;
    model_index = '0;
    model_seq = '0;
    model_trig_count = 0;
    ring_expect.delete();
    slot_expect.delete();
    trig_expect.delete();
    issued = 0;
    committed = 0;
    record_acked.delete();
    tag_owner.delete();
    count_candidates = 0;
    count_ring_full = 0;
    count_trig_drop = 0;
    seen_candidates = 0;
    seen_ring_full = 0;
    seen_trig_drop = 0;
    irq_pending = 0;
    irq_oldest = 0;
    last_write_index = '0;
  endtask

  // Model acceptance, trigger occupancy and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (cand.valid && cand.ready) begin
        logic [AXI_DATA_W-1:0] r;
        logic [RING_POS_W-1:0] next_slot;
        r = expected_record(cand.cand, model_seq);
        if (cand_tier(cand.cand) == 0) count_candidates++;
        if (cand.cand.flags[CAND_FLAG_VETO]) tier_vetoes[cand_tier(cand.cand)]++;
        else tier_records[cand_tier(cand.cand)]++;
        if (!cand.cand.flags[CAND_FLAG_VETO] &&
            (r[175:160] == 16'h7fff || r[175:160] == 16'h8000 ||
             r[191:176] == 16'h7fff || r[191:176] == 16'h8000) && cand_tier(
                cand.cand
            ) != 0) begin
          saturated_times++;
        end
        next_slot = ring_step(model_slot);
        if (next_slot == cfg.cand_read_index) begin
          count_ring_full++;
        end else begin
          ring_expect.push_back(r);
          slot_expect.push_back(model_slot);
          model_slot = next_slot;
        end
        if (model_trig_count == TRIG_DEPTH) begin
          count_trig_drop++;
        end else begin
          trig_expect.push_back(r[63:0]);
          trig_expect.push_back({model_seq[15:0], r[111:96], r[95:88], r[87:80], r[79:64]});
          model_trig_count++;
        end
        model_seq++;
      end
      if (trig_valid && trig_ready && trig_last) model_trig_count--;
      seen_candidates += int'(events[int'(EV_CANDIDATES)]);
      seen_ring_full += int'(events[int'(EV_RING_FULL)]);
      seen_trig_drop += int'(events[int'(EV_TRIGGER_DROP)]);
    end
  end

  // Check trigger beats
  always @(posedge clk) begin
    if (rst_n && trig_valid && trig_ready) begin
      if (trig_expect.size() == 0) begin
        check(1'b0, "trigger beat with no record expected");
      end else begin
        logic [AXIS_W-1:0] beat;
        beat = trig_expect.pop_front();
        check(trig_data == beat, $sformatf("trigger beat %h, expected %h", trig_data, beat));
        if (trig_last) begin
          check(trig_data[30:29] == beat[30:29], "trigger tier in bits 30:29 of beat 1");
          if (trig_data[30:29] != 2'd0) trigger_tiers_seen++;
        end
        check(trig_last == (trig_expect.size() % 2 == 0), "trigger tlast position");
      end
    end
  end

  // Model the memory engine
  int req_tags[$];
  int data_count;
  int ack_tag_queue[$];
  longint unsigned ack_due_queue[$];

  always @(posedge clk) begin
    if (rst_n && wr.req_valid && wr.req_ready) begin
      check(wr.req.ring == RING_CAND && wr.req.stream == '0 && wr.req.beats == 1,
            "request ring, stream and beats");
      if (slot_expect.size() == 0) begin
        check(1'b0, "ring request with no record expected");
      end else begin
        logic [RING_POS_W-1:0] slot;
        slot = slot_expect.pop_front();
        check(wr.req.offset == OFFSET_W'(slot), $sformatf(
              "record offset %0d, expected %0d", wr.req.offset, slot));
      end
      check(!tag_owner.exists(int'(wr.req.tag)), "tag reused while in flight");
      tag_owner[int'(wr.req.tag)] = issued;
      record_acked[issued] = 1'b0;
      req_tags.push_back(int'(wr.req.tag));
      issued++;
    end
    if (rst_n && wr.data_valid && wr.data_ready) begin
      if (ring_expect.size() == 0) begin
        check(1'b0, "record data with no record expected");
      end else begin
        logic [AXI_DATA_W-1:0] r;
        r = ring_expect.pop_front();
        check(wr.data == r, $sformatf("record data %h, expected %h", wr.data, r));
      end
      data_count++;
    end
  end

  // Schedule an acknowledgement once both request and data have been taken
  always @(posedge clk) begin
    if (rst_n) begin
      while (req_tags.size() > 0 && data_count > 0) begin
        ack_tag_queue.push_back(req_tags.pop_front());
        ack_due_queue.push_back(cycle + 1 + longint'($urandom_range(ack_delay_max)));
        data_count--;
      end
    end
  end

  always @(posedge clk) begin
    int due[$];
    due.delete();
    wr.ack_valid <= 1'b0;
    if (rst_n) begin
      for (int i = 0; i < ack_tag_queue.size(); i++)
      if (ack_due_queue[i] <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        int pick;
        int tag;
        pick = due[$urandom_range(due.size()-1)];
        tag  = ack_tag_queue[pick];
        ack_tag_queue.delete(pick);
        ack_due_queue.delete(pick);
        wr.ack_valid <= 1'b1;
        wr.ack_tag   <= TAG_W'(tag);
        wr.ack_beats <= 4'd1;
        wr.ack_error <= $urandom_range(99) < ack_error_pct;
        record_acked[tag_owner[tag]] = 1'b1;
        tag_owner.delete(tag);
      end
    end
  end

  always @(posedge clk) begin
    wr.req_ready <= engine_on && $urandom_range(99) < req_ready_pct;
    wr.data_ready <= engine_on && $urandom_range(99) < data_ready_pct;
    trig_ready <= $urandom_range(99) < trig_ready_pct;
  end

  // Check commits and the coalescing rule
  always @(posedge clk) begin
    if (rst_n) begin
      bit commit_seen;
      bit fire_expected;
      int total;
      commit_seen = write_index != last_write_index;
      if (commit_seen) begin
        check(write_index == ring_step(model_index), $sformatf(
              "write index %0d, expected %0d", write_index, ring_step(model_index)));
        check(record_acked.exists(committed) && record_acked[committed],
              "write index advanced before the record's acknowledgement");
        model_index = ring_step(model_index);
        committed++;
      end
      last_write_index = write_index;

      total = irq_pending + int'(commit_seen);
      fire_expected = total >= ((cfg.irq_count == 0) ? 1 : int'(cfg.irq_count)) ||
          (cfg.irq_time != 0 && irq_pending != 0 && (cycle - 1 - irq_oldest) >= longint'(cfg.irq_time));
      check(cand_irq == fire_expected, $sformatf(
            "cand_irq %0b, expected %0b (pending %0d)", cand_irq, fire_expected, irq_pending));
      if (cand_irq) irq_seen++;
      if (fire_expected) begin
        irq_pending = 0;
      end else begin
        if (irq_pending == 0 && commit_seen) irq_oldest = cycle - 1;
        irq_pending = total;
      end
    end
  end

  // Host reads records and advances the read index
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg.cand_read_index <= '0;
    end else if (host_read_gap == 0) begin
      cfg.cand_read_index <= write_index;
    end else if ($urandom_range(host_read_gap - 1) == 0 && cfg.cand_read_index != write_index) begin
      cfg.cand_read_index <= ring_step(cfg.cand_read_index);
    end
  end

  // Candidate source
  bit source_on;
  int source_target;
  int source_sent;

  // Candidates of every pass when tiers are on. A tier trial is below NUM_TIER_DMS, and tier
  // times are mostly small with some at the ends of the range to reach the saturation.
  bit tiers_on;

  function automatic logic signed [15:0] random_time(input int tier);
    if (tier == 0 || $urandom_range(3) == 0) return 16'($urandom);
    return 16'($signed($urandom_range(1200)) - 600);
  endfunction

  function automatic cand_t random_cand();
    cand_t c;
    int tier;
    tier = tiers_on ? $urandom_range(3) : 0;
    c.peak_index = {$urandom, $urandom};
    if (tier != 0 && $urandom_range(1) == 0) c.peak_index = c.peak_index >> (tier + 2);
    c.dm = DM_W'(tier == 0 ? $urandom : $urandom_range(NUM_TIER_DMS - 1));
    c.width_code = WIDTH_CODE_W'($urandom_range(6));
    c.snr = SNR_W'($urandom);
    c.flags = CAND_FLAG_W'($urandom_range(31));
    c.flags[6:5] = 2'(tier);
    c.flags[CAND_FLAG_VETO] = $urandom_range(9) == 0;
    c.hits = 16'($urandom);
    c.dm_low = DM_W'(tier == 0 ? $urandom : $urandom_range(NUM_TIER_DMS - 1));
    c.dm_high = DM_W'(tier == 0 ? $urandom : $urandom_range(NUM_TIER_DMS - 1));
    c.time_low = random_time(tier);
    c.time_high = random_time(tier);
    return c;
  endfunction

  initial begin
    cand.valid = 1'b0;
    cand.cand  = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cand.valid <= 1'b0;
      end else if (cand.valid && !cand.ready) begin
        cand.valid <= 1'b1;
      end else if (source_on && source_sent < source_target && $urandom_range(
              source_gap_max
          ) == 0) begin
        cand.valid <= 1'b1;
        cand.cand  <= random_cand();
        source_sent++;
      end else begin
        cand.valid <= 1'b0;
      end
    end
  end

  // Phase control
  task automatic apply_reset();
    source_on = 1'b0;
    engine_on = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ack_tag_queue.delete();
    ack_due_queue.delete();
    req_tags.delete();
    data_count = 0;
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_phase(input string name, input int candidates, input int drain_cycles);
    $display("phase %s: %0d candidates", name, candidates);
    source_sent = 0;
    source_target = candidates;
    source_on = 1'b1;
    engine_on = 1'b1;
    while (source_sent < source_target) @(posedge clk);
    repeat (drain_cycles) @(posedge clk);
    trig_ready_pct = 100;
    req_ready_pct  = 100;
    data_ready_pct = 100;
    repeat (ack_delay_max + 400) @(posedge clk);
  endtask

  task automatic close_phase(input string name);
    check(ring_expect.size() == 0 && slot_expect.size() == 0, $sformatf(
          "%s: %0d ring records never written", name, ring_expect.size()));
    check(trig_expect.size() == 0, $sformatf(
          "%s: %0d trigger beats never sent", name, trig_expect.size()));
    check(committed == issued, $sformatf("%s: %0d of %0d records committed", name, committed, issued
          ));
    check(write_index == model_index, $sformatf(
          "%s: final write index %0d, expected %0d", name, write_index, model_index));
    check(sequence_number == model_seq, $sformatf(
          "%s: next sequence %0d, expected %0d", name, sequence_number, model_seq));
    check(seen_candidates == count_candidates, $sformatf(
          "%s: CANDIDATES events %0d, expected %0d", name, seen_candidates, count_candidates));
    check(seen_ring_full == count_ring_full, $sformatf(
          "%s: RING_FULL events %0d, expected %0d", name, seen_ring_full, count_ring_full));
    check(seen_trig_drop == count_trig_drop, $sformatf(
          "%s: TRIGGER_DROP events %0d, expected %0d", name, seen_trig_drop, count_trig_drop));
    $display("phase %s: %0d records, %0d ring full, %0d trigger drops, %0d interrupts", name,
             count_candidates, count_ring_full, count_trig_drop, irq_seen);
  endtask

  task automatic set_phase(input int gap, input int req_pct, input int data_pct,
                           input int ack_delay, input int error_pct, input int trig_pct,
                           input int read_gap, input int records, input int irq_count,
                           input int irq_time);
    source_gap_max = gap;
    req_ready_pct = req_pct;
    data_ready_pct = data_pct;
    ack_delay_max = ack_delay;
    ack_error_pct = error_pct;
    trig_ready_pct = trig_pct;
    host_read_gap = read_gap;
    cfg.cand_records = RING_POS_W'(records);
    cfg.irq_count = 8'(irq_count);
    cfg.irq_time = 24'(irq_time);
    irq_seen = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_chl_out: seed %0d", seed);
    cfg = '0;
    wr.req_ready = 1'b0;
    wr.data_ready = 1'b0;
    wr.ack_valid = 1'b0;
    wr.ack_tag = '0;
    wr.ack_beats = '0;
    wr.ack_error = 1'b0;
    trig_ready = 1'b0;
    tiers_on = 1'b0;
    set_phase(0, 100, 100, 3, 0, 100, 0, 64, 1, 0);
    model_reset();

    // Check quiet outputs in reset
    repeat (4) @(posedge clk);
    check(!trig_valid && !wr.req_valid && !wr.data_valid, "outputs quiet in reset");
    apply_reset();
    check(write_index == 0 && sequence_number == 0 && !cand_irq, "reset values");

    set_phase(2, 100, 100, 3, 0, 100, 0, 64, 1, 0);
    run_phase("basic", 200, 50);
    close_phase("basic");
    check(irq_seen == count_candidates, "one interrupt per record with IRQ_COUNT 1");

    apply_reset();
    set_phase(1, 50, 50, 40, 20, 70, 0, 32, 4, 0);
    run_phase("out-of-order", 300, 100);
    close_phase("out-of-order");
    check(irq_seen > 0, "out-of-order: coalesced interrupts seen");

    apply_reset();
    set_phase(2, 80, 80, 20, 10, 100, 12, 5, 0, 0);
    run_phase("ring-full", 300, 100);
    close_phase("ring-full");
    check(count_ring_full > 0, "ring-full: records dropped");

    apply_reset();
    set_phase(0, 100, 100, 5, 0, 5, 0, 64, 1, 0);
    run_phase("trigger-backpressure", 200, 50);
    close_phase("trigger-backpressure");
    check(count_trig_drop > 0, "trigger-backpressure: records dropped");

    apply_reset();
    set_phase(30, 90, 90, 10, 0, 100, 0, 64, 200, 60);
    run_phase("coalesce-time", 150, 200);
    close_phase("coalesce-time");
    check(irq_seen > 0, "coalesce-time: interrupts seen");

    apply_reset();
    set_phase(3, 90, 90, 10, 0, 100, 0, 64, 7, 1000);
    run_phase("coalesce-count", 210, 200);
    close_phase("coalesce-count");
    check(irq_seen >= 210 / 7, "coalesce-count: interrupts seen");

    // Reset with records and triggers in flight, then run again
    $display("phase reset-in-traffic");
    set_phase(0, 30, 30, 60, 0, 20, 0, 16, 1, 0);
    source_sent = 0;
    source_target = 100;
    source_on = 1'b1;
    engine_on = 1'b1;
    repeat (80) @(posedge clk);
    apply_reset();
    check(
        !trig_valid && !wr.req_valid && !wr.data_valid && write_index == 0 && sequence_number == 0,
        "state cleared by reset in traffic");
    set_phase(0, 100, 100, 8, 5, 90, 0, 16, 2, 30);
    run_phase("after-reset", 120, 50);
    close_phase("after-reset");

    // Records of tier passes mixed with base records, with back-pressure on both outputs
    apply_reset();
    tiers_on = 1'b1;
    foreach (tier_records[tier]) begin
      tier_records[tier] = 0;
      tier_vetoes[tier]  = 0;
    end
    saturated_times = 0;
    trigger_tiers_seen = 0;
    set_phase(1, 70, 60, 20, 5, 60, 0, 64, 3, 100);
    run_phase("tiers", 600, 100);
    close_phase("tiers");
    foreach (tier_records[tier]) begin
      check(tier_records[tier] > 0 && tier_vetoes[tier] > 0, $sformatf(
            "tiers: no record or veto of tier %0d", tier));
      $display("tier %0d: %0d records, %0d vetoes", tier, tier_records[tier], tier_vetoes[tier]);
    end
    check(saturated_times > 0, "tiers: no tier time saturated");
    check(trigger_tiers_seen > 0, "tiers: no trigger record of a tier");

    finish_test("tb_chl_out");
  end

endmodule

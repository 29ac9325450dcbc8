// Clustering reference model

class clu_model;
  localparam int SLOTS = 32;
  localparam int QUEUE = 32;
  localparam int RUN_SPAN = 224;
  localparam int NARROW_CODE = 3;

  typedef struct {
    bit open;
    bit parked;
    bit carried;
    bit fault;
    int carries;
    longint dm_low;
    longint dm_high;
    longint time_low;
    longint time_high;
    longint hits;
    longint peak_dm;
    longint peak_time;
    longint peak_code;
    longint peak_snr;
  } cluster_t;

  typedef struct {
    longint dm_low;
    longint dm_high;
    longint time_low;
    longint time_high;
    int kept;
  } range_t;

  int delta_dm;
  int delta_t;
  int storm_limit;

  cluster_t slot[SLOTS];
  range_t short_list[$];
  range_t next_short[$];
  cand_t queue[$];
  bit scan_open;
  bit have_previous;
  longint previous_index;
  longint index;
  longint block_hits;
  longint opened;
  longint events;
  bit trial_seen;
  longint trial_dm;
  longint run_last;
  longint run_first;
  bit narrow_seen;
  longint narrow_last;
  bit overflow;
  bit block_fault;
  bit block_flush;

  // Expected output
  cand_t released[$];
  int absorbed;
  int vetoes;
  int blocks;
  int carried;
  int flush_queued;
  int flush_absorbed;
  int longest_carry;
  int unmoved_queued;
  int kept;
  int kept_again;
  int short_dropped;
  int vetoed_parked;
  int overflow_alone;

  function new();
    foreach (slot[k]) begin
      slot[k].open   = 0;
      slot[k].parked = 0;
    end
    scan_open = 0;
    have_previous = 0;
  endfunction

  static function logic signed [15:0] relative(longint value, longint peak);
    longint d = value - peak;
    if (d > 32767) d = 32767;
    if (d < -32768) d = -32768;
    return 16'(d);
  endfunction

  function range_t range_of(int k);
    return '{slot[k].dm_low, slot[k].dm_high, slot[k].time_low, slot[k].time_high, 0};
  endfunction

  function void close(int k, bit restart);
    cand_t c;
    if (!restart && slot[k].peak_time >= index && slot[k].time_high + delta_t >= index + 256) begin
      slot[k].open   = 0;
      slot[k].parked = 1;
      slot[k].carries++;
      if (slot[k].carries > longest_carry) longest_carry = slot[k].carries;
      return;
    end
    if (!restart && slot[k].carried && slot[k].peak_time < index) unmoved_queued++;
    slot[k].open   = 0;
    slot[k].parked = 0;
    if (queue.size() >= QUEUE) begin
      overflow = 1;
      return;
    end
    c = '0;
    c.peak_index = slot[k].peak_time;
    c.dm = DM_W'(slot[k].peak_dm);
    c.width_code = WIDTH_CODE_W'(slot[k].peak_code);
    c.snr = SNR_W'(slot[k].peak_snr);
    c.flags[CAND_FLAG_CARRIED] = slot[k].carried || restart;
    c.flags[CAND_FLAG_FAULT] = slot[k].fault;
    c.hits = slot[k].hits > 65535 ? 16'hFFFF : 16'(slot[k].hits);
    c.dm_low = DM_W'(slot[k].dm_low);
    c.dm_high = DM_W'(slot[k].dm_high);
    c.time_low = relative(slot[k].time_low, slot[k].peak_time);
    c.time_high = relative(slot[k].time_high, slot[k].peak_time);
    if (c.flags[CAND_FLAG_CARRIED]) carried++;
    queue.push_back(c);
    next_short.push_back(range_of(k));
  endfunction

  // A flushed block queues the carried clusters as a stream start does, but keeps its short list
  function void start(longint block_index, bit flush);
    bit contiguous = have_previous && block_index == previous_index + 256;
    index = block_index;
    block_hits = 0;
    opened = 0;
    events = 0;
    trial_seen = 0;
    overflow = 0;
    block_fault = 0;
    block_flush = flush;
    queue.delete();
    if (contiguous) short_list = next_short;
    else short_list.delete();
    next_short.delete();
    for (int k = 0; k < SLOTS; k++) begin
      if (slot[k].parked) begin
        if (contiguous && !flush) begin
          slot[k].parked = 0;
          slot[k].open = 1;
          slot[k].carried = 1;
        end else begin
          if (contiguous) flush_queued++;
          close(k, 1);
        end
      end
    end
    scan_open = 1;
  endfunction

  static function bit inside_range(longint dm, longint time_abs, longint dm_low, longint dm_high,
                                   longint time_low, longint time_high, int ddm, int dt);
    return dm >= dm_low - ddm && dm <= dm_high + ddm && time_abs >= time_low - dt &&
        time_abs <= time_high + dt;
  endfunction

  function void hit(hit_t h);
    longint dm = h.dm;
    longint time_abs = h.block_index + h.time_offset;
    bit new_run;
    block_hits++;
    if (h.fault) block_fault = 1;

    // Find a run split at the run span, or a narrow hit apart from the previous narrow hit
    new_run = 0;
    if (!trial_seen || dm != trial_dm) begin
      narrow_seen = 0;
      run_first   = time_abs;
    end else if (time_abs - run_last > delta_t) begin
      run_first = time_abs;
    end else if (time_abs - run_first >= RUN_SPAN) begin
      new_run   = 1;
      run_first = time_abs;
    end
    if (h.width_code <= NARROW_CODE) begin
      if (narrow_seen && time_abs - narrow_last > delta_t) new_run = 1;
      narrow_seen = 1;
      narrow_last = time_abs;
    end
    trial_seen = 1;
    trial_dm   = dm;
    run_last   = time_abs;

    // Join the lowest open cluster
    for (int k = 0; k < SLOTS; k++) begin
      if (slot[k].open && inside_range(
              dm,
              time_abs,
              slot[k].dm_low,
              slot[k].dm_high,
              slot[k].time_low,
              slot[k].time_high,
              delta_dm,
              delta_t
          )) begin
        if (dm < slot[k].dm_low) slot[k].dm_low = dm;
        if (dm > slot[k].dm_high) slot[k].dm_high = dm;
        if (time_abs < slot[k].time_low) slot[k].time_low = time_abs;
        if (time_abs > slot[k].time_high) slot[k].time_high = time_abs;
        slot[k].hits++;
        if (h.fault) slot[k].fault = 1;
        if (h.snr > slot[k].peak_snr) begin
          slot[k].peak_dm   = dm;
          slot[k].peak_time = time_abs;
          slot[k].peak_code = h.width_code;
          slot[k].peak_snr  = h.snr;
        end
        if (new_run && !slot[k].carried) events++;
        return;
      end
    end

    // Absorb into the short list
    foreach (short_list[j]) begin
      if (inside_range(
              dm,
              time_abs,
              short_list[j].dm_low,
              short_list[j].dm_high,
              short_list[j].time_low,
              short_list[j].time_high,
              delta_dm,
              delta_t
          )) begin
        absorbed++;
        if (block_flush) flush_absorbed++;
        if (time_abs < short_list[j].time_low) short_list[j].time_low = time_abs;
        if (time_abs > short_list[j].time_high) short_list[j].time_high = time_abs;
        return;
      end
    end

    // Open a cluster in the lowest free slot
    opened++;
    if (new_run) events++;
    for (int k = 0; k < SLOTS; k++) begin
      if (!slot[k].open && !slot[k].parked) begin
        slot[k] = '{
            1,
            0,
            0,
            h.fault,
            0,
            dm,
            dm,
            time_abs,
            time_abs,
            1,
            dm,
            time_abs,
            h.width_code,
            h.snr
        };
        return;
      end
    end
    overflow = 1;
  endfunction

  function void record(hit_t h);
    if (!scan_open) start(h.block_index, h.flush);
    unique case (h.kind)
      HIT_HIT: hit(h);
      HIT_DM_END: begin
        if (h.fault) block_fault = 1;
        for (int k = 0; k < SLOTS; k++) begin
          if (slot[k].open && longint'(h.dm) > slot[k].dm_high + delta_dm) close(k, 0);
        end
      end
      default: begin
        if (h.fault) block_fault = 1;
        for (int k = 0; k < SLOTS; k++) if (slot[k].open) close(k, 0);
        finish_block();
      end
    endcase
  endfunction

  function void finish_block();
    bit storm = events > storm_limit;
    string note = "";

    // Keep the short-list entries that reach the block end after the queued clusters
    foreach (short_list[j]) begin
      if (short_list[j].time_high + delta_t >= index + 256) begin
        if (next_short.size() < QUEUE) begin
          range_t entry = short_list[j];
          if (entry.kept > 0) kept_again++;
          entry.kept++;
          next_short.push_back(entry);
          kept++;
        end else begin
          short_dropped++;
        end
      end
    end

    // A vetoed block carries nothing: its parked clusters follow in the short list
    if (storm || overflow) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot[k].parked) begin
          slot[k].parked = 0;
          vetoed_parked++;
          if (next_short.size() < QUEUE) next_short.push_back(range_of(k));
        end
      end
    end

    if (overflow && !storm) overflow_alone++;
    if (storm) note = {note, ", storm"};
    if (overflow) note = {note, ", overflow"};
    $display("Model: block 0x%0h with %0d hits, %0d clusters opened, %0d events, %0d queued%s",
             index, block_hits, opened, events, queue.size(), note);
    if (storm || overflow) begin
      cand_t v = '0;
      v.peak_index = index;
      v.flags[CAND_FLAG_VETO] = 1;
      v.flags[CAND_FLAG_FAULT] = block_fault;
      v.flags[CAND_FLAG_STORM] = storm;
      v.flags[CAND_FLAG_OVERFLOW] = overflow;
      v.hits = block_hits > 65535 ? 16'hFFFF : 16'(block_hits);
      released.push_back(v);
      vetoes++;
    end else begin
      foreach (queue[i]) begin
        cand_t c = queue[i];
        if (block_fault) c.flags[CAND_FLAG_FAULT] = 1;
        released.push_back(c);
      end
    end
    blocks++;
    previous_index = index;
    have_previous = 1;
    scan_open = 0;
  endfunction
endclass

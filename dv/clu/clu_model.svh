// Clustering reference model

class clu_model;
  localparam int SLOTS = 32;
  localparam int QUEUE = 32;
  localparam int RUN_SPAN = 224;
  localparam int NARROW_CODE = 3;
  localparam int SPAN_BLOCKS = 2;
  localparam int SPAN_SWEEP = 2560;

  // Outcome of each hit, kept by time and trial
  typedef enum byte {
    FATE_ANY = 0,
    FATE_SPAN = 1,
    FATE_ABSORBED = 2,
    FATE_JOINED = 3,
    FATE_OPENED = 4,
    FATE_NO_SLOT = 5
  } fate_e;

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
    longint peak_sweep;
    longint sweep_high;
  } cluster_t;

  typedef struct {
    longint dm_low;
    longint dm_high;
    longint time_low;
    longint time_high;
    longint peak_time;
    longint peak_code;
    longint peak_sweep;
    longint sweep_high;
    bit vetoed;
    int kept;
  } range_t;

  int delta_dm;
  int delta_t;
  int storm_limit;

  // Pass of this stream: its tier, tier samples per block, and the block's first base index
  int tier = 0;
  longint length = BLOCK_SPECTRA;
  longint first_index;
  bit span_from_base;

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

  // Veto span: end of the last storm-vetoed block and absorbing blocks left
  longint span_end;
  int span_left;
  bit span_valid;
  bit absorbing;

  // Expected output
  cand_t released[$];
  bit release_storm[$];
  longint release_index[$];
  int span_hits;
  fate_e fate[longint];
  int block_events[longint];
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
  int faulted_vetoes;
  int overflow_alone;
  int vetoed_expired;
  int absorbed_vetoed;
  int kept_by_sweep;
  int swept_before;
  int swept_after;
  int near_only;
  int near_only_short;
  int edge_inside[2][2];
  int edge_outside[2][2];

  function new();
    foreach (slot[k]) begin
      slot[k].open   = 0;
      slot[k].parked = 0;
    end
    scan_open = 0;
    have_previous = 0;
    span_left = 0;
    span_valid = 0;
    absorbing = 0;
  endfunction

  static function longint fate_key(longint time_abs, longint dm);
    return time_abs * 1024 + dm;
  endfunction

  static function logic signed [15:0] relative(longint value, longint peak);
    longint d = value - peak;
    if (d > 32767) d = 32767;
    if (d < -32768) d = -32768;
    return 16'(d);
  endfunction

  function range_t range_of(int k);
    return
    '{
        slot[k].dm_low,
        slot[k].dm_high,
        slot[k].time_low,
        slot[k].time_high,
        slot[k].peak_time,
        slot[k].peak_code,
        slot[k].peak_sweep,
        slot[k].sweep_high,
        0,
        0
    }
    ;
  endfunction

  static function longint larger(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Tell whether a hit lies in the DM range and either in the sweep window of a peak or within
  // DELTA_T of the time range
  function automatic bit covers(longint dm, longint time_abs, longint code, longint sweep,
                                longint dm_low, longint dm_high, longint time_low,
                                longint time_high, longint peak_time, longint peak_code,
                                longint peak_sweep, bit listed = 0);
    longint width = longint'(1) << larger(code, peak_code);
    longint low = peak_time - larger(0, peak_sweep - sweep) - delta_t - width;
    longint high = peak_time + larger(0, sweep - peak_sweep) + delta_t + width;
    int side = sweep < peak_sweep ? 0 : 1;
    bit near = time_abs >= time_low - delta_t && time_abs <= time_high + delta_t;
    if (dm < dm_low - delta_dm || dm > dm_high + delta_dm) return 0;

    // Note hits on the window edges and one sample beyond, by the side of the peak trial
    if (sweep != peak_sweep) begin
      if (time_abs == low) edge_inside[side][0]++;
      if (time_abs == low - 1) edge_outside[side][0]++;
      if (time_abs == high) edge_inside[side][1]++;
      if (time_abs == high + 1) edge_outside[side][1]++;
    end
    if (time_abs < low || time_abs > high) begin
      if (!near) return 0;
      if (listed) near_only_short++;
      else near_only++;
      return 1;
    end
    if (time_abs < peak_time - delta_t - width) swept_before++;
    if (time_abs > peak_time + delta_t + width) swept_after++;
    return 1;
  endfunction

  function void close(int k, bit restart, bit listed = 1);
    cand_t c;
    if (!restart && slot[k].peak_time >= index && slot[k].time_high + delta_t >= index + length) begin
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
    c.flags[6:5] = 2'(tier);
    c.hits = slot[k].hits > 65535 ? 16'hFFFF : 16'(slot[k].hits);
    c.dm_low = DM_W'(slot[k].dm_low);
    c.dm_high = DM_W'(slot[k].dm_high);
    c.time_low = relative(slot[k].time_low, slot[k].peak_time);
    c.time_high = relative(slot[k].time_high, slot[k].peak_time);
    if (c.flags[CAND_FLAG_CARRIED]) carried++;
    queue.push_back(c);
    if (listed) next_short.push_back(range_of(k));
  endfunction

  // A flushed block queues the carried clusters as a stream start does, but keeps its short list
  function void start(longint block_index, bit flush);
    bit contiguous = have_previous && block_index == previous_index + length;
    begin_pass(block_index, block_index, flush, contiguous, 0);
  endfunction

  // Start a pass at the given first tier sample. A dropped context has no parked cluster and no
  // short list. A stream start clears the span, unless the base pass of the same block set it.
  function void begin_pass(longint pass_index, longint base_index, bit flush, bit contiguous,
                           bit dropped);
    if (dropped) begin
      foreach (slot[k]) slot[k].parked = 0;
      next_short.delete();
    end
    first_index = base_index;
    index = pass_index;
    block_hits = 0;
    opened = 0;
    events = 0;
    trial_seen = 0;
    overflow = 0;
    block_fault = 0;
    block_flush = flush;
    queue.delete();

    // Count down the absorbing blocks of the stream, and clear the span at a stream start
    if (!contiguous && !span_from_base) begin
      span_left  = 0;
      span_valid = 0;
    end
    span_from_base = 0;
    absorbing = span_left > 0;
    if (absorbing) span_left--;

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
          close(k, 1, contiguous);
        end
      end
    end
    scan_open = 1;
  endfunction

  function void hit(hit_t h);
    longint dm = h.dm;
    longint time_abs = index + h.time_offset - (h.tier != 0 ? 64 : 0);
    bit new_run;
    bit span;
    block_hits++;
    if (h.fault) block_fault = 1;
    span = (absorbing || (span_valid && h.sweep < SPAN_SWEEP)) &&
        time_abs - longint'(h.sweep) - (longint'(1) << h.width_code) + 1 <= span_end;

    // Find a run split at the run span, or a narrow hit apart from the previous narrow hit
    new_run = 0;
    if (!trial_seen || dm != trial_dm) begin
      narrow_seen = 0;
      run_first   = time_abs;
    end else if (time_abs - run_last > delta_t) begin
      run_first = time_abs;
    end else if (!span && time_abs - run_first >= (RUN_SPAN >> tier)) begin
      new_run   = 1;
      run_first = time_abs;
    end
    trial_seen = 1;
    trial_dm   = dm;
    run_last   = time_abs;

    // Absorb a hit whose boxcar holds a spectrum of the storm-vetoed block. It extends the run
    // above but is never an event and is not followed for narrow hits.
    if (span) begin
      span_hits++;
      fate[fate_key(time_abs, dm)] = FATE_SPAN;
      return;
    end

    if (h.width_code <= NARROW_CODE) begin
      if (narrow_seen && time_abs - narrow_last > delta_t) new_run = 1;
      narrow_seen = 1;
      narrow_last = time_abs;
    end

    // Join the lowest open cluster
    for (int k = 0; k < SLOTS; k++) begin
      if (slot[k].open && covers(
              dm,
              time_abs,
              h.width_code,
              h.sweep,
              slot[k].dm_low,
              slot[k].dm_high,
              slot[k].time_low,
              slot[k].time_high,
              slot[k].peak_time,
              slot[k].peak_code,
              slot[k].peak_sweep
          )) begin
        if (dm < slot[k].dm_low) slot[k].dm_low = dm;
        if (dm > slot[k].dm_high) begin
          slot[k].dm_high = dm;
          slot[k].sweep_high = h.sweep;
        end
        if (time_abs < slot[k].time_low) slot[k].time_low = time_abs;
        if (time_abs > slot[k].time_high) slot[k].time_high = time_abs;
        slot[k].hits++;
        if (h.fault) slot[k].fault = 1;
        if (h.snr > slot[k].peak_snr) begin
          slot[k].peak_dm = dm;
          slot[k].peak_time = time_abs;
          slot[k].peak_code = h.width_code;
          slot[k].peak_snr = h.snr;
          slot[k].peak_sweep = h.sweep;
        end
        if (new_run && !slot[k].carried) events++;
        fate[fate_key(time_abs, dm)] = FATE_JOINED;
        return;
      end
    end

    // Absorb into the short list, which changes no entry
    foreach (short_list[j]) begin
      if (covers(
              dm,
              time_abs,
              h.width_code,
              h.sweep,
              short_list[j].dm_low,
              short_list[j].dm_high,
              short_list[j].time_low,
              short_list[j].time_high,
              short_list[j].peak_time,
              short_list[j].peak_code,
              short_list[j].peak_sweep,
              1
          )) begin
        absorbed++;
        fate[fate_key(time_abs, dm)] = FATE_ABSORBED;
        if (block_flush) flush_absorbed++;
        if (short_list[j].vetoed) absorbed_vetoed++;
        return;
      end
    end

    // Open a cluster in the lowest free slot
    opened++;
    events++;
    fate[fate_key(time_abs, dm)] = FATE_NO_SLOT;
    for (int k = 0; k < SLOTS; k++) begin
      if (!slot[k].open && !slot[k].parked) begin
        fate[fate_key(time_abs, dm)] = FATE_OPENED;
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
            h.snr,
            h.sweep,
            h.sweep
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

    // A vetoed block lists its queued clusters for the next block only
    if (storm || overflow) foreach (next_short[j]) next_short[j].vetoed = 1;

    // Keep the short-list entries whose reach passes the block end after the queued clusters
    foreach (short_list[j]) begin
      longint reach = short_list[j].peak_time + larger(
          0, short_list[j].sweep_high - short_list[j].peak_sweep
      ) + delta_t + 64;
      if (short_list[j].vetoed) begin
        if (reach >= index + length) vetoed_expired++;
        continue;
      end
      if (reach >= index + length) begin
        if (short_list[j].peak_time + delta_t + 64 < index + length) kept_by_sweep++;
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
          if (next_short.size() < QUEUE) begin
            range_t entry = range_of(k);
            entry.vetoed = 1;
            next_short.push_back(entry);
          end
        end
      end
    end

    if (overflow && !storm) overflow_alone++;

    // A storm veto sets the span for the next blocks of the stream, an overflow alone does not
    if (storm) begin
      span_end   = index + length - 1;
      span_left  = SPAN_BLOCKS;
      span_valid = 1;
    end
    release_storm.push_back(storm);
    release_index.push_back(first_index);
    block_events[index] = int'(events);

    if (storm) note = {note, ", storm"};
    if (overflow) note = {note, ", overflow"};
    if (absorbing) note = {note, ", absorbing"};
    $display("Model: tier %0d block 0x%0h with %0d hits, %0d clusters opened, %0d events, %0d queued%s",
             tier, index, block_hits, opened, events, queue.size(), note);
    if (storm || overflow) begin
      cand_t v = '0;
      v.peak_index = first_index;
      v.flags[CAND_FLAG_VETO] = 1;
      v.flags[6:5] = 2'(tier);
      v.flags[CAND_FLAG_FAULT] = block_fault;
      v.flags[CAND_FLAG_STORM] = storm;
      v.flags[CAND_FLAG_OVERFLOW] = overflow;
      v.hits = block_hits > 65535 ? 16'hFFFF : 16'(block_hits);
      released.push_back(v);
      vetoes++;
      if (block_fault) faulted_vetoes++;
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

// Tier passes: one stream model for the base and each tier, with the saved tier contexts, their
// valid bits and stamps, and the spans that a base storm veto sets
class clu_pass_model;
  clu_model pass[4];
  int block_sequence;
  bit base_contiguous;
  bit context_valid[4];
  int context_stamp[4];

  // Expected output of every pass, in release order
  cand_t released[$];
  bit release_storm[$];
  longint release_index[$];
  int release_tier[$];
  int absorbed[4];
  int vetoes[4];
  int records[4];
  int span_hits;

  // Cases reached
  int tier_carried;
  int tier_reopened;
  int dropped_parked;
  int dropped_listed;
  int restart_queued;
  int flush_queued;
  int base_span_set;
  int tier_span_hits;
  int tier_storms;
  int span_kept_at_start;
  int span_cleared_at_start;

  function new(int delta_dm, int delta_t, int storm_limit);
    for (int p = 0; p < 4; p++) begin
      pass[p] = new();
      pass[p].tier = p;
      pass[p].length = BLOCK_SPECTRA >> p;
      pass[p].delta_dm = delta_dm;
      pass[p].delta_t = delta_t;
      pass[p].storm_limit = storm_limit;
      context_valid[p] = 0;
      context_stamp[p] = 0;
    end
  endfunction

  // The tier contexts are dropped when the block enable rises
  function void enable_rise();
    for (int p = 1; p < 4; p++) context_valid[p] = 0;
  endfunction

  static function int parked_count(clu_model m);
    int count = 0;
    foreach (m.slot[k]) if (m.slot[k].parked) count++;
    return count;
  endfunction

  function void begin_record(hit_t h);
    clu_model m = pass[h.tier];
    longint pass_index = h.block_index >> h.tier;
    if (h.tier == 0) begin
      bit contiguous = m.have_previous && h.block_index == m.previous_index + BLOCK_SPECTRA;
      block_sequence++;
      base_contiguous = contiguous;
      for (int p = 1; p < 4; p++) begin
        if (context_stamp[p] != block_sequence) context_valid[p] = 0;
        pass[p].span_from_base = 0;
        if (!contiguous) begin
          pass[p].span_left  = 0;
          pass[p].span_valid = 0;
        end
      end
      m.begin_pass(pass_index, h.block_index, h.flush, contiguous, 0);
    end else begin
      bit kept = context_valid[h.tier] && context_stamp[h.tier] == block_sequence;
      bit contiguous = kept && base_contiguous;
      int parked = parked_count(m);
      if (!kept && parked > 0) dropped_parked++;
      if (!kept && m.next_short.size() > 0) dropped_listed++;
      if (kept && !base_contiguous && parked > 0) restart_queued++;
      if (contiguous && h.flush && parked > 0) flush_queued++;
      if (contiguous && !h.flush && parked > 0) tier_reopened++;
      if (!contiguous && m.span_valid && m.span_from_base) span_kept_at_start++;
      if (!contiguous && m.span_valid && !m.span_from_base) span_cleared_at_start++;
      m.begin_pass(pass_index, h.block_index, h.flush, contiguous, !kept);
    end
  endfunction

  function void record(hit_t h);
    clu_model m = pass[h.tier];
    int spans = m.span_hits;
    if (!m.scan_open) begin_record(h);
    m.record(h);
    span_hits += m.span_hits - spans;
    if (h.tier != 0) tier_span_hits += m.span_hits - spans;
    if (h.kind == HIT_BLOCK_END) begin
      bit storm = m.release_storm[$];
      if (h.tier != 0) begin
        context_valid[h.tier] = 1;
        context_stamp[h.tier] = block_sequence + 1;
        tier_carried += parked_count(m);
        if (storm) tier_storms++;
      end else if (storm) begin
        // A base storm veto sets every tier's span at the tier's last sample of the block
        base_span_set++;
        for (int p = 1; p < 4; p++) begin
          pass[p].span_end = (h.block_index >> p) + pass[p].length - 1;
          pass[p].span_left = clu_model::SPAN_BLOCKS;
          pass[p].span_valid = 1;
          pass[p].span_from_base = 1;
        end
      end
      foreach (m.released[i]) begin
        released.push_back(m.released[i]);
        records[h.tier]++;
      end
      release_storm.push_back(storm);
      release_index.push_back(h.block_index);
      release_tier.push_back(h.tier);
      m.released.delete();
      absorbed[h.tier] = m.absorbed;
      vetoes[h.tier] = m.vetoes;
    end
  endfunction
endclass

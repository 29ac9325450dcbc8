// Hit clustering

module chl_clu
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the clustering fields of the configuration are read here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_hit_if.sink hit_in,
    chl_cand_if.source cand_out,
    output logic release_block,
    output logic [NUM_EVENTS-1:0] events
);

  localparam int CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int QUEUE_W = $clog2(CAND_QUEUE_DEPTH);
  localparam int REL_W = 12;
  localparam int WIDE_DM_W = DM_W + 2;
  localparam int WIDE_REL_W = REL_W + 1;
  localparam int EARLY_W = 17;
  localparam logic signed [EARLY_W-1:0] EARLY_FLOOR = {1'b1, {(EARLY_W - 1) {1'b0}}};
  localparam int SPAN_W = 16;
  localparam int HITS_W = 16;
  localparam int BLOCK_HITS_W = 20;
  localparam int INDEX_SPLIT = 16;
  localparam int INDEX_HIGH_W = INDEX_W - INDEX_SPLIT;
  localparam int STEP_SEGMENT_W = 12;
  localparam int STEP_SEGMENTS = INDEX_HIGH_W / STEP_SEGMENT_W;
  localparam int RUN_SPAN = 224;
  localparam int NARROW_CODE = 3;
  localparam int WINDOW_W = 16;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_CLOSE,
    ST_RELEASE,
    ST_KEEP
  } state_e;

  typedef enum logic [1:0] {
    CLOSE_DM_END,
    CLOSE_BLOCK_END,
    CLOSE_RESTART
  } close_e;

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    logic signed [EARLY_W-1:0] time_low;
    logic signed [REL_W-1:0] time_high;
  } range_t;

  typedef logic signed [WINDOW_W-1:0] offset_t;

  // Sweep window of a peak, by its own width and without the hit's: the peak time, and the peak
  // time less the peak's sweep, each also widened by the peak width
  typedef struct packed {
    offset_t peak;
    offset_t peak_up;
    offset_t peak_down;
    offset_t base;
    offset_t base_up;
    offset_t base_down;
  } window_t;

  // Bounds of a hit against a window, each found from the hit alone
  typedef struct packed {
    offset_t own_late;
    offset_t own_early;
    offset_t own_late_base;
    offset_t own_early_base;
    offset_t late;
    offset_t early;
    offset_t late_base;
    offset_t early_base;
  } sweep_t;

  typedef struct packed {
    logic signed [WIDE_DM_W-1:0] dm_down;
    logic signed [WIDE_DM_W-1:0] dm_up;
    sweep_t sweep;
  } reach_t;

  // Cover terms of a hit against one cluster, kept apart so that the cluster a hit has just
  // changed can be judged from them and from the same terms against that hit
  typedef struct packed {
    logic dm_low;
    logic dm_high;
    logic near_low;
    logic near_high;
    logic window;
  } cover_t;

  typedef struct packed {
    range_t range;
    logic carried;
    logic fault;
    logic [HITS_W-1:0] hits;
    logic [DM_W-1:0] peak_dm;
    logic signed [REL_W-1:0] peak_time;
    logic [WIDTH_CODE_W-1:0] peak_code;
    logic [SNR_W-1:0] peak_snr;
    logic [SWEEP_W-1:0] peak_sweep;
    logic [SWEEP_W-1:0] sweep_high;
    window_t window;
  } cluster_t;

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    offset_t time_high;
    offset_t reach;
  } span_t;

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    window_t window;
    offset_t time_high;
    offset_t reach;
  } entry_t;

  typedef struct packed {
    logic [QUEUE_W:0] count;
    logic storm;
    logic overflow;
    logic fault;
    logic [INDEX_W-1:0] index;
    logic [BLOCK_HITS_W-1:0] hits;
  } release_t;

  function automatic logic [CLUSTER_W-1:0] lowest(input logic [MAX_CLUSTERS-1:0] mask);
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      if (mask[k]) return CLUSTER_W'(k);
    end
    return '0;
  endfunction

  // Keep the lowest set bit, from a prefix OR in log depth
  function automatic logic [MAX_CLUSTERS-1:0] first(input logic [MAX_CLUSTERS-1:0] mask);
    logic [MAX_CLUSTERS-1:0] below;
    below = mask << 1;
    for (int span = 1; span < MAX_CLUSTERS; span *= 2) below = below | (below << span);
    return mask & ~below;
  endfunction

  // Step by one in segments, each one taking the carry or borrow of those below from a compare
  function automatic logic [INDEX_HIGH_W-1:0] step_up(input logic [INDEX_HIGH_W-1:0] value);
    logic [INDEX_HIGH_W-1:0] result;
    logic [STEP_SEGMENT_W-1:0] segment;
    logic carry;
    carry = 1'b1;
    for (int index = 0; index < STEP_SEGMENTS; index++) begin
      segment = value[index*STEP_SEGMENT_W+:STEP_SEGMENT_W];
      result[index*STEP_SEGMENT_W+:STEP_SEGMENT_W] = carry ? segment + 1'b1 : segment;
      carry = carry && segment == '1;
    end
    return result;
  endfunction

  function automatic logic [INDEX_HIGH_W-1:0] step_down(input logic [INDEX_HIGH_W-1:0] value);
    logic [INDEX_HIGH_W-1:0] result;
    logic [STEP_SEGMENT_W-1:0] segment;
    logic borrow;
    borrow = 1'b1;
    for (int index = 0; index < STEP_SEGMENTS; index++) begin
      segment = value[index*STEP_SEGMENT_W+:STEP_SEGMENT_W];
      result[index*STEP_SEGMENT_W+:STEP_SEGMENT_W] = borrow ? segment - 1'b1 : segment;
      borrow = borrow && segment == '0;
    end
    return result;
  endfunction

  // The hit side carries the widening and the sweep, so each cluster needs compares only. The
  // window of the larger width is the union of the windows of both widths, and each bound of a
  // window is the larger or smaller of two, one without the sweep difference and one with it.
  function automatic logic within_sweep(input window_t window, input sweep_t reach);
    logic own_width;
    logic peak_width;
    own_width = (reach.own_late <= window.peak || reach.own_late_base <= window.base) &&
        (reach.own_early >= window.peak || reach.own_early_base >= window.base);
    peak_width = (reach.late <= window.peak_up || reach.late_base <= window.base_up) &&
        (reach.early >= window.peak_down || reach.early_base >= window.base_down);
    return own_width || peak_width;
  endfunction

  function automatic logic dm_above(input logic [DM_W-1:0] dm_low,
                                    input logic signed [WIDE_DM_W-1:0] dm_up);
    return signed'(WIDE_DM_W'({1'b0, dm_low})) <= dm_up;
  endfunction

  function automatic logic dm_below(input logic [DM_W-1:0] dm_high,
                                    input logic signed [WIDE_DM_W-1:0] dm_down);
    return signed'(WIDE_DM_W'({1'b0, dm_high})) >= dm_down;
  endfunction

  function automatic logic covered(input cover_t parts);
    return parts.dm_low && parts.dm_high && (parts.near_low && parts.near_high || parts.window);
  endfunction

  // Move a window one block back
  function automatic window_t shifted(input window_t window);
    shifted.peak = window.peak - WINDOW_W'(BLOCK_SPECTRA);
    shifted.peak_up = window.peak_up - WINDOW_W'(BLOCK_SPECTRA);
    shifted.peak_down = window.peak_down - WINDOW_W'(BLOCK_SPECTRA);
    shifted.base = window.base - WINDOW_W'(BLOCK_SPECTRA);
    shifted.base_up = window.base_up - WINDOW_W'(BLOCK_SPECTRA);
    shifted.base_down = window.base_down - WINDOW_W'(BLOCK_SPECTRA);
  endfunction

  // A cluster carried over many blocks can start further back than a record offset reaches
  function automatic logic signed [SPAN_W-1:0] offset(input logic signed [EARLY_W-1:0] time_rel,
                                                      input logic signed [REL_W-1:0] peak);
    logic signed [EARLY_W:0] difference;
    difference = (EARLY_W + 1)'(time_rel) - (EARLY_W + 1)'(peak);
    if (difference < -(EARLY_W + 1)'(2 ** (SPAN_W - 1))) return {1'b1, {(SPAN_W - 1) {1'b0}}};
    return SPAN_W'(difference);
  endfunction

  // Move the start of a range one block back, stopping at the floor
  function automatic logic signed [EARLY_W-1:0] earlier(input logic signed [EARLY_W-1:0] time_low);
    if (time_low < EARLY_FLOOR + EARLY_W'(BLOCK_SPECTRA)) return EARLY_FLOOR;
    return time_low - EARLY_W'(BLOCK_SPECTRA);
  endfunction

  // Scan state
  state_e state;
  close_e close_mode;
  logic pre_valid;
  hit_t pre_hit;
  reach_t pre_reach;
  offset_t pre_time_down;
  offset_t pre_time_up;
  window_t pre_window;
  logic advance;
  logic stale;
  logic refresh;
  logic in_valid;
  hit_t in_hit;
  reach_t in_reach;
  offset_t in_time_down;
  offset_t in_time_up;
  window_t in_window;
  offset_t arriving_time;
  offset_t arriving_width;
  offset_t arriving_base;
  offset_t delta_t;
  logic consume;
  logic scan_open;
  logic have_previous;
  logic [INDEX_W-1:0] current_index;
  logic [INDEX_W-1:0] previous_index;
  logic [INDEX_W-1:0] next_index;
  logic [INDEX_W/2:0] next_low;
  logic contiguous;
  logic reopen;
  logic [BLOCK_HITS_W-1:0] block_hits;
  logic [BLOCK_HITS_W-1:0] block_events;
  logic trial_seen;
  logic [BLOCK_W-1:0] run_last;
  logic [BLOCK_W-1:0] run_first;
  logic [BLOCK_W-1:0] run_gap;
  logic [BLOCK_W-1:0] run_length;
  logic run_break;
  logic run_split;
  logic narrow;
  logic narrow_seen;
  logic [BLOCK_W-1:0] narrow_last;
  logic [BLOCK_W-1:0] narrow_gap;
  logic narrow_break;
  logic new_event;
  logic [MAX_CLUSTERS-1:0] carried_mask;
  logic continues;
  logic block_overflow;
  logic block_fault;
  logic [QUEUE_W:0] block_queued;

  // Clusters and short lists, times relative to the block being scanned
  logic [MAX_CLUSTERS-1:0] open_mask;
  logic [MAX_CLUSTERS-1:0] parked_mask;
  cluster_t cluster[MAX_CLUSTERS];
  entry_t short_list[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] short_valid;
  logic [MAX_CLUSTERS-1:0] short_vetoed;
  window_t next_window[MAX_CLUSTERS];
  span_t next_span[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] next_valid;
  logic [MAX_CLUSTERS-1:0] next_vetoed;
  entry_t written_entry;
  logic [MAX_CLUSTERS-1:0] close_mask;
  logic [MAX_CLUSTERS-1:0] reaching_end;
  logic [MAX_CLUSTERS-1:0] keep_mask;
  logic [QUEUE_W:0] keep_slot;
  logic [CLUSTER_W-1:0] keep_source;
  logic keep_write;
  logic keep_done;
  logic block_done;
  logic block_vetoed;
  logic [MAX_CLUSTERS-1:0] drop_mask;
  logic [CLUSTER_W-1:0] drop_source;
  logic drop_write;

  // Hit matching
  logic [WIDE_DM_W-1:0] hit_dm;
  logic signed [WIDE_REL_W-1:0] hit_time;
  logic [MAX_CLUSTERS-1:0] match;
  logic [MAX_CLUSTERS-1:0] short_match;
  reach_t compare_reach;
  offset_t compare_time_down;
  offset_t compare_time_up;
  cover_t cover_next[MAX_CLUSTERS];
  cover_t terms[MAX_CLUSTERS];
  cover_t pair_next;
  cover_t pair;
  logic [MAX_CLUSTERS-1:0] short_next;
  logic [MAX_CLUSTERS-1:0] short_cover;
  logic [MAX_CLUSTERS-1:0] changed_hot;
  logic changed_opened;
  logic changed_peak;
  logic [MAX_CLUSTERS-1:0] take_hot;
  logic take_peak;
  logic [MAX_CLUSTERS-1:0] peak_raised;
  logic [MAX_CLUSTERS-1:0] free_mask;
  logic [MAX_CLUSTERS-1:0] join_hot;
  logic [MAX_CLUSTERS-1:0] open_hot;
  logic take_hit;
  logic absorbed;
  logic opens;

  // Closing
  logic [CLUSTER_W-1:0] close_slot;
  cluster_t closing;
  logic close_step;
  logic park;
  logic signed [WIDE_REL_W-1:0] carry_edge;
  offset_t reach_edge;
  logic [MAX_CLUSTERS-1:0] peak_early;
  logic queue_room;
  logic queue_full;
  cand_t closing_cand;
  logic [INDEX_W-1:0] close_base;
  logic push;
  logic [MAX_CLUSTERS-1:0] dm_passed;
  logic write_valid;
  logic [QUEUE_W-1:0] write_addr;
  logic [QUEUE_W-1:0] written_slot;
  cluster_t written;
  logic [INDEX_W-1:0] written_base;
  logic [INDEX_HIGH_W-1:0] written_high_up;
  logic [INDEX_HIGH_W-1:0] written_high_down;
  logic [INDEX_SPLIT:0] peak_low;
  logic [INDEX_HIGH_W-1:0] peak_high;
  logic written_restart;

  // Candidate queue and release
  logic [QUEUE_W-1:0] wr_ptr;
  logic [QUEUE_W:0] queue_level;
  release_t pending;
  logic pending_valid;
  logic hand_over;
  logic skip;
  logic storm;

  // Hold one record in each of the compare and scan stages
  assign advance = pre_valid && (!in_valid || consume);
  assign hit_in.ready = rst_n && (!pre_valid || advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      in_valid  <= 1'b0;
    end else begin
      if (hit_in.ready) pre_valid <= hit_in.valid;
      if (advance) in_valid <= 1'b1;
      else if (consume) in_valid <= 1'b0;
    end
  end

  // Form the bounds and the window of the arriving hit
  assign arriving_time = WINDOW_W'(hit_in.hit.time_offset);
  assign arriving_width = WINDOW_W'(1) << hit_in.hit.width_code;
  assign arriving_base = arriving_time - WINDOW_W'(hit_in.hit.sweep);
  assign delta_t = WINDOW_W'(cfg.clu_delta_t);

  always_ff @(posedge clk) begin
    if (hit_in.valid && hit_in.ready) begin
      pre_hit <= hit_in.hit;
      pre_reach.dm_down <= WIDE_DM_W'(hit_in.hit.dm) - WIDE_DM_W'(cfg.clu_delta_dm);
      pre_reach.dm_up <= WIDE_DM_W'(hit_in.hit.dm) + WIDE_DM_W'(cfg.clu_delta_dm);
      pre_reach.sweep.own_late <= arriving_time - delta_t - arriving_width;
      pre_reach.sweep.own_early <= arriving_time + delta_t + arriving_width;
      pre_reach.sweep.own_late_base <= arriving_base - delta_t - arriving_width;
      pre_reach.sweep.own_early_base <= arriving_base + delta_t + arriving_width;
      pre_reach.sweep.late <= arriving_time - delta_t;
      pre_reach.sweep.early <= arriving_time + delta_t;
      pre_reach.sweep.late_base <= arriving_base - delta_t;
      pre_reach.sweep.early_base <= arriving_base + delta_t;
      pre_time_down <= arriving_time - delta_t;
      pre_time_up <= arriving_time + delta_t;
      pre_window.peak <= arriving_time;
      pre_window.peak_up <= arriving_time + arriving_width;
      pre_window.peak_down <= arriving_time - arriving_width;
      pre_window.base <= arriving_base;
      pre_window.base_up <= arriving_base + arriving_width;
      pre_window.base_down <= arriving_base - arriving_width;
    end
    if (advance) begin
      in_hit <= pre_hit;
      in_reach <= pre_reach;
      in_time_down <= pre_time_down;
      in_time_up <= pre_time_up;
      in_window <= pre_window;
    end
    carry_edge <= WIDE_REL_W'(BLOCK_SPECTRA) - WIDE_REL_W'(cfg.clu_delta_t);
    reach_edge <= WINDOW_W'(BLOCK_SPECTRA) - delta_t;
  end

  // Compare the hit with every open cluster and the short list
  assign hit_dm = WIDE_DM_W'(in_hit.dm);
  assign hit_time = WIDE_REL_W'(in_hit.time_offset);
  assign free_mask = ~open_mask & ~parked_mask;

  // Compare the next record, or after a block start the scanned one again, because the start
  // moves every cluster and the short list one block back
  assign refresh = stale && state != ST_START;
  assign compare_reach = stale ? in_reach : pre_reach;
  assign compare_time_down = stale ? in_time_down : pre_time_down;
  assign compare_time_up = stale ? in_time_up : pre_time_up;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      cover_next[k].dm_low = dm_above(cluster[k].range.dm_low, compare_reach.dm_up);
      cover_next[k].dm_high = dm_below(cluster[k].range.dm_high, compare_reach.dm_down);
      cover_next[k].near_low = cluster[k].range.time_low <= EARLY_W'(compare_time_up);
      cover_next[k].near_high = offset_t'(cluster[k].range.time_high) >= compare_time_down;
      cover_next[k].window = within_sweep(cluster[k].window, compare_reach.sweep);

      // The time range of an entry lies before the block, so its low end always holds
      short_next[k] = short_valid[k] && dm_above(short_list[k].dm_low, compare_reach.dm_up) &&
          dm_below(short_list[k].dm_high, compare_reach.dm_down) &&
          (short_list[k].time_high >= compare_time_down ||
           within_sweep(short_list[k].window, compare_reach.sweep));
    end
  end

  // Compare the next record with the scanned hit as a cluster of its own
  always_comb begin
    pair_next.dm_low = dm_above(in_hit.dm, pre_reach.dm_up);
    pair_next.dm_high = dm_below(in_hit.dm, pre_reach.dm_down);
    pair_next.near_low = in_window.peak <= pre_time_up;
    pair_next.near_high = in_window.peak >= pre_time_down;
    pair_next.window = within_sweep(in_window, pre_reach.sweep);
  end

  always_ff @(posedge clk) begin
    if (advance || refresh) begin
      terms <= cover_next;
      short_cover <= short_next;
      pair <= pair_next;
    end
  end

  // Note the cluster that the scanned hit changes as the next record moves up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= 1'b0;
      changed_hot <= '0;
      changed_opened <= 1'b0;
      changed_peak <= 1'b0;
    end else begin
      if (state == ST_START) stale <= 1'b1;
      else if (refresh) stale <= 1'b0;
      if (refresh || advance) begin
        changed_hot <= advance && take_hit ? take_hot : '0;
        changed_opened <= opens;
        changed_peak <= take_peak;
      end
    end
  end

  // Judge the cluster changed by the hit before from the terms of both, which holds because a
  // cluster's ranges only widen and its window is that of the old peak or of that hit
  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      cover_t joined;
      joined.dm_low = terms[k].dm_low || pair.dm_low;
      joined.dm_high = terms[k].dm_high || pair.dm_high;
      joined.near_low = terms[k].near_low || pair.near_low;
      joined.near_high = terms[k].near_high || pair.near_high;
      joined.window = changed_peak ? pair.window : terms[k].window;
      if (!changed_hot[k]) match[k] = open_mask[k] && covered(terms[k]);
      else if (changed_opened) match[k] = open_mask[k] && covered(pair);
      else match[k] = open_mask[k] && covered(joined);
    end
  end

  assign short_match = short_cover;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      peak_raised[k] = in_hit.snr > cluster[k].peak_snr;
      dm_passed[k] = in_reach.dm_down > signed'(WIDE_DM_W'({1'b0, cluster[k].range.dm_high}));
      reaching_end[k] = short_list[k].reach >= reach_edge;
      peak_early[k] = cluster[k].peak_time[REL_W-1];
    end
  end

  assign join_hot = first(match);
  assign open_hot = first(free_mask);
  assign take_hit = state == ST_IDLE && in_valid && scan_open && !stale && in_hit.kind == HIT_HIT;
  assign take_hot = opens ? open_hot : join_hot;
  assign take_peak = opens || (join_hot & peak_raised) != '0;
  assign absorbed = take_hit && match == '0 && short_match != '0;
  assign opens = take_hit && match == '0 && short_match == '0;
  assign consume = take_hit || (state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_DM_END) ||
      state == ST_RELEASE;

  // Pick the next cluster to close
  assign close_slot = lowest(close_mask);
  assign closing = cluster[close_slot];
  assign park = close_mode != CLOSE_RESTART && !peak_early[close_slot] &&
      WIDE_REL_W'(closing.range.time_high) >= carry_edge;
  assign queue_full = queue_level == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign queue_room = !queue_full || block_queued == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign close_step = state == ST_CLOSE && close_mask != '0 && (park || queue_room);
  assign push = close_step && !park && block_queued != (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign close_base = close_mode == CLOSE_RESTART ? previous_index : current_index;

  // Hold the closing cluster for a cycle and write its record and short-list entry from the
  // copy. The queue is read no earlier than two cycles after the last push of a block, and the
  // short list is rotated no earlier than three, so both writes may trail the push.
  always_ff @(posedge clk) begin
    if (!rst_n) write_valid <= 1'b0;
    else write_valid <= push;
  end

  always_ff @(posedge clk) begin
    if (push) begin
      written <= closing;
      written_base <= close_base;
      written_high_up <= step_up(close_base[INDEX_W-1:INDEX_SPLIT]);
      written_high_down <= step_down(close_base[INDEX_W-1:INDEX_SPLIT]);
      written_restart <= close_mode == CLOSE_RESTART;
      write_addr <= wr_ptr;
      written_slot <= block_queued[QUEUE_W-1:0];
    end
  end

  // Add the peak time to the low part of the base and pick the high part by the carry and sign
  assign peak_low = {1'b0, written_base[INDEX_SPLIT-1:0]} + {1'b0, INDEX_SPLIT'(written.peak_time)};

  always_comb begin
    peak_high = written_base[INDEX_W-1:INDEX_SPLIT];
    if (peak_low[INDEX_SPLIT] && !written.peak_time[REL_W-1]) peak_high = written_high_up;
    if (!peak_low[INDEX_SPLIT] && written.peak_time[REL_W-1]) peak_high = written_high_down;
  end

  always_comb begin
    closing_cand = '0;
    closing_cand.peak_index = {peak_high, peak_low[INDEX_SPLIT-1:0]};
    closing_cand.dm = written.peak_dm;
    closing_cand.width_code = written.peak_code;
    closing_cand.snr = written.peak_snr;
    closing_cand.flags[CAND_FLAG_CARRIED] = written.carried || written_restart;
    closing_cand.flags[CAND_FLAG_FAULT] = written.fault;
    closing_cand.hits = written.hits;
    closing_cand.dm_low = written.range.dm_low;
    closing_cand.dm_high = written.range.dm_high;
    closing_cand.time_low = offset(written.range.time_low, written.peak_time);
    closing_cand.time_high = offset(EARLY_W'(written.range.time_high), written.peak_time);
  end

  // Step through records
  assign contiguous = have_previous && in_hit.block_index == next_index;

  // Queue the carried clusters instead of opening them again after a stream start or a flush
  assign reopen = contiguous && !in_hit.flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      close_mode <= CLOSE_DM_END;
      close_mask <= '0;
      scan_open <= 1'b0;
      have_previous <= 1'b0;
      pending_valid <= 1'b0;
    end else begin
      if (hand_over) pending_valid <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (in_valid && !scan_open) begin
            state <= ST_START;
          end else if (in_valid && in_hit.kind == HIT_DM_END) begin
            close_mask <= open_mask & dm_passed;
            close_mode <= CLOSE_DM_END;
            state <= ST_CLOSE;
          end else if (in_valid && in_hit.kind == HIT_BLOCK_END) begin
            close_mask <= open_mask;
            close_mode <= CLOSE_BLOCK_END;
            state <= ST_CLOSE;
          end
        end
        ST_START: begin
          scan_open <= 1'b1;
          if (reopen) begin
            state <= ST_IDLE;
          end else begin
            close_mask <= parked_mask;
            close_mode <= CLOSE_RESTART;
            state <= ST_CLOSE;
          end
        end
        ST_CLOSE: begin
          if (close_step) close_mask[close_slot] <= 1'b0;
          if (close_mask == '0) begin
            if (close_mode == CLOSE_BLOCK_END) state <= ST_KEEP;
            else state <= ST_IDLE;
          end
        end
        ST_KEEP: begin
          if (block_done) begin
            pending_valid <= 1'b1;
            state <= ST_RELEASE;
          end
        end
        ST_RELEASE: begin
          scan_open <= 1'b0;
          have_previous <= 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Add the block length in two halves. The low half is formed from the index a cycle ahead,
  // which holds because the release comes at least three cycles after the start.
  always_ff @(posedge clk) begin
    if (state == ST_START) current_index <= in_hit.block_index;
    next_low <= {1'b0, current_index[INDEX_W/2-1:0]} + (INDEX_W / 2 + 1)'(BLOCK_SPECTRA);
    if (state == ST_RELEASE) begin
      previous_index <= current_index;
      next_index <= {
        current_index[INDEX_W-1:INDEX_W/2] + (INDEX_W / 2)'(next_low[INDEX_W/2]),
        next_low[INDEX_W/2-1:0]
      };
    end
  end

  // Find the storm events of a DM trial besides opened clusters: a run of hits split at RUN_SPAN
  // samples, and a narrow hit more than DELTA_T after the previous narrow hit. Hits that continue
  // a carried cluster or the short list began in an earlier block and are not counted.
  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) carried_mask[k] = cluster[k].carried;
  end

  assign continues = absorbed || (join_hot & carried_mask) != '0;
  assign run_gap = in_hit.time_offset - run_last;
  assign run_length = in_hit.time_offset - run_first;
  assign run_break = !trial_seen || run_gap > BLOCK_W'(cfg.clu_delta_t);
  assign run_split = !run_break && run_length >= BLOCK_W'(RUN_SPAN);
  assign narrow = in_hit.width_code <= WIDTH_CODE_W'(NARROW_CODE);
  assign narrow_gap = in_hit.time_offset - narrow_last;
  assign narrow_break = narrow && narrow_seen && narrow_gap > BLOCK_W'(cfg.clu_delta_t);
  assign new_event = run_split || narrow_break;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_seen  <= 1'b0;
      narrow_seen <= 1'b0;
    end else if (state == ST_START || (state == ST_IDLE && in_valid && in_hit.kind != HIT_HIT)) begin
      trial_seen  <= 1'b0;
      narrow_seen <= 1'b0;
    end else if (take_hit) begin
      trial_seen <= 1'b1;
      if (narrow) narrow_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_hit) begin
      run_last <= in_hit.time_offset;
      if (run_break || run_split) run_first <= in_hit.time_offset;
      if (narrow) narrow_last <= in_hit.time_offset;
    end
  end

  // Count the block's hits, events and queued candidates
  assign storm = block_events > BLOCK_HITS_W'(cfg.storm_limit);
  assign block_vetoed = storm || block_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_hits <= '0;
      block_events <= '0;
      block_overflow <= 1'b0;
      block_fault <= 1'b0;
      block_queued <= '0;
    end else if (state == ST_START) begin
      block_hits <= '0;
      block_events <= '0;
      block_overflow <= 1'b0;
      block_fault <= 1'b0;
      block_queued <= '0;
    end else begin
      if (take_hit && block_hits != '1) block_hits <= block_hits + 1'b1;
      if ((opens || (take_hit && new_event && !continues)) && block_events != '1) begin
        block_events <= block_events + 1'b1;
      end
      if (opens && free_mask == '0) block_overflow <= 1'b1;
      if (close_step && !park && block_queued == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH)) begin
        block_overflow <= 1'b1;
      end
      if (push) block_queued <= block_queued + 1'b1;
      if (state == ST_IDLE && in_valid && scan_open) block_fault <= block_fault || in_hit.fault;
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      pending.count <= block_queued;
      pending.storm <= storm;
      pending.overflow <= block_overflow;
      pending.fault <= block_fault;
      pending.index <= current_index;
      pending.hits <= block_hits;
    end
  end

  // Follow the queued clusters in the next short list with the entries whose range reaches the
  // block end, one per cycle in list order, and then with the clusters that a vetoed block would
  // carry, in slot order
  assign keep_source = lowest(keep_mask);
  assign drop_source = lowest(drop_mask);
  assign keep_done = (keep_mask == '0 && drop_mask == '0) ||
      keep_slot == (QUEUE_W + 1)'(MAX_CLUSTERS);
  assign keep_write = state == ST_KEEP && !keep_done && keep_mask != '0;
  assign drop_write = state == ST_KEEP && !keep_done && keep_mask == '0;
  assign block_done = state == ST_KEEP && keep_done && !pending_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_mask <= '0;
      drop_mask <= '0;
      keep_slot <= '0;
    end else if (state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_BLOCK_END) begin
      keep_mask <= short_valid & reaching_end & ~short_vetoed;
      drop_mask <= block_vetoed ? parked_mask : '0;
      keep_slot <= block_queued;
    end else if (keep_write) begin
      keep_mask[keep_source] <= 1'b0;
      keep_slot <= keep_slot + 1'b1;
    end else if (drop_write) begin
      drop_mask[drop_source] <= 1'b0;
      keep_slot <= keep_slot + 1'b1;
    end
  end

  // Update the clusters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_mask   <= '0;
      parked_mask <= '0;
    end else if (state == ST_START && reopen) begin
      open_mask   <= open_mask | parked_mask;
      parked_mask <= '0;
    end else if (close_step) begin
      open_mask[close_slot]   <= 1'b0;
      parked_mask[close_slot] <= park;
    end else if (block_done && block_vetoed) begin
      parked_mask <= '0;
    end else if (opens) begin
      open_mask <= open_mask | open_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_START && reopen) begin
      for (int k = 0; k < MAX_CLUSTERS; k++) begin
        if (parked_mask[k]) begin
          cluster[k].carried <= 1'b1;
          cluster[k].range.time_low <= earlier(cluster[k].range.time_low);
          cluster[k].range.time_high <= cluster[k].range.time_high - REL_W'(BLOCK_SPECTRA);
          cluster[k].peak_time <= cluster[k].peak_time - REL_W'(BLOCK_SPECTRA);
          cluster[k].window <= shifted(cluster[k].window);
        end
      end
    end else if (take_hit) begin
      // Update the joined or opened cluster from compares made for every slot
      for (int k = 0; k < MAX_CLUSTERS; k++) begin
        if (join_hot[k]) begin
          if (hit_dm < WIDE_DM_W'(cluster[k].range.dm_low)) cluster[k].range.dm_low <= in_hit.dm;
          if (hit_dm > WIDE_DM_W'(cluster[k].range.dm_high)) begin
            cluster[k].range.dm_high <= in_hit.dm;
            cluster[k].sweep_high <= in_hit.sweep;
          end
          if (EARLY_W'(hit_time) < cluster[k].range.time_low) begin
            cluster[k].range.time_low <= EARLY_W'(hit_time);
          end
          if (hit_time > WIDE_REL_W'(cluster[k].range.time_high)) begin
            cluster[k].range.time_high <= REL_W'(hit_time);
          end
          if (cluster[k].hits != '1) cluster[k].hits <= cluster[k].hits + 1'b1;
          if (in_hit.fault) cluster[k].fault <= 1'b1;
          if (peak_raised[k]) begin
            cluster[k].peak_dm <= in_hit.dm;
            cluster[k].peak_time <= REL_W'(hit_time);
            cluster[k].peak_code <= in_hit.width_code;
            cluster[k].peak_snr <= in_hit.snr;
            cluster[k].peak_sweep <= in_hit.sweep;
            cluster[k].window <= in_window;
          end
        end else if (match == '0 && short_match == '0 && open_hot[k]) begin
          cluster[k].range.dm_low <= in_hit.dm;
          cluster[k].range.dm_high <= in_hit.dm;
          cluster[k].range.time_low <= EARLY_W'(hit_time);
          cluster[k].range.time_high <= REL_W'(hit_time);
          cluster[k].carried <= 1'b0;
          cluster[k].fault <= in_hit.fault;
          cluster[k].hits <= HITS_W'(1);
          cluster[k].peak_dm <= in_hit.dm;
          cluster[k].peak_time <= REL_W'(hit_time);
          cluster[k].peak_code <= in_hit.width_code;
          cluster[k].peak_snr <= in_hit.snr;
          cluster[k].peak_sweep <= in_hit.sweep;
          cluster[k].sweep_high <= in_hit.sweep;
          cluster[k].window <= in_window;
        end
      end
    end
  end

  // Rotate the short lists at the start of a scan. Clusters queued at the start of a scan that
  // starts the stream are left out, because their times are those of another stream.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_valid  <= '0;
      short_vetoed <= '0;
      next_valid   <= '0;
      next_vetoed  <= '0;
    end else if (state == ST_START) begin
      short_valid  <= contiguous ? next_valid : '0;
      short_vetoed <= next_vetoed;
      next_valid   <= '0;
      next_vetoed  <= '0;
    end else begin
      if (push && (close_mode != CLOSE_RESTART || contiguous)) begin
        next_valid[block_queued[QUEUE_W-1:0]] <= 1'b1;
      end
      if (keep_write || drop_write) next_valid[keep_slot[QUEUE_W-1:0]] <= 1'b1;
      if (state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_BLOCK_END) begin
        for (int k = 0; k < MAX_CLUSTERS; k++) begin
          next_vetoed[k] <= block_vetoed && (QUEUE_W + 1)'(k) < block_queued;
        end
      end
      if (drop_write) next_vetoed[keep_slot[QUEUE_W-1:0]] <= 1'b1;
    end
  end

  // Form the entry of a queued cluster with its reach, one block later for a cluster queued at
  // the start of a flushed block, whose times are still those of the block before
  always_comb begin
    logic signed [SWEEP_W:0] rise;
    written_entry.dm_low = written.range.dm_low;
    written_entry.dm_high = written.range.dm_high;
    written_entry.window = written_restart ? shifted(written.window) : written.window;
    written_entry.time_high = offset_t'(written.range.time_high);
    if (written_restart) written_entry.time_high -= WINDOW_W'(BLOCK_SPECTRA);
    rise = (SWEEP_W + 1)'(written.sweep_high) - (SWEEP_W + 1)'(written.peak_sweep);
    if (rise < 0) rise = '0;
    written_entry.reach = written_entry.window.peak + WINDOW_W'(rise) + WINDOW_W'(MAX_WIDTH);
  end

  // Hold the next short list as two arrays, each small enough to stay in flops
  always_ff @(posedge clk) begin
    if (state == ST_START) begin
      for (int k = 0; k < MAX_CLUSTERS; k++) begin
        short_list[k].dm_low <= next_span[k].dm_low;
        short_list[k].dm_high <= next_span[k].dm_high;
        short_list[k].window <= shifted(next_window[k]);
        short_list[k].time_high <= next_span[k].time_high - WINDOW_W'(BLOCK_SPECTRA);
        short_list[k].reach <= next_span[k].reach - WINDOW_W'(BLOCK_SPECTRA);
      end
    end
    if (write_valid) begin
      next_window[written_slot] <= written_entry.window;
      next_span[written_slot].dm_low <= written_entry.dm_low;
      next_span[written_slot].dm_high <= written_entry.dm_high;
      next_span[written_slot].time_high <= written_entry.time_high;
      next_span[written_slot].reach <= written_entry.reach;
    end
    if (keep_write) begin
      next_window[keep_slot[QUEUE_W-1:0]] <= short_list[keep_source].window;
      next_span[keep_slot[QUEUE_W-1:0]].dm_low <= short_list[keep_source].dm_low;
      next_span[keep_slot[QUEUE_W-1:0]].dm_high <= short_list[keep_source].dm_high;
      next_span[keep_slot[QUEUE_W-1:0]].time_high <= short_list[keep_source].time_high;
      next_span[keep_slot[QUEUE_W-1:0]].reach <= short_list[keep_source].reach;
    end
    if (drop_write) begin
      next_window[keep_slot[QUEUE_W-1:0]] <= cluster[drop_source].window;
      next_span[keep_slot[QUEUE_W-1:0]].dm_low <= cluster[drop_source].range.dm_low;
      next_span[keep_slot[QUEUE_W-1:0]].dm_high <= cluster[drop_source].range.dm_high;
      next_span[keep_slot[QUEUE_W-1:0]].time_high <= offset_t'(cluster[drop_source].range.time_high);
      // Entries of a vetoed block are not kept by their reach, which is left unset
      next_span[keep_slot[QUEUE_W-1:0]].reach <= cluster[drop_source].window.peak;
    end
  end

  // Candidate queue and release
  chl_clu_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .write_valid(write_valid),
      .write_addr(write_addr),
      .write_cand(closing_cand),
      .pending_valid(pending_valid),
      .pending_count(pending.count),
      .pending_storm(pending.storm),
      .pending_overflow(pending.overflow),
      .pending_fault(pending.fault),
      .pending_index(pending.index),
      .pending_hits(pending.hits),
      .hand_over(hand_over),
      .wr_ptr(wr_ptr),
      .queue_level(queue_level),
      .skip(skip),
      .cand_out(cand_out),
      .release_block(release_block)
  );

  // Count absorbed hits and vetoes a cycle late, so the hit compare stays off the counter inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[int'(EV_ABSORBED)] <= absorbed;
      events[int'(EV_VETO)] <= skip;
    end
  end

endmodule

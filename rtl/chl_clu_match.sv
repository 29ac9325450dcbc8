// Hit compare of clustering

module chl_clu_match
  import chl_pkg::*;
  import chl_clu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] delta_t,
    input logic [7:0] delta_dm,
    input offset_t span_end,
    input logic span_absorbing,
    chl_hit_if.sink hit_in,
    chl_clu_cluster_if.view clusters,
    chl_clu_short_if.view short_list,
    chl_clu_scan_if.compare scan
);

  logic pre_valid;
  hit_t pre_hit;
  logic pre_short;
  reach_t pre_reach;
  window_t pre_window;
  logic advance;
  logic refresh;
  logic in_valid;
  hit_t in_hit;
  logic in_short;
  reach_t in_reach;
  window_t in_window;
  hit_t arriving;
  offset_t arriving_time;
  offset_t arriving_width;
  offset_t arriving_base;
  offset_t delta_time;
  offset_t delta_width;

  reach_t compare_reach;
  offset_t compare_base_down;
  logic compare_short;
  cover_t cover_next[MAX_CLUSTERS];
  cover_t terms[MAX_CLUSTERS];
  cover_t current[MAX_CLUSTERS];
  cover_t pair_next;
  cover_t pair;
  logic [MAX_CLUSTERS-1:0] short_next;
  logic [MAX_CLUSTERS-1:0] short_cover;
  logic span_next;
  logic span_cover;
  logic stale;
  logic [MAX_CLUSTERS-1:0] changed_hot;
  logic changed_opened;
  logic changed_peak;

  // Hold one record in each of the compare and scan stages
  assign advance = pre_valid && (!in_valid || scan.consume);
  assign hit_in.ready = rst_n && (!pre_valid || advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      in_valid  <= 1'b0;
    end else begin
      if (hit_in.ready) pre_valid <= hit_in.valid;
      if (advance) in_valid <= 1'b1;
      else if (scan.consume) in_valid <= 1'b0;
    end
  end

  // Count tier times from the pass's first tier sample, past the lead-in of the boxcar search
  always_comb begin
    arriving = hit_in.hit;
    if (hit_in.hit.tier != '0) begin
      arriving.time_offset = hit_in.hit.time_offset - BLOCK_W'(LEAD_SAMPLES);
    end
  end

  // Form the bounds and the window of the arriving hit
  assign arriving_time = WINDOW_W'(arriving.time_offset);
  assign arriving_width = WINDOW_W'(1) << hit_in.hit.width_code;
  assign arriving_base = arriving_time - WINDOW_W'(hit_in.hit.sweep);
  assign delta_time = WINDOW_W'(delta_t);

  // Add the width to DELTA_T beside the time, so that each widened bound takes one add after it
  assign delta_width = delta_time + arriving_width;

  always_ff @(posedge clk) begin
    if (hit_in.valid && hit_in.ready) begin
      pre_hit <= arriving;
      pre_short <= hit_in.hit.sweep < SWEEP_W'(SPAN_SWEEP);
      pre_reach.dm_down <= WIDE_DM_W'(hit_in.hit.dm) - WIDE_DM_W'(delta_dm);
      pre_reach.dm_up <= WIDE_DM_W'(hit_in.hit.dm) + WIDE_DM_W'(delta_dm);
      pre_reach.sweep.own_late <= arriving_time - delta_width;
      pre_reach.sweep.own_early <= arriving_time + delta_width;
      pre_reach.sweep.own_late_base <= arriving_base - delta_width;
      pre_reach.sweep.own_early_base <= arriving_base + delta_width;
      pre_reach.sweep.late <= arriving_time - delta_time;
      pre_reach.sweep.early <= arriving_time + delta_time;
      pre_reach.sweep.late_base <= arriving_base - delta_time;
      pre_reach.sweep.early_base <= arriving_base + delta_time;
      pre_window.peak <= arriving_time;
      pre_window.peak_up <= arriving_time + arriving_width;
      pre_window.peak_down <= arriving_time - arriving_width;
      pre_window.base <= arriving_base;
      pre_window.base_up <= arriving_base + arriving_width;
      pre_window.base_down <= arriving_base - arriving_width;
    end
    if (advance) begin
      in_hit <= pre_hit;
      in_short <= pre_short;
      in_reach <= pre_reach;
      in_window <= pre_window;
    end
  end

  // Compare the next record, or after a block start the scanned one again, because the start
  // moves every cluster, the short list and the veto span one block back
  assign refresh = stale && !scan.block_start;
  assign compare_reach = stale ? in_reach : pre_reach;
  assign compare_base_down = stale ? in_window.base_down : pre_window.base_down;
  assign compare_short = stale ? in_short : pre_short;

  // Test the veto span on the base of the hit's boxcar, i - S(d) - w, which lies before E exactly
  // when the boxcar holds a vetoed spectrum. A trial with a short sweep absorbs past the two
  // absorbing blocks, because its plateau rises faster than statistics one block late can follow.
  // Without a storm veto in the stream the span end stays at the floor, below every base.
  assign span_next = (span_absorbing || compare_short) && compare_base_down < span_end;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      cover_next[k].dm_low = dm_above(clusters.cluster[k].range.dm_low, compare_reach.dm_up);
      cover_next[k].dm_high = dm_below(clusters.cluster[k].range.dm_high, compare_reach.dm_down);
      cover_next[k].near_low =
          clusters.cluster[k].range.time_low <= EARLY_W'(compare_reach.sweep.early);
      cover_next[k].near_high =
          offset_t'(clusters.cluster[k].range.time_high) >= compare_reach.sweep.late;
      cover_next[k].window = within_sweep(clusters.cluster[k].window, compare_reach.sweep);

      // The time range of an entry lies before the block, so its low end always holds
      short_next[k] = short_list.valid[k] &&
          dm_above(short_list.entry[k].dm_low, compare_reach.dm_up) &&
          dm_below(short_list.entry[k].dm_high, compare_reach.dm_down) &&
          (short_list.entry[k].time_high >= compare_reach.sweep.late ||
           within_sweep(short_list.entry[k].window, compare_reach.sweep));
    end
  end

  // Compare the next record with the scanned hit as a cluster of its own
  always_comb begin
    pair_next.dm_low = dm_above(in_hit.dm, pre_reach.dm_up);
    pair_next.dm_high = dm_below(in_hit.dm, pre_reach.dm_down);
    pair_next.near_low = in_window.peak <= pre_reach.sweep.early;
    pair_next.near_high = in_window.peak >= pre_reach.sweep.late;
    pair_next.window = within_sweep(in_window, pre_reach.sweep);
  end

  always_ff @(posedge clk) begin
    if (advance || refresh) begin
      terms <= cover_next;
      short_cover <= short_next;
      pair <= pair_next;
      span_cover <= span_next;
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
      if (scan.block_start) stale <= 1'b1;
      else if (refresh) stale <= 1'b0;
      if (refresh || advance) begin
        changed_hot <= advance && scan.take_hit ? scan.take_hot : '0;
        changed_opened <= scan.opens;
        changed_peak <= scan.take_peak;
      end
    end
  end

  // Judge the cluster changed by the hit before from the terms of both, which holds because a
  // cluster's ranges only widen and its window is that of the old peak or of that hit. The DM
  // term tells a DM_END record which clusters it has passed.
  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      cover_t joined;
      joined.dm_low = terms[k].dm_low || pair.dm_low;
      joined.dm_high = terms[k].dm_high || pair.dm_high;
      joined.near_low = terms[k].near_low || pair.near_low;
      joined.near_high = terms[k].near_high || pair.near_high;
      joined.window = changed_peak ? pair.window : terms[k].window;
      if (!changed_hot[k]) current[k] = terms[k];
      else if (changed_opened) current[k] = pair;
      else current[k] = joined;
      scan.match[k] = clusters.open_mask[k] && covered(current[k]);
      scan.dm_passed[k] = !current[k].dm_high;
    end
  end

  assign scan.valid = in_valid;
  assign scan.hit = in_hit;
  assign scan.window = in_window;
  assign scan.stale = stale;
  assign scan.short_match = short_cover;
  assign scan.span = span_cover;

endmodule

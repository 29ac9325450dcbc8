// Clustering checker

module chl_clu_chk
  import chl_pkg::*;
  import chl_clu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit,
    input logic cand_valid,
    input logic cand_ready,
    input cand_t cand,
    input state_e state,
    input logic [MAX_CLUSTERS-1:0] open_mask,
    input logic [MAX_CLUSTERS-1:0] parked_mask,
    input logic close_step,
    input logic park,
    input logic closing_peak_early,
    input logic keep_write,
    input logic [QUEUE_W:0] keep_slot,
    input logic block_done,
    input logic block_vetoed,
    input logic drop_write,
    input logic [QUEUE_W:0] queue_level,
    input logic [QUEUE_W:0] block_queued,
    input logic push,
    input logic write_valid,
    input logic [QUEUE_W-1:0] write_addr,
    input logic [INDEX_W-1:0] written_base,
    input logic [INDEX_W-1:INDEX_SPLIT] written_high_up,
    input logic [INDEX_W-1:INDEX_SPLIT] written_high_down,
    input logic rd_en,
    input logic [QUEUE_W-1:0] rd_ptr,
    input logic have_previous,
    input logic [INDEX_W-1:0] previous_index,
    input logic [INDEX_W-1:0] next_index,
    input logic pop,
    input logic skip,
    input logic [QUEUE_W:0] skip_count,
    input logic release_block,
    input logic [BLOCK_HITS_W-1:0] block_hits,
    input logic [BLOCK_HITS_W-1:0] block_events,
    input logic opens,
    input logic absorbed,
    input logic [MAX_CLUSTERS-1:0] short_valid,
    input logic [MAX_CLUSTERS-1:0] short_vetoed,
    input logic [MAX_CLUSTERS-1:0] keep_mask,
    input entry_t short_list[MAX_CLUSTERS],
    input cluster_t clusters[MAX_CLUSTERS],
    input logic take_hit,
    input logic scan_valid,
    input logic scan_stale,
    input hit_t scanned,
    input logic [MAX_CLUSTERS-1:0] match,
    input logic [MAX_CLUSTERS-1:0] dm_passed,
    input logic [7:0] delta_t,
    input logic [7:0] delta_dm,
    input logic [TIER_W-1:0] pass_tier,
    input logic [BLOCK_W:0] pass_length,
    input logic [TIER_W-1:0] live_tier,
    input logic [CLUSTER_W:0] swap_count,
    input logic [CLUSTER_W-1:0] swap_slot,
    input logic [MAX_CLUSTERS-1:0] swap_hot,
    input logic [MAX_CLUSTERS-1:0] pick_mask,
    input logic held_write,
    input logic reopen,
    input logic reopen_start,
    input logic load_kept,
    input logic [MAX_CLUSTERS-1:0] next_valid,
    input logic [MAX_CLUSTERS-1:0] next_vetoed,
    input logic [NUM_TIERS-1:0] context_valid,
    input logic [TIER_W-1:0] release_tier
);

  logic [MAX_CLUSTERS-1:0] peak_early;
  logic [MAX_CLUSTERS-1:0] carried_mask;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      peak_early[k]   = clusters[k].peak_time[REL_W-1];
      carried_mask[k] = clusters[k].carried;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Hit stream from the search
  hit_held :
  assert property (hit_valid && !hit_ready |=> hit_valid && $stable(hit));

  // Candidate stream
  cand_held :
  assert property (cand_valid && !cand_ready |=> cand_valid && $stable(cand));

  cand_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !cand_valid);

  // Candidate queue
  queue_no_overflow :
  assert property (push |-> queue_level < (QUEUE_W + 1)'(CAND_QUEUE_DEPTH));

  queue_no_underflow :
  assert property (pop |-> queue_level != '0);

  skip_no_underflow :
  assert property (skip |-> queue_level >= skip_count);

  queue_bound :
  assert property (queue_level <= (QUEUE_W + 1)'(CAND_QUEUE_DEPTH));

  // The record write trails its push by a cycle and never meets a read of its slot
  write_after_push :
  assert property (push |=> write_valid);

  written_neighbours :
  assert property (write_valid |-> written_high_up == written_base[INDEX_W-1:INDEX_SPLIT] + 1'b1 &&
                   written_high_down == written_base[INDEX_W-1:INDEX_SPLIT] - 1'b1);

  write_not_rotated :
  assert property (write_valid |-> state != ST_START);

  write_not_read :
  assert property (write_valid && rd_en |-> rd_ptr != write_addr);

  block_queue_bound :
  assert property (block_queued <= (QUEUE_W + 1)'(CAND_QUEUE_DEPTH));

  // Block order
  next_index_copy :
  assert property (have_previous |-> next_index == previous_index + INDEX_W'(BLOCK_SPECTRA));

  // Cluster slots
  open_or_parked :
  assert property ((open_mask & parked_mask) == '0);

  // A cluster is parked only with its peak in the block just scanned, and nothing is open once a
  // scan has ended, so a cluster leaves in the block after the one that holds its peak
  carried_with_peak :
  assert property (close_step && park |-> !closing_peak_early);

  scan_end_empty :
  assert property (state == ST_RELEASE |-> open_mask == '0);

  // Short-list entries kept over the block end follow the queued ones
  keep_in_walk :
  assert property (keep_write |-> state == ST_KEEP);

  keep_within_list :
  assert property (keep_write |-> keep_slot >= block_queued && keep_slot < (QUEUE_W + 1)'(MAX_CLUSTERS));

  keep_not_with_write :
  assert property (!((keep_write || drop_write) && write_valid));

  drop_after_keep :
  assert property (drop_write |-> !keep_write && state == ST_KEEP);

  // A vetoed block carries nothing into the next
  vetoed_carries_nothing :
  assert property (block_done && block_vetoed |=> parked_mask == '0);

  keep_before_release :
  assert property (block_done |-> !keep_write);

  release_pulse :
  assert property (release_block |=> !release_block);

  // Storm measure
  events_within_hits :
  assert property (block_events <= block_hits);

  opens_or_absorbs :
  assert property (!(opens && absorbed));

  // An absorbed hit changes no short-list entry, and the list changes only at a scan start
  logic [MAX_CLUSTERS*$bits(entry_t)-1:0] short_bits;

  for (genvar k = 0; k < MAX_CLUSTERS; k++) begin : g_short
    assign short_bits[k*$bits(entry_t)+:$bits(entry_t)] = short_list[k];
  end

  absorbed_changes_nothing :
  assert property (absorbed |=> $stable(short_bits) && $stable(short_valid));

  short_list_held_in_scan :
  assert property (!$past(state == ST_START) |-> $stable(short_bits));

  // Clustering compares only the high end of an entry's time range, which holds because the whole
  // range lies before the block: its high end is negative
  for (genvar k = 0; k < MAX_CLUSTERS; k++) begin : g_entry_before
    entry_before_block :
    assert property (short_valid[k] |-> short_list[k].time_high[WINDOW_W-1]);
  end

  // An entry of a vetoed block is never kept for a second block
  vetoed_entry_not_kept :
  assert property ((keep_mask & short_vetoed) == '0);

  // No cluster outlives its carry rule: only a carried cluster has its peak before the block, and
  // a parked cluster has its peak in the block just scanned
  early_peak_carried :
  assert property ((peak_early & open_mask & ~carried_mask) == '0);

  parked_peak_in_block :
  assert property (state == ST_RELEASE |-> (parked_mask & peak_early) == '0);

  // Every window follows its own peak: the peak offset matches the peak time, and both widened
  // bounds lie one peak width from it
  for (genvar k = 0; k < MAX_CLUSTERS; k++) begin : g_window
    window_t window;
    logic signed [WINDOW_W-1:0] width;
    logic signed [WINDOW_W-1:0] sweep;

    assign window = clusters[k].window;
    assign width  = WINDOW_W'(1) << clusters[k].peak_code;
    assign sweep  = WINDOW_W'(clusters[k].peak_sweep);

    window_follows_peak :
    assert property (open_mask[k] |-> window.peak == WINDOW_W'(clusters[k].peak_time) &&
                     window.base == window.peak - sweep && window.peak_up == window.peak + width &&
                     window.peak_down == window.peak - width && window.base_up == window.base + width &&
                     window.base_down == window.base - width);
  end

  // Every hit is matched as the rule reads on the clusters as they stand when it is taken, also
  // right after the hit before it changed one of them
  logic [MAX_CLUSTERS-1:0] rule_match;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      int   dm;
      int   time_rel;
      int   width;
      int   sweep_difference;
      int   low;
      int   high;
      logic in_dm;
      logic near;
      dm = int'(scanned.dm);
      time_rel = int'(scanned.time_offset);
      width = 1 << (scanned.width_code > clusters[k].peak_code ?
                    scanned.width_code : clusters[k].peak_code);
      sweep_difference = int'(scanned.sweep) - int'(clusters[k].peak_sweep);
      low = int'(clusters[k].peak_time) - (sweep_difference < 0 ? -sweep_difference : 0) -
          int'(delta_t) - width;
      high = int'(clusters[k].peak_time) + (sweep_difference > 0 ? sweep_difference : 0) +
          int'(delta_t) + width;
      in_dm = dm >= int'(clusters[k].range.dm_low) - int'(delta_dm) &&
          dm <= int'(clusters[k].range.dm_high) + int'(delta_dm);
      near = time_rel >= int'(clusters[k].range.time_low) - int'(delta_t) &&
          time_rel <= int'(clusters[k].range.time_high) + int'(delta_t);
      rule_match[k] = open_mask[k] && in_dm && (near || time_rel >= low && time_rel <= high);
    end
  end

  match_follows_rule :
  assert property (take_hit |-> match == rule_match);

  // A DM_END record closes exactly the clusters whose DM range it has passed by more than
  // DELTA_DM, found here from the clusters as they stand
  logic [MAX_CLUSTERS-1:0] rule_passed;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      rule_passed[k] = int'(scanned.dm) - int'(delta_dm) > int'(clusters[k].range.dm_high);
    end
  end

  dm_end_closes_passed :
  assert property (state == ST_IDLE && scan_valid && !scan_stale && scanned.kind == HIT_DM_END |->
                   (dm_passed & open_mask) == (rule_passed & open_mask));

  // A record whose compare predates the block start is held until the compare is redone, also a
  // marker, because a context swap has replaced the slots it was compared with
  stale_record_held :
  assert property (state == ST_IDLE && scan_valid && scan_stale |=> state == ST_IDLE && scan_valid &&
                   $stable(
      scanned
  ));

  // Tier contexts are swapped only between passes, with nothing open and no record in flight,
  // one slot a cycle
  swap_between_passes :
  assert property (state == ST_LOAD |-> open_mask == '0 && !write_valid && !push);

  swap_length :
  assert property (state == ST_LOAD && swap_count == (CLUSTER_W + 1)'(MAX_CLUSTERS) |=>
                   state == ST_START);

  swap_steps :
  assert property (state == ST_LOAD && swap_count != (CLUSTER_W + 1)'(MAX_CLUSTERS) |=>
                   state == ST_LOAD && swap_count == $past(
      swap_count
  ) + 1'b1);

  // The context save shares the data select of the slots with the close pick
  swap_without_pick :
  assert property (state == ST_LOAD |-> pick_mask == '0);

  // The registered slot and pick stay one behind the count
  swap_slot_of_count :
  assert property (swap_slot == CLUSTER_W'(swap_count - 1'b1));

  swap_hot_of_count :
  assert property (swap_hot == (state == ST_LOAD && swap_count != '0 ?
                                MAX_CLUSTERS'(1) << swap_slot : '0));

  // The registered reopen is the one the state machine takes at the start
  reopen_of_start :
  assert property (reopen_start == (state == ST_START && reopen));

  // A short-list write lands before the rotation and the context save read the list
  list_written_before_read :
  assert property (held_write |-> state != ST_START && state != ST_LOAD);

  live_context_of_pass :
  assert property (state == ST_START |-> live_tier == pass_tier);

  // A dropped context starts the pass with no parked cluster and an empty short list
  dropped_context_empty :
  assert property (state == ST_START && !load_kept |-> parked_mask == '0 && next_valid == '0 &&
                   next_vetoed == '0);

  base_context_kept :
  assert property (state == ST_START && pass_tier == '0 |-> load_kept);

  // Only the end of a tier's own pass makes its context valid
  for (genvar k = 0; k < NUM_TIERS; k++) begin : g_context
    context_set_by_pass :
    assert property ($rose(
        context_valid[k]
    ) |-> $past(
        state == ST_RELEASE && pass_tier == TIER_W'(k + 1)
    ));
  end

  // Each pass has its own length in tier samples, and its hits lie inside it
  pass_length_of_tier :
  assert property (state == ST_START |-> pass_length == (BLOCK_W + 1)'(BLOCK_SPECTRA >> pass_tier));

  hit_inside_pass :
  assert property (take_hit |-> (BLOCK_W + 1)'(scanned.time_offset) < pass_length);

  // Every record leaves with the tier of the pass being released
  record_of_released_tier :
  assert property (cand_valid |-> cand.flags[5+:TIER_W] == release_tier);

endmodule

bind chl_clu chl_clu_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hit_valid(hit_in.valid),
    .hit_ready(hit_in.ready),
    .hit(hit_in.hit),
    .cand_valid(cand_out.valid),
    .cand_ready(cand_out.ready),
    .cand(cand_out.cand),
    .state(state),
    .open_mask(clusters.open_mask),
    .parked_mask(clusters.parked_mask),
    .close_step(close_step),
    .park(park),
    .closing_peak_early(picked.peak_time[$bits(picked.peak_time)-1]),
    .keep_write(u_close.keep_write),
    .keep_slot(u_close.keep_slot),
    .block_done(block_done),
    .block_vetoed(block_vetoed),
    .drop_write(u_close.drop_write),
    .queue_level(u_close.queue_level),
    .block_queued(u_close.block_queued),
    .push(u_close.push),
    .write_valid(u_close.write_valid),
    .write_addr(u_close.write_addr),
    .written_base(u_close.written_base),
    .written_high_up(u_close.written_high_up),
    .written_high_down(u_close.written_high_down),
    .rd_en(u_close.u_release.rd_en),
    .rd_ptr(u_close.u_release.rd_ptr),
    .have_previous(have_previous),
    .previous_index(previous_base[0]),
    .next_index(next_index),
    .pop(u_close.u_release.pop),
    .skip(skip),
    .skip_count(u_close.u_release.active_count),
    .release_block(release_block),
    .block_hits(block_hits),
    .block_events(u_storm.block_events),
    .opens(opens),
    .absorbed(absorbed),
    .short_valid(short_list.valid),
    .short_vetoed(u_close.short_vetoed),
    .keep_mask(u_close.keep_mask),
    .short_list(short_list.entry),
    .clusters(clusters.cluster),
    .take_hit(take_hit),
    .scan_valid(scan.valid),
    .scan_stale(scan.stale),
    .scanned(scan.hit),
    .match(scan.match),
    .dm_passed(scan.dm_passed),
    .delta_t(cfg.clu_delta_t),
    .delta_dm(cfg.clu_delta_dm),
    .pass_tier(pass_tier),
    .pass_length(pass_length),
    .live_tier(live_tier),
    .swap_count(swap_count),
    .swap_slot(swap_slot),
    .swap_hot(swap_hot),
    .pick_mask(pick_mask),
    .held_write(u_close.held_write),
    .reopen(reopen),
    .reopen_start(reopen_start),
    .load_kept(load_kept),
    .next_valid(u_close.next_valid),
    .next_vetoed(u_close.next_vetoed),
    .context_valid(context_valid),
    .release_tier(release_tier)
);

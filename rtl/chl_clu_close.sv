// Close, keep and release path of clustering

module chl_clu_close
  import chl_pkg::*;
  import chl_clu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] delta_t,
    input logic [TIER_W-1:0] pass_tier,
    input logic [BLOCK_W:0] pass_length,
    input state_e state,
    input close_e close_mode,
    input logic [MAX_CLUSTERS-1:0] close_mask,
    input logic [MAX_CLUSTERS-1:0] parked_mask,
    input logic [MAX_CLUSTERS-1:0] pick_hot,
    input cluster_t picked,
    input logic pick_carries,
    input logic contiguous,
    input logic storm,
    input logic lost_hit,
    input logic record_fault,
    input logic [INDEX_W-1:0] current_index,
    input logic [INDEX_W-1:0] current_base,
    input logic [INDEX_W-1:0] previous_base,
    input logic [BLOCK_HITS_W-1:0] block_hits,
    input logic load,
    input logic [CLUSTER_W-1:0] swap_slot,
    input logic load_listed,
    input logic load_vetoed,
    input window_t load_window,
    input bounds_t load_bounds,
    output logic saved_listed,
    output logic saved_vetoed,
    output window_t saved_window,
    output bounds_t saved_bounds,
    chl_clu_short_if.store short_list,
    chl_cand_if.source cand_out,
    output logic [MAX_CLUSTERS-1:0] pick_mask,
    output logic close_step,
    output logic park,
    output logic block_done,
    output logic block_vetoed,
    output logic skip,
    output logic release_block,
    output logic release_storm,
    output logic [INDEX_W-1:0] release_index,
    output logic [TIER_W-1:0] release_tier,
    output logic record_sent
);

  offset_t reach_edge;
  logic queue_room;
  logic queue_full;
  logic push;
  logic close_end;
  logic [INDEX_W-1:0] close_base;
  logic block_overflow;
  logic block_fault;
  logic [QUEUE_W:0] block_queued;

  logic write_valid;
  logic [QUEUE_W-1:0] write_addr;
  logic [QUEUE_W-1:0] written_slot;
  cluster_t written;
  logic [INDEX_W-1:0] written_base;
  logic [INDEX_HIGH_W-1:0] written_high_up;
  logic [INDEX_HIGH_W-1:0] written_high_down;
  logic written_restart;
  logic [TIER_W-1:0] written_tier;
  logic [INDEX_SPLIT:0] peak_low;
  logic [INDEX_HIGH_W-1:0] peak_high;
  cand_t closing_cand;

  logic [MAX_CLUSTERS-1:0] reaching_end;
  logic [MAX_CLUSTERS-1:0] short_vetoed;
  logic [MAX_CLUSTERS-1:0] next_valid;
  logic [MAX_CLUSTERS-1:0] next_vetoed;
  window_t next_window[MAX_CLUSTERS];
  bounds_t next_bounds[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] keep_mask;
  logic [MAX_CLUSTERS-1:0] drop_mask;
  logic [QUEUE_W:0] keep_slot;
  logic [CLUSTER_W-1:0] keep_source;
  logic keep_write;
  logic keep_done;
  logic drop_write;
  logic list_write;
  logic [QUEUE_W-1:0] list_slot;
  offset_t written_distance;
  entry_t moved_source;
  entry_t list_entry;
  logic held_write;
  logic [QUEUE_W-1:0] held_slot;
  entry_t held_entry;
  offset_t list_distance;
  offset_t held_distance;

  logic pending_valid;
  logic [QUEUE_W:0] pending_count;
  logic pending_storm;
  logic pending_overflow;
  logic pending_fault;
  logic [INDEX_W-1:0] pending_index;
  logic [TIER_W-1:0] pending_tier;
  logic [BLOCK_HITS_W-1:0] pending_hits;
  logic hand_over;
  logic [QUEUE_W-1:0] wr_ptr;
  logic [QUEUE_W:0] queue_level;

  always_ff @(posedge clk) reach_edge <= WINDOW_W'(pass_length) - WINDOW_W'(delta_t);

  // Close the lowest cluster of the close mask, or drop the lowest of the drop mask. The close
  // mask is empty during the keep walk, and the drop mask is cleared when the walk ends.
  assign pick_mask = close_mask | drop_mask;
  assign park = close_mode != CLOSE_RESTART && pick_carries;
  assign queue_full = queue_level == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign queue_room = !queue_full || block_queued == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign close_step = state == ST_CLOSE && close_mask != '0 && (park || queue_room);
  assign push = close_step && !park && block_queued != (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);
  assign close_base = close_mode == CLOSE_RESTART ? previous_base : current_base;
  assign close_end = state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_BLOCK_END;

  // Hold the closing cluster for a cycle and write its record and short-list entry from the
  // copy. The queue is read no earlier than two cycles after the last push of a block, and the
  // short list is rotated no earlier than three, so both writes may trail the push.
  always_ff @(posedge clk) begin
    if (!rst_n) write_valid <= 1'b0;
    else write_valid <= push;
  end

  always_ff @(posedge clk) begin
    if (push) begin
      written <= picked;
      written_base <= close_base;
      written_high_up <= step_up(close_base[INDEX_W-1:INDEX_SPLIT]);
      written_high_down <= step_down(close_base[INDEX_W-1:INDEX_SPLIT]);
      written_restart <= close_mode == CLOSE_RESTART;
      written_tier <= pass_tier;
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
    closing_cand.flags[CAND_FLAG_TIER+:TIER_W] = written_tier;
    closing_cand.hits = written.hits;
    closing_cand.dm_low = written.range.dm_low;
    closing_cand.dm_high = written.range.dm_high;
    closing_cand.time_low = offset(written.range.time_low, written.peak_time);
    closing_cand.time_high = offset(EARLY_W'(written.range.time_high), written.peak_time);
  end

  // Count the block's overflow, fault and queued candidates
  assign block_vetoed = storm || block_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_overflow <= 1'b0;
      block_fault <= 1'b0;
      block_queued <= '0;
    end else if (state == ST_START) begin
      block_overflow <= 1'b0;
      block_fault <= 1'b0;
      block_queued <= '0;
    end else begin
      if (lost_hit) block_overflow <= 1'b1;
      if (close_step && !park && block_queued == (QUEUE_W + 1)'(CAND_QUEUE_DEPTH)) begin
        block_overflow <= 1'b1;
      end
      if (push) block_queued <= block_queued + 1'b1;
      if (record_fault) block_fault <= 1'b1;
    end
  end

  // Follow the queued clusters in the next short list with the entries whose range reaches the
  // block end, one per cycle in list order, and then with the clusters that a vetoed block would
  // carry, in slot order
  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++)
    reaching_end[k] = short_list.entry[k].reach >= reach_edge;
  end

  assign keep_source = lowest(keep_mask);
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
    end else if (close_end) begin
      keep_mask <= short_list.valid & reaching_end & ~short_vetoed;
      drop_mask <= block_vetoed ? parked_mask : '0;
      keep_slot <= block_queued;
    end else if (keep_write) begin
      keep_mask[keep_source] <= 1'b0;
      keep_slot <= keep_slot + 1'b1;
    end else if (drop_write) begin
      drop_mask <= drop_mask & ~pick_hot;
      keep_slot <= keep_slot + 1'b1;
    end else if (block_done) begin
      drop_mask <= '0;
    end
  end

  // Rotate the short lists at the start of a scan. Clusters queued at the start of a scan that
  // starts the stream are left out, because their times are those of another stream.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_list.valid <= '0;
      short_vetoed <= '0;
      next_valid <= '0;
      next_vetoed <= '0;
    end else if (state == ST_START) begin
      short_list.valid <= contiguous ? next_valid : '0;
      short_vetoed <= next_vetoed;
      next_valid <= '0;
      next_vetoed <= '0;
    end else begin
      if (push && (close_mode != CLOSE_RESTART || contiguous)) begin
        next_valid[block_queued[QUEUE_W-1:0]] <= 1'b1;
      end
      if (keep_write || drop_write) next_valid[keep_slot[QUEUE_W-1:0]] <= 1'b1;
      if (close_end) begin
        for (int k = 0; k < MAX_CLUSTERS; k++) begin
          next_vetoed[k] <= block_vetoed && (QUEUE_W + 1)'(k) < block_queued;
        end
      end
      if (drop_write) next_vetoed[keep_slot[QUEUE_W-1:0]] <= 1'b1;
      if (load) begin
        next_valid[swap_slot]  <= load_listed;
        next_vetoed[swap_slot] <= load_vetoed;
      end
    end
  end

  // Give one entry of the next short list to the context save
  assign saved_listed = next_valid[swap_slot];
  assign saved_vetoed = next_vetoed[swap_slot];
  assign saved_window = next_window[swap_slot];
  assign saved_bounds = next_bounds[swap_slot];

  // Write the next short list through one port: a queued cluster with its reach, a kept entry,
  // or a dropped cluster of a vetoed block. Each is written one block back, ready for the
  // rotation, and a cluster queued at the start of a flushed block two, because its times are
  // still those of the block before. The write is registered with its distance and the entry is
  // moved as it is stored, so that neither the keep pick nor the close pick meets a subtract or
  // the slot enables in the same cycle.
  assign list_write = write_valid || keep_write || drop_write;
  assign list_slot = write_valid ? written_slot : keep_slot[QUEUE_W-1:0];
  assign written_distance = written_restart ? WINDOW_W'(pass_length) << 1 : WINDOW_W'(pass_length);
  assign list_distance = write_valid ? written_distance : WINDOW_W'(pass_length);

  always_comb begin
    logic signed [SWEEP_W:0] rise;
    rise = (SWEEP_W + 1)'(written.sweep_high) - (SWEEP_W + 1)'(written.peak_sweep);
    if (rise < 0) rise = '0;
    if (keep_write) begin
      moved_source = short_list.entry[keep_source];
    end else begin
      moved_source.dm_low = picked.range.dm_low;
      moved_source.dm_high = picked.range.dm_high;
      moved_source.window = picked.window;
      moved_source.time_high = offset_t'(picked.range.time_high);
      // Entries of a vetoed block are not kept by their reach, which is left unset
      moved_source.reach = picked.window.peak;
    end
    if (write_valid) begin
      list_entry.dm_low = written.range.dm_low;
      list_entry.dm_high = written.range.dm_high;
      list_entry.window = written.window;
      list_entry.time_high = offset_t'(written.range.time_high);
      list_entry.reach = written.window.peak + WINDOW_W'(rise) + WINDOW_W'(MAX_WIDTH);
    end else begin
      list_entry = moved_source;
    end
  end

  // The list is read by the rotation and the context save only, each at least two cycles after
  // the last write of a block lands
  always_ff @(posedge clk) begin
    if (!rst_n) held_write <= 1'b0;
    else held_write <= list_write;
  end

  always_ff @(posedge clk) begin
    if (list_write) begin
      held_slot <= list_slot;
      held_entry <= list_entry;
      held_distance <= list_distance;
    end
  end

  // Hold the next short list as two arrays, each small enough to stay in flops
  always_ff @(posedge clk) begin
    if (state == ST_START) begin
      for (int k = 0; k < MAX_CLUSTERS; k++) begin
        short_list.entry[k].dm_low <= next_bounds[k].dm_low;
        short_list.entry[k].dm_high <= next_bounds[k].dm_high;
        short_list.entry[k].window <= next_window[k];
        short_list.entry[k].time_high <= next_bounds[k].time_high;
        short_list.entry[k].reach <= next_bounds[k].reach;
      end
    end
    if (held_write) begin
      next_window[held_slot] <= shifted(held_entry.window, held_distance);
      next_bounds[held_slot].dm_low <= held_entry.dm_low;
      next_bounds[held_slot].dm_high <= held_entry.dm_high;
      next_bounds[held_slot].time_high <= held_entry.time_high - held_distance;
      next_bounds[held_slot].reach <= held_entry.reach - held_distance;
    end else if (load) begin
      next_window[swap_slot] <= load_window;
      next_bounds[swap_slot] <= load_bounds;
    end
  end

  // Hand the block over to the release engine
  always_ff @(posedge clk) begin
    if (!rst_n) pending_valid <= 1'b0;
    else if (block_done) pending_valid <= 1'b1;
    else if (hand_over) pending_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      pending_count <= block_queued;
      pending_storm <= storm;
      pending_overflow <= block_overflow;
      pending_fault <= block_fault;
      pending_index <= current_index;
      pending_tier <= pass_tier;
      pending_hits <= block_hits;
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
      .pending_count(pending_count),
      .pending_storm(pending_storm),
      .pending_overflow(pending_overflow),
      .pending_fault(pending_fault),
      .pending_index(pending_index),
      .pending_tier(pending_tier),
      .pending_hits(pending_hits),
      .hand_over(hand_over),
      .wr_ptr(wr_ptr),
      .queue_level(queue_level),
      .skip(skip),
      .cand_out(cand_out),
      .release_block(release_block),
      .release_storm(release_storm),
      .release_index(release_index),
      .release_tier(release_tier),
      .record_sent(record_sent)
  );

endmodule

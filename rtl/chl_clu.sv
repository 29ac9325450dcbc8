// Hit clustering

module chl_clu
  import chl_pkg::*;
  import chl_clu_pkg::*;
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
    output logic release_storm,
    output logic [INDEX_W-1:0] release_index,
    output logic [TIER_W-1:0] release_tier,
    output logic [NUM_EVENTS-1:0] events
);

  chl_clu_cluster_if clusters ();
  chl_clu_short_if short_list ();
  chl_clu_scan_if scan ();

  // Scan state
  state_e state;
  close_e close_mode;
  logic [MAX_CLUSTERS-1:0] close_mask;
  logic scan_open;
  logic have_previous;
  logic [INDEX_W-1:0] current_index;
  logic [INDEX_W-1:0] next_index;
  logic [INDEX_W/2:0] next_low;
  logic contiguous;
  logic reopen;
  logic start_next;
  logic reopen_next;
  logic reopen_start;
  logic marker;
  logic scan_start;

  // Pass and tier contexts
  logic [TIER_W-1:0] pass_tier;
  logic [BLOCK_W:0] pass_length;
  logic [INDEX_W-1:0] current_base;
  logic [INDEX_W-1:0] previous_base[NUM_PASSES];
  logic block_contiguous;
  logic [SEQUENCE_W-1:0] block_sequence;
  logic [NUM_TIERS-1:0] context_valid;
  logic [SEQUENCE_W-1:0] context_stamp[NUM_TIERS];
  logic [NUM_TIERS-1:0] tier_selected;
  logic tier_kept;
  logic enable_seen;
  logic [TIER_W-1:0] live_tier;
  logic [CLUSTER_W:0] swap_count;
  logic [CLUSTER_W-1:0] swap_slot;
  logic [MAX_CLUSTERS-1:0] swap_hot;
  logic swap_read;
  logic load;
  logic load_kept;
  context_t saved;
  context_t restored;
  logic [$bits(context_t)-1:0] restored_bits;

  // Hit decisions
  logic scan_hit;
  logic span_hit;
  logic take_hit;
  logic absorbed;
  logic opens;
  logic continues;
  logic free_none;
  logic joins_carried;

  // Slots, storm measure and close path
  logic [MAX_CLUSTERS-1:0] pick_mask;
  logic [MAX_CLUSTERS-1:0] close_pick_mask;
  logic [MAX_CLUSTERS-1:0] pick_hot;
  cluster_t picked;
  logic pick_carries;
  logic pick_parked;
  logic record_sent;
  logic [TIER_W-1:0] sent_tier;
  logic close_step;
  logic park;
  logic block_done;
  logic block_vetoed;
  logic storm;
  logic skip;
  logic [BLOCK_HITS_W-1:0] block_hits;
  offset_t span_end;
  logic span_absorbing;

  // Compare each hit with the clusters, the short list and the veto span
  chl_clu_match u_match (
      .clk(clk),
      .rst_n(rst_n),
      .delta_t(cfg.clu_delta_t),
      .delta_dm(cfg.clu_delta_dm),
      .span_end(span_end),
      .span_absorbing(span_absorbing),
      .hit_in(hit_in),
      .clusters(clusters.view),
      .short_list(short_list.view),
      .scan(scan.compare)
  );

  // Take a hit or marker on a fresh compare. A span hit is consumed ahead of every compare.
  assign scan_hit = state == ST_IDLE && scan.valid && scan_open && !scan.stale &&
      scan.hit.kind == HIT_HIT;
  assign span_hit = scan_hit && scan.span;
  assign take_hit = scan_hit && !scan.span;
  assign absorbed = take_hit && scan.match == '0 && scan.short_match != '0;
  assign opens = take_hit && scan.match == '0 && scan.short_match == '0;
  assign continues = absorbed || joins_carried;
  assign marker = state == ST_IDLE && scan.valid && !scan.stale && scan.hit.kind != HIT_HIT;

  assign scan.take_hit = take_hit;
  assign scan.opens = opens;
  assign scan.block_start = state == ST_START;
  assign scan.consume = scan_hit ||
      (state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_DM_END) || state == ST_RELEASE;

  // Step through records. The base continues its stream when the block follows the one before,
  // and a tier when its context is kept and the base pass of the block continued.
  assign scan_start = state == ST_IDLE && scan.valid && !scan_open;

  always_comb begin
    for (int k = 0; k < NUM_TIERS; k++) tier_selected[k] = scan.hit.tier == TIER_W'(k + 1);
  end

  always_comb begin
    tier_kept = 1'b0;
    for (int k = 0; k < NUM_TIERS; k++) begin
      if (tier_selected[k] && context_valid[k] && context_stamp[k] == block_sequence) begin
        tier_kept = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_tier   <= '0;
      pass_length <= pass_span('0);
      contiguous  <= 1'b0;
    end else if (scan_start) begin
      pass_tier   <= scan.hit.tier;
      pass_length <= pass_span(scan.hit.tier);
      if (scan.hit.tier == '0) begin
        contiguous <= have_previous && scan.hit.block_index == next_index;
      end else begin
        contiguous <= tier_kept && block_contiguous;
      end
    end
  end

  // Queue the carried clusters instead of opening them again after a stream start or a flush
  assign reopen = contiguous && !scan.hit.flush;

  // Decide the reopen of a starting pass a cycle ahead, from the same terms as the contiguous
  // flag, so that the reopen of the parked slots starts at a register and not at the state
  // decode. The record under scan does not move before the start.
  assign start_next = scan_start && scan.hit.tier == live_tier ||
      state == ST_LOAD && swap_count == (CLUSTER_W + 1)'(MAX_CLUSTERS);

  always_comb begin
    reopen_next = contiguous;
    if (scan_start && scan.hit.tier == '0) begin
      reopen_next = have_previous && scan.hit.block_index == next_index;
    end else if (scan_start) begin
      reopen_next = tier_kept && block_contiguous;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) reopen_start <= 1'b0;
    else reopen_start <= start_next && reopen_next && !scan.hit.flush;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      close_mode <= CLOSE_DM_END;
      close_mask <= '0;
      scan_open <= 1'b0;
      have_previous <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (scan_start && scan.hit.tier != live_tier) begin
            state <= ST_LOAD;
          end else if (scan_start) begin
            state <= ST_START;
          end else if (marker && scan.hit.kind == HIT_DM_END) begin
            close_mask <= clusters.open_mask & scan.dm_passed;
            close_mode <= CLOSE_DM_END;
            state <= ST_CLOSE;
          end else if (marker && scan.hit.kind == HIT_BLOCK_END) begin
            close_mask <= clusters.open_mask;
            close_mode <= CLOSE_BLOCK_END;
            state <= ST_CLOSE;
          end
        end
        ST_LOAD: begin
          if (swap_count == (CLUSTER_W + 1)'(MAX_CLUSTERS)) state <= ST_START;
        end
        ST_START: begin
          scan_open <= 1'b1;
          if (reopen) begin
            state <= ST_IDLE;
          end else begin
            close_mask <= clusters.parked_mask;
            close_mode <= CLOSE_RESTART;
            state <= ST_CLOSE;
          end
        end
        ST_CLOSE: begin
          if (close_step) close_mask <= close_mask & ~pick_hot;
          if (close_mask == '0) begin
            if (close_mode == CLOSE_BLOCK_END) state <= ST_KEEP;
            else state <= ST_IDLE;
          end
        end
        ST_KEEP: begin
          if (block_done) state <= ST_RELEASE;
        end
        ST_RELEASE: begin
          scan_open <= 1'b0;
          if (pass_tier == '0) have_previous <= 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Swap the context of the pass that ran last for the one of the starting pass, one slot a
  // cycle: read the incoming slot, then write it over the flops as the outgoing slot is saved
  assign swap_read = state == ST_LOAD && swap_count != (CLUSTER_W + 1)'(MAX_CLUSTERS);
  assign load = state == ST_LOAD && swap_count != '0;

  // Register the slot and its one-hot pick beside the count instead of decoding them from it,
  // because both select a slot of every cluster and short-list entry. They hold what the count
  // less one would give: slot 31 and no pick outside a swap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_tier  <= '0;
      swap_count <= '0;
      swap_slot  <= '1;
      swap_hot   <= '0;
    end else if (state == ST_LOAD) begin
      swap_count <= swap_count + 1'b1;
      swap_slot  <= swap_count[CLUSTER_W-1:0];
      swap_hot   <= swap_count == '0 ? MAX_CLUSTERS'(1) : swap_hot << 1;
      if (swap_count == (CLUSTER_W + 1)'(MAX_CLUSTERS)) live_tier <= pass_tier;
    end else begin
      swap_count <= '0;
      swap_slot  <= '1;
      swap_hot   <= '0;
    end
  end

  // Drop a tier context that is not valid or stamped for another block: it restores with no
  // parked cluster and an empty short list
  always_ff @(posedge clk) begin
    if (!rst_n) load_kept <= 1'b0;
    else if (scan_start) load_kept <= scan.hit.tier == '0 || tier_kept;
  end

  assign saved.parked  = pick_parked;
  assign saved.cluster = picked;

  chl_ram_1w1r #(
      .DEPTH(CONTEXT_DEPTH),
      .WIDTH($bits(context_t))
  ) u_contexts (
      .clk(clk),
      .wr_en(load),
      .wr_addr({live_tier, swap_slot}),
      .wr_data(saved),
      .rd_en(swap_read),
      .rd_addr({pass_tier, swap_count[CLUSTER_W-1:0]}),
      .rd_data(restored_bits)
  );

  assign restored = restored_bits;

  // Stamp each tier context for the next block when its pass ends. Contexts of a tier that had
  // no pass in the block before are cleared as the base pass starts, so that a short stamp never
  // wraps onto a stale one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
      block_sequence <= '0;
      block_contiguous <= 1'b0;
    end else begin
      enable_seen <= cfg.enable;
      if (scan_start && scan.hit.tier == '0) begin
        block_sequence   <= block_sequence + 1'b1;
        block_contiguous <= have_previous && scan.hit.block_index == next_index;
      end
    end
  end

  for (genvar k = 0; k < NUM_TIERS; k++) begin : g_context
    logic saving;

    assign saving = state == ST_RELEASE && pass_tier == TIER_W'(k + 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        context_valid[k] <= 1'b0;
      end else if (cfg.enable && !enable_seen) begin
        context_valid[k] <= 1'b0;
      end else if (scan_start && scan.hit.tier == '0) begin
        if (context_stamp[k] != block_sequence + 1'b1) context_valid[k] <= 1'b0;
      end else if (saving) begin
        context_valid[k] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (saving) context_stamp[k] <= block_sequence + 1'b1;
    end
  end

  // Add the block length in two halves. The low half is formed from the index a cycle ahead,
  // which holds because the release comes at least three cycles after the start.
  always_ff @(posedge clk) begin
    if (state == ST_START) begin
      current_index <= scan.hit.block_index;
      current_base  <= scan.hit.block_index >> scan.hit.tier;
    end
    next_low <= {1'b0, current_index[INDEX_W/2-1:0]} + (INDEX_W / 2 + 1)'(BLOCK_SPECTRA);
    if (state == ST_RELEASE) previous_base[pass_tier] <= current_base;
    if (state == ST_RELEASE && pass_tier == '0) begin
      next_index <= {
        current_index[INDEX_W-1:INDEX_W/2] + (INDEX_W / 2)'(next_low[INDEX_W/2]),
        next_low[INDEX_W/2-1:0]
      };
    end
  end

  // Join, open and carry clusters
  chl_clu_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .delta_t(cfg.clu_delta_t),
      .pass_length(pass_length),
      .reopen_start(reopen_start),
      .close_step(close_step),
      .park(park),
      .vetoed_done(block_done && block_vetoed),
      .pick_mask(pick_mask),
      .load(load),
      .load_hot(swap_hot),
      .load_parked(restored.parked && load_kept),
      .load_cluster(restored.cluster),
      .scan(scan.update),
      .clusters(clusters.store),
      .pick_hot(pick_hot),
      .picked(picked),
      .pick_carries(pick_carries),
      .pick_parked(pick_parked),
      .free_none(free_none),
      .joins_carried(joins_carried)
  );

  // Count the storm events and keep the veto span
  chl_clu_storm u_storm (
      .clk(clk),
      .rst_n(rst_n),
      .delta_t(cfg.clu_delta_t),
      .storm_limit(cfg.storm_limit),
      .block_start(state == ST_START),
      .pass_tier(pass_tier),
      .pass_length(pass_length),
      .contiguous(contiguous),
      .marker(marker),
      .time_offset(scan.hit.time_offset),
      .width_code(scan.hit.width_code),
      .scan_hit(scan_hit),
      .take_hit(take_hit),
      .opens(opens),
      .continues(continues),
      .block_done(block_done),
      .storm(storm),
      .block_hits(block_hits),
      .span_end(span_end),
      .span_absorbing(span_absorbing)
  );

  // Close, keep and release
  chl_clu_close u_close (
      .clk(clk),
      .rst_n(rst_n),
      .delta_t(cfg.clu_delta_t),
      .pass_tier(pass_tier),
      .pass_length(pass_length),
      .state(state),
      .close_mode(close_mode),
      .close_mask(close_mask),
      .parked_mask(clusters.parked_mask),
      .pick_hot(pick_hot),
      .picked(picked),
      .pick_carries(pick_carries),
      .contiguous(contiguous),
      .storm(storm),
      .lost_hit(opens && free_none),
      .record_fault(state == ST_IDLE && scan.valid && scan_open && scan.hit.fault),
      .current_index(current_index),
      .current_base(current_base),
      .previous_base(previous_base[pass_tier]),
      .block_hits(block_hits),
      .load(load),
      .swap_slot(swap_slot),
      .load_listed(restored.listed && load_kept),
      .load_vetoed(restored.vetoed && load_kept),
      .load_window(restored.window),
      .load_bounds(restored.bounds),
      .saved_listed(saved.listed),
      .saved_vetoed(saved.vetoed),
      .saved_window(saved.window),
      .saved_bounds(saved.bounds),
      .short_list(short_list.store),
      .cand_out(cand_out),
      .pick_mask(close_pick_mask),
      .close_step(close_step),
      .park(park),
      .block_done(block_done),
      .block_vetoed(block_vetoed),
      .skip(skip),
      .release_block(release_block),
      .release_storm(release_storm),
      .release_index(release_index),
      .release_tier(sent_tier),
      .record_sent(record_sent)
  );

  // The context save reads its slot through the load pick of the slots
  assign pick_mask = close_pick_mask;
  assign release_tier = sent_tier;

  // Count absorbed hits, span hits and vetoes a cycle late, so the hit compare stays off the
  // counter inputs. The base pass counts in the base counters, every tier in its own, and span
  // hits of every pass in SPAN. Base records are counted by the output.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[int'(EV_ABSORBED)] <= absorbed && pass_tier == '0;
      events[int'(EV_VETO)] <= skip && sent_tier == '0;
      events[int'(EV_SPAN)] <= span_hit;
      for (int k = 0; k < NUM_TIERS; k++) begin
        events[int'(EV_TIER1_ABSORBED)+TIER_EVENTS*k] <= absorbed && pass_tier == TIER_W'(k + 1);
        events[int'(EV_TIER1_VETO)+TIER_EVENTS*k] <= skip && sent_tier == TIER_W'(k + 1);
        events[int'(EV_TIER1_CANDIDATES)+TIER_EVENTS*k] <= record_sent &&
            sent_tier == TIER_W'(k + 1);
      end
    end
  end

endmodule

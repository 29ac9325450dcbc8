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
  logic [INDEX_W-1:0] previous_index;
  logic [INDEX_W-1:0] next_index;
  logic [INDEX_W/2:0] next_low;
  logic contiguous;
  logic reopen;
  logic marker;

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
  logic [MAX_CLUSTERS-1:0] pick_hot;
  cluster_t picked;
  logic pick_carries;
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

  // Take the scanned hit. Consume a span hit ahead of every compare, and only count it.
  assign scan_hit = state == ST_IDLE && scan.valid && scan_open && !scan.stale &&
      scan.hit.kind == HIT_HIT;
  assign span_hit = scan_hit && scan.span;
  assign take_hit = scan_hit && !scan.span;
  assign absorbed = take_hit && scan.match == '0 && scan.short_match != '0;
  assign opens = take_hit && scan.match == '0 && scan.short_match == '0;
  assign continues = absorbed || joins_carried;
  assign marker = state == ST_IDLE && scan.valid && scan.hit.kind != HIT_HIT;

  assign scan.take_hit = take_hit;
  assign scan.opens = opens;
  assign scan.block_start = state == ST_START;
  assign scan.consume = scan_hit ||
      (state == ST_CLOSE && close_mask == '0 && close_mode == CLOSE_DM_END) || state == ST_RELEASE;

  // Step through records
  assign contiguous = have_previous && scan.hit.block_index == next_index;

  // Queue the carried clusters instead of opening them again after a stream start or a flush
  assign reopen = contiguous && !scan.hit.flush;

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
          if (scan.valid && !scan_open) begin
            state <= ST_START;
          end else if (scan.valid && scan.hit.kind == HIT_DM_END) begin
            close_mask <= clusters.open_mask & scan.dm_passed;
            close_mode <= CLOSE_DM_END;
            state <= ST_CLOSE;
          end else if (scan.valid && scan.hit.kind == HIT_BLOCK_END) begin
            close_mask <= clusters.open_mask;
            close_mode <= CLOSE_BLOCK_END;
            state <= ST_CLOSE;
          end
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
    if (state == ST_START) current_index <= scan.hit.block_index;
    next_low <= {1'b0, current_index[INDEX_W/2-1:0]} + (INDEX_W / 2 + 1)'(BLOCK_SPECTRA);
    if (state == ST_RELEASE) begin
      previous_index <= current_index;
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
      .reopen_start(state == ST_START && reopen),
      .close_step(close_step),
      .park(park),
      .vetoed_done(block_done && block_vetoed),
      .pick_mask(pick_mask),
      .scan(scan.update),
      .clusters(clusters.store),
      .pick_hot(pick_hot),
      .picked(picked),
      .pick_carries(pick_carries),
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
      .previous_index(previous_index),
      .block_hits(block_hits),
      .short_list(short_list.store),
      .cand_out(cand_out),
      .pick_mask(pick_mask),
      .close_step(close_step),
      .park(park),
      .block_done(block_done),
      .block_vetoed(block_vetoed),
      .skip(skip),
      .release_block(release_block),
      .release_storm(release_storm),
      .release_index(release_index)
  );

  // Count absorbed hits, span hits and vetoes a cycle late, so the hit compare stays off the
  // counter inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[int'(EV_ABSORBED)] <= absorbed;
      events[int'(EV_VETO)] <= skip;
      events[int'(EV_SPAN)] <= span_hit;
    end
  end

  // Every pass reaching clustering is a base pass until the tier contexts are built
  (* maybe_unused *)
  wire unused_tier = ^scan.hit.tier;

endmodule

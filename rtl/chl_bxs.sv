// Boxcar search

module chl_bxs
  import chl_pkg::*;
  import chl_bxs_pkg::*;
#(
    parameter int NUM_COARSE = 64
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_dd_if.sink dd_in,
    chl_hit_if.source hit_out,
    chl_tbl_rd_if.reader thresh_rd,
    output logic block_start,
    output logic block_bank,
    input logic span_set,
    input logic [TIER_W-1:0] span_tier,
    /* verilator lint_off UNUSEDSIGNAL */
    // The span is kept as a block count, which the first index of the vetoed block does not change
    input logic [INDEX_W-1:0] span_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_hits,
    output logic [NUM_TIERS-1:0] tier_passes
);

  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam int DM_AW = $clog2(NUM_DMS);
  localparam int TIER_AW = DM_AW - 1;
  localparam int STATE_AW = TIER_AW + 3;
  localparam int ACC_AW = TIER_AW + TIER_W;
  localparam int STATE_W = MU_W + SIGMA_W + 2;

  // Stream position
  logic accept;
  logic advance;
  logic expect_dm_first;
  logic expect_block_first;
  logic active_sel;
  logic block_slot;
  logic lead_out;
  logic hit_room;
  logic marker_pending;
  logic [FIN_LEVEL_W-1:0] fin_level;

  // Veto span
  logic stream_start;
  logic span_valid;
  logic [SPAN_GAP_W-1:0] span_gap;
  logic base_start;
  logic base_span_set;

  // Tier passes
  logic pass_start;
  logic pass_restart;
  logic pass_fresh;
  logic pass_resume;
  logic pass_close;
  logic pass_span_valid;
  logic pass_span_all;
  logic [SPAN_LIMIT_W-1:0] pass_span_limit;

  // Next trial, its thresholds and the write-back
  logic prep_ready;
  logic old_in_flight;
  logic [BOX_W-1:0] shadow_sum[MAX_WIDTH];
  logic [MAX_WIDTH-2:0] shadow_flag;
  logic acc_wr_en;
  logic [ACC_AW-1:0] acc_wr_addr;
  acc_t acc_wr_data;
  logic state_wr_en;
  logic [STATE_AW-1:0] state_wr_addr;
  logic [STATE_W-1:0] state_wr_data;

  chl_bxs_bank_if bank ();
  chl_bxs_slot_if slots ();
  chl_bxs_trial_if #(.ADDR_W(STATE_AW)) trial ();
  chl_bxs_pick_if picked ();
  chl_bxs_fin_if fin_div ();

  // Accept a sample. The hit queue keeps two places free, so the pipeline can stop on a registered
  // count. A pending marker lets the pipeline move on while a lead-in sample leaves it, because
  // that sample raises no hit.
  assign advance = (lead_out || !marker_pending) && hit_room;
  assign dd_in.ready = rst_n && advance &&
      (!expect_dm_first || (prep_ready && fin_level <= FIN_LEVEL_W'(FIN_DEPTH - 2)));
  assign accept = dd_in.valid && dd_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_dm_first <= 1'b1;
      expect_block_first <= 1'b1;
      active_sel <= 1'b0;
      block_slot <= 1'b0;
    end else if (accept) begin
      expect_dm_first <= dd_in.sample.dm_last;
      expect_block_first <= dd_in.sample.block_last;
      if (expect_dm_first) active_sel <= !active_sel;
      if (expect_block_first) block_slot <= !block_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && expect_block_first) begin
      slots.index[!block_slot] <= dd_in.sample.block_index;
      slots.flush[!block_slot] <= dd_in.sample.flush;
      slots.tier[!block_slot]  <= dd_in.sample.tier;
    end
  end

  assign block_start = accept && expect_block_first;
  assign base_start = block_start && dd_in.sample.tier == '0;
  assign base_span_set = span_set && span_tier == '0;

  // Keep the span of the last storm veto as the number of blocks between the vetoed block and the
  // next one to start. Stage 2 starts a block only after clustering has released the block before
  // it, so the vetoed block is the last one started here, and I_M - S(d) <= E becomes
  // S(d) > 256 gap. A release in the cycle of a block start counts for that block, and one that
  // coincides with a stream start belongs to the stream before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_valid <= 1'b0;
      span_gap   <= '0;
    end else if (base_start && stream_start) begin
      span_valid <= 1'b0;
    end else if (base_span_set) begin
      span_valid <= 1'b1;
      span_gap   <= SPAN_GAP_W'(base_start);
    end else if (base_start && span_valid && span_gap != '1) begin
      span_gap <= span_gap + 1'b1;
    end
  end

  // Take the span of each block as it starts
  always_ff @(posedge clk) begin
    if (!rst_n) slots.span_valid <= '0;
    else if (base_start)
      slots.span_valid[!block_slot] <= (span_valid || base_span_set) && !stream_start;
  end

  always_ff @(posedge clk) begin
    if (base_start) slots.span_gap[!block_slot] <= base_span_set ? '0 : span_gap;
  end

  // Track each tier's super-blocks and span
  chl_bxs_tier u_tier (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(pass_start),
      .pass_tier(dd_in.sample.tier),
      .pass_part(dd_in.sample.block_index[BLOCK_W+:NUM_TIERS]),
      .base_restart(pass_restart),
      .span_set(span_set),
      .span_tier(span_tier),
      .pass_fresh(pass_fresh),
      .pass_resume(pass_resume),
      .pass_close(pass_close),
      .pass_span_valid(pass_span_valid),
      .pass_span_all(pass_span_all),
      .pass_span_limit(pass_span_limit)
  );

  // Take the rules of each pass as it starts. The base pass forms statistics at its end.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots.close <= '1;
      slots.tier_span <= '0;
    end else if (block_start) begin
      slots.close[!block_slot] <= dd_in.sample.tier == '0 || pass_close;
      slots.tier_span[!block_slot] <= dd_in.sample.tier != '0 && pass_span_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      slots.tier_span_all[!block_slot]   <= pass_span_all;
      slots.tier_span_limit[!block_slot] <= pass_span_limit;
    end
  end

  // Fetch the next trial and its thresholds
  chl_bxs_prep #(
      .NUM_DMS(NUM_DMS),
      .ACC_W(ACC_W),
      .BOX_W(BOX_W),
      .MU_W(MU_W),
      .SIGMA_W(SIGMA_W),
      .DIVISOR_W(DIVISOR_W),
      .TH_W(TH_W),
      .CLIP_W(CLIP_W)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .sample_valid(dd_in.valid),
      .sample(dd_in.sample),
      .accept(accept),
      .expect_dm_first(expect_dm_first),
      .expect_block_first(expect_block_first),
      .active_sel(active_sel),
      .old_in_flight(old_in_flight),
      .ready(prep_ready),
      .block_bank(block_bank),
      .stream_start(stream_start),
      .pass_start(pass_start),
      .pass_restart(pass_restart),
      .pass_fresh(pass_fresh),
      .pass_resume(pass_resume),
      .state_wr_en(state_wr_en),
      .state_wr_addr(state_wr_addr),
      .state_wr_data(state_wr_data),
      .acc_wr_en(acc_wr_en),
      .acc_wr_addr(acc_wr_addr),
      .acc_wr_data(acc_wr_data),
      .thresh_rd(thresh_rd),
      .shadow_sum(shadow_sum),
      .shadow_flag(shadow_flag),
      .bank(bank)
  );

  // Form the boxcars and the trial statistics
  chl_bxs_search #(
      .NUM_DMS(NUM_DMS)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .sample(dd_in.sample),
      .accept(accept),
      .advance(advance),
      .expect_dm_first(expect_dm_first),
      .expect_block_first(expect_block_first),
      .active_sel(active_sel),
      .block_slot(block_slot),
      .old_in_flight(old_in_flight),
      .lead_out(lead_out),
      .shadow_sum(shadow_sum),
      .shadow_flag(shadow_flag),
      .bank(bank),
      .slots(slots),
      .acc_wr_en(acc_wr_en),
      .acc_wr_addr(acc_wr_addr),
      .acc_wr_data(acc_wr_data),
      .trial(trial),
      .picked(picked)
  );

  // Finalize each trial's statistics against those in use
  chl_bxs_fin #(
      .ADDR_W(STATE_AW),
      .COUNT_W(COUNT_W),
      .SUM1_W(SUM1_W),
      .SUM2_W(SUM2_W),
      .MU_W(MU_W),
      .SIGMA_W(SIGMA_W),
      .NUM_W(FIN_NUM_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .DEPTH(FIN_DEPTH)
  ) u_fin (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .push(trial.push),
      .push_addr(trial.addr),
      .push_count(trial.count),
      .push_outliers(trial.outliers),
      .push_sum1(trial.sum1),
      .push_sum1_negated(trial.sum1_negated),
      .push_sum2(trial.sum2),
      .push_use_valid(trial.use_valid),
      .push_use_mu(trial.use_mu),
      .push_use_sigma(trial.use_sigma),
      .push_span(trial.span),
      .level(fin_level),
      .request(fin_div.request),
      .request_var(fin_div.request_var),
      .numerator(fin_div.numerator),
      .denominator(fin_div.denominator),
      .grant(fin_div.grant),
      .mean_valid(fin_div.mean_valid),
      .var_valid(fin_div.var_valid),
      .quotient(fin_div.quotient),
      .state_wr_en(state_wr_en),
      .state_wr_addr(state_wr_addr),
      .state_wr_data(state_wr_data)
  );

  // Queue the hits and stage the records
  chl_bxs_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .hit_room(hit_room),
      .marker_pending(marker_pending),
      .picked(picked),
      .fin(fin_div),
      .slots(slots),
      .hit_out(hit_out),
      .events(events),
      .tier_hits(tier_hits),
      .tier_passes(tier_passes)
  );

endmodule


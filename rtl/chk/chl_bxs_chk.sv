// Boxcar search checker

module chl_bxs_chk
  import chl_pkg::*;
#(
    parameter int NUM_COARSE = 64,
    localparam int STAGES = 7,
    localparam int HIT_DEPTH = 8,
    localparam int OUT_DEPTH = 4,
    localparam int FIN_DEPTH = 4,
    localparam int COUNT_W = 9,
    localparam int MU_W = 27,
    localparam int SIGMA_W = 26,
    localparam int STATE_W = 55
) (
    input logic clk,
    input logic rst_n,
    input logic dd_valid,
    input logic dd_ready,
    input dd_sample_t sample,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit,
    input logic thresh_en,
    input logic expect_dm_first,
    input logic expect_block_first,
    input logic [BLOCK_W-1:0] last_time,
    input logic [DM_W-1:0] last_dm,
    input logic [SWEEP_W-1:0] last_sweep,
    input logic [2:0] prep_state,
    input logic [$clog2(MAX_WIDTH):0] fetch_count,
    input logic active_sel,
    input logic [STAGES:1] stage_valid,
    input logic [STAGES:1] stage_sel,
    input logic bank_write,
    input logic hit_push,
    input logic hit_pop,
    input logic [$clog2(HIT_DEPTH):0] hit_count,
    input logic out_push,
    input logic out_pop,
    input logic [$clog2(OUT_DEPTH):0] out_count,
    input logic fin_push,
    input logic [$clog2(FIN_DEPTH+1)-1:0] fin_level,
    input logic block_start,
    input logic tail_rd,
    input logic tail_wr,
    input logic state_rd,
    input logic state_wr,
    input logic seen_update,
    input logic [7:0] out_frac,
    input logic fin_pop,
    input logic fin_stats_ok,
    input logic [COUNT_W-1:0] fin_outliers,
    input logic [COUNT_W-1:0] fin_total,
    input logic fin_use_valid,
    input logic signed [MU_W-1:0] fin_use_mu,
    input logic [SIGMA_W-1:0] fin_use_sigma,
    input logic fin_negative,
    input logic [MU_W-2:0] fin_mean_abs,
    input logic fin_span,
    input logic [STATE_W-1:0] state_word,
    input logic span_set,
    input logic [TIER_W-1:0] span_tier,
    input logic [INDEX_W-1:0] span_index,
    input logic acc_rd,
    input logic acc_wr,
    input logic start_acc_first,
    input logic start_acc_current,
    input logic thresh_done,
    input logic signed [MU_W-1:0] shadow_mu,
    input logic trial_push,
    input logic signed [chl_bxs_pkg::SUM1_W-1:0] trial_sum1,
    input logic signed [chl_bxs_pkg::SUM1_W-1:0] trial_sum1_negated
);

  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam int NUM_TIER_DMS = NUM_DMS / 2;
  localparam int LEAD_SAMPLES = 64;
  localparam logic [2:0] PREP_FETCH = 3'd0;
  localparam logic [2:0] PREP_TABLE = 3'd2;
  localparam int LANE_W = 3;
  localparam int SPAN_QUEUE_DEPTH = 8;
  localparam int SPAN_PTR_W = $clog2(SPAN_QUEUE_DEPTH);
  localparam int WIDE_W = INDEX_W + 2;

  logic old_bank_busy;
  logic heavy_tail;
  longint block_mean;
  longint mean_limit;
  longint mean_upper;
  longint mean_lower;
  longint limited_mean;
  longint written_mean;
  longint popped_upper;
  longint popped_lower;
  longint expected_mean;

  // Veto span, kept here as the last index E of the vetoed block
  logic accept_block_first;
  logic have_block;
  logic [INDEX_W-1:0] last_block_index;
  logic stream_start;
  logic span_model_valid;
  logic signed [WIDE_W-1:0] span_model_end;
  logic span_taken_valid;
  logic signed [WIDE_W-1:0] span_taken_end;
  logic block_span_valid;
  logic signed [WIDE_W-1:0] block_span_end;
  logic signed [WIDE_W-1:0] block_first;
  logic signed [WIDE_W-1:0] trial_reach;
  logic trial_in_span;
  logic span_queue[SPAN_QUEUE_DEPTH];
  logic [SPAN_PTR_W-1:0] span_wr_ptr;
  logic [SPAN_PTR_W-1:0] span_rd_ptr;
  logic [SPAN_PTR_W:0] span_level;
  logic span_expected;

  // Tier spans, kept as the last tier sample E of the vetoed block and that block's index
  logic base_block_first;
  logic tier_block_first;
  logic base_span_set;
  logic [NUM_TIERS-1:0] tier_span_hit;
  logic [NUM_TIERS-1:0] have_tier;
  logic [INDEX_W-1:0] last_tier_index[NUM_TIERS];
  logic [NUM_TIERS-1:0] tier_span_valid;
  logic signed [WIDE_W-1:0] tier_span_end[NUM_TIERS];
  logic [INDEX_W-1:0] tier_span_block[NUM_TIERS];
  logic tier_stream_start;
  logic pass_tier_span_valid;
  logic signed [WIDE_W-1:0] pass_tier_span_end;
  logic signed [WIDE_W-1:0] pass_period_first;
  logic [TIER_W-1:0] pass_tier;
  logic pass_close;
  logic [2:0] sample_part;
  logic sample_close;
  logic tier_trial_in_span;
  logic pass_tier_span_valid_q;
  logic signed [WIDE_W-1:0] pass_tier_span_end_q;
  logic last_of_trial;
  int sample_tier;

  // Last tier sample of the block at this index, for tier index k
  function automatic logic signed [WIDE_W-1:0] tier_end(input logic [INDEX_W-1:0] index,
                                                        input int k);
    logic [INDEX_W-1:0] tier_index;
    tier_index = index >> (k + 1);
    return WIDE_W'(tier_index) + WIDE_W'(BLOCK_SPECTRA >> (k + 1)) - WIDE_W'(1);
  endfunction

  assign accept_block_first = dd_valid && dd_ready && expect_block_first;
  assign base_block_first = accept_block_first && sample.tier == '0;
  assign tier_block_first = accept_block_first && sample.tier != '0;
  assign base_span_set = span_set && span_tier == '0;
  assign stream_start = !have_block ||
      sample.block_index != last_block_index + INDEX_W'(BLOCK_SPECTRA);

  // A release in the cycle of a block start counts for that block, unless the block starts the
  // stream
  assign span_taken_valid = base_span_set || span_model_valid;
  assign span_taken_end = base_span_set ?
      WIDE_W'(span_index) + WIDE_W'(BLOCK_SPECTRA - 1) : span_model_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_block <= 1'b0;
      span_model_valid <= 1'b0;
      block_span_valid <= 1'b0;
    end else begin
      if (base_block_first) begin
        have_block <= 1'b1;
        block_span_valid <= span_taken_valid && !stream_start;
      end
      if (base_block_first && stream_start) span_model_valid <= 1'b0;
      else if (base_span_set) span_model_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (base_block_first) begin
      last_block_index <= sample.block_index;
      block_first <= WIDE_W'(sample.block_index);
      block_span_end <= span_taken_end;
    end
    if (base_span_set) span_model_end <= span_taken_end;
  end

  // Follow each tier's stream by the first index of its passes. A base storm veto sets every
  // tier's span, which a tier's stream start clears unless the veto is of the same block.
  always_comb begin
    sample_tier = int'(sample.tier);
    for (int k = 0; k < NUM_TIERS; k++) begin
      tier_span_hit[k] = span_set && (span_tier == '0 || int'(span_tier) == k + 1);
    end
    sample_part = 3'(sample.block_index[BLOCK_W+:3] & 3'((1 << sample_tier) - 1));
    sample_close = sample.tier == '0 || int'(sample_part) == (1 << sample_tier) - 1;
    tier_stream_start = 1'b1;
    pass_tier_span_valid = 1'b0;
    pass_tier_span_end = '0;
    for (int k = 0; k < NUM_TIERS; k++) begin
      if (sample_tier == k + 1) begin
        tier_stream_start = !have_tier[k] ||
            sample.block_index != last_tier_index[k] + INDEX_W'(BLOCK_SPECTRA);
        pass_tier_span_valid = tier_span_hit[k] || (tier_span_valid[k] &&
            !(tier_stream_start && tier_span_block[k] != sample.block_index));
        pass_tier_span_end = tier_span_hit[k] ? tier_end(span_index, k) : tier_span_end[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_tier <= '0;
      tier_span_valid <= '0;
    end else begin
      for (int k = 0; k < NUM_TIERS; k++) begin
        if (tier_block_first && sample_tier == k + 1) begin
          have_tier[k] <= 1'b1;
          last_tier_index[k] <= sample.block_index;
        end
        if (tier_span_hit[k]) begin
          tier_span_valid[k] <= 1'b1;
          tier_span_end[k]   <= tier_end(span_index, k);
          tier_span_block[k] <= span_index;
        end else if (base_block_first && stream_start) begin
          tier_span_valid[k] <= 1'b0;
        end else if (tier_block_first && sample_tier == k + 1 && tier_stream_start &&
                     tier_span_block[k] != sample.block_index) begin
          tier_span_valid[k] <= 1'b0;
        end
      end
    end
  end

  // Take the rules of the pass at its first sample
  always_ff @(posedge clk) begin
    if (accept_block_first) begin
      pass_tier <= sample.tier;
      pass_close <= sample_close;
      pass_tier_span_valid_q <= pass_tier_span_valid;
      pass_tier_span_end_q <= pass_tier_span_end;
      pass_period_first <= WIDE_W'(sample.block_index >> sample_tier) -
          WIDE_W'(sample_part) * WIDE_W'(BLOCK_SPECTRA >> sample_tier);
    end
  end

  // Decide each trial's rule from its block's first index and its sweep, in full width. A tier
  // trial reaches back from the first tier sample of its super-block.
  assign trial_reach = block_first - WIDE_W'(sample.sweep);
  assign trial_in_span = block_span_valid && trial_reach <= block_span_end;
  assign tier_trial_in_span = pass_tier_span_valid_q &&
      pass_period_first - WIDE_W'(sample.sweep) <= pass_tier_span_end_q;

  // Only trials whose statistics are formed reach the finalization unit
  assign last_of_trial = dd_valid && dd_ready && sample.dm_last && pass_close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_wr_ptr <= '0;
      span_rd_ptr <= '0;
      span_level  <= '0;
    end else begin
      if (last_of_trial) span_wr_ptr <= span_wr_ptr + 1'b1;
      if (fin_pop) span_rd_ptr <= span_rd_ptr + 1'b1;
      span_level <= span_level + (SPAN_PTR_W + 1)'(last_of_trial) - (SPAN_PTR_W + 1)'(fin_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (last_of_trial)
      span_queue[span_wr_ptr] <= pass_tier == '0 ? trial_in_span : tier_trial_in_span;
  end

  assign span_expected = span_queue[span_rd_ptr];

  // Recount the limit on the mean from the queue head and the held quotient
  always_comb begin
    block_mean   = fin_negative ? -longint'(fin_mean_abs) : longint'(fin_mean_abs);
    mean_limit   = longint'(fin_use_sigma) >>> 2;
    mean_upper   = (fin_use_mu > 0 ? longint'(fin_use_mu) : 0) + mean_limit;
    mean_lower   = (fin_use_mu < 0 ? longint'(fin_use_mu) : 0) - mean_limit;
    limited_mean = block_mean;
    if (fin_use_valid && block_mean > mean_upper) limited_mean = mean_upper;
    if (fin_use_valid && block_mean < mean_lower) limited_mean = mean_lower;
  end

  assign written_mean  = longint'(signed'(state_word[MU_W-1:0]));
  assign expected_mean = !fin_stats_ok ? 0 : span_expected ? block_mean : limited_mean;

  // Hold the range of the trial being written
  always_ff @(posedge clk) begin
    if (fin_pop) begin
      popped_upper <= mean_upper;
      popped_lower <= mean_lower;
    end
  end

  // Recount the noise-step rule from the queue head
  assign heavy_tail = 256 * int'(fin_outliers) > int'(out_frac) * int'(fin_total);

  always_comb begin
    old_bank_busy = 1'b0;
    for (int i = 1; i <= STAGES; i++) begin
      if (stage_valid[i] && stage_sel[i] != active_sel) old_bank_busy = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  default disable iff (!$sampled(
      rst_n
  ));

  // Samples from stage 2
  dd_held :
  assert property (dd_valid && !dd_ready |=> dd_valid && $stable(sample));

  dd_first_marks :
  assert property (dd_valid && dd_ready |-> sample.dm_first == expect_dm_first);

  dd_time_order :
  assert property (dd_valid && dd_ready |->
                   sample.time_offset == (expect_dm_first ? '0 : last_time + 1'b1));

  dd_dm_order :
  assert property (dd_valid && dd_ready && !expect_dm_first |-> sample.dm == last_dm);

  // Compare with the identity operator, because stage 2 may leave the sweep unknown for a
  // whole trial
  dd_sweep_constant :
  assert property (dd_valid && dd_ready && !expect_dm_first |-> sample.sweep === last_sweep);

  dd_block_first_dm :
  assert property (dd_valid && dd_ready && expect_block_first |-> sample.dm == '0);

  dd_block_last :
  assert property (dd_valid && dd_ready && sample.block_last |-> sample.dm_last &&
                   sample.dm == DM_W'(sample.tier == '0 ? NUM_DMS - 1 : NUM_TIER_DMS - 1));

  // A tier pass holds the lead-in and the block's tier samples of each trial
  dd_tier_trial :
  assert property (dd_valid && dd_ready && sample.tier != '0 |->
                   int'(sample.dm) < NUM_TIER_DMS &&
                   int'(sample.time_offset) < LEAD_SAMPLES + (BLOCK_SPECTRA >> sample.tier) &&
                   sample.dm_last == (int'(sample.time_offset) ==
                   LEAD_SAMPLES + (BLOCK_SPECTRA >> sample.tier) - 1));

  // Tier passes follow the base pass of their block
  dd_tier_after_base :
  assert property (tier_block_first |-> have_block && sample.block_index == last_block_index);

  dd_tier_constant :
  assert property (dd_valid && dd_ready && !expect_block_first |-> sample.tier == pass_tier);

  // No hit comes from a lead-in sample
  hit_after_lead_in :
  assert property (hit_valid && hit.kind == HIT_HIT && hit.tier != '0 |->
                   int'(hit.time_offset) >= LEAD_SAMPLES);

  // Hit stream
  hit_held :
  assert property (hit_valid && !hit_ready |=> hit_valid && $stable(hit));

  hit_block_end_sweep :
  assert property (hit_valid && hit.kind == HIT_BLOCK_END |-> hit.sweep == '0);

  hit_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !hit_valid);

  // Queues
  hit_no_overflow :
  assert property (hit_push |-> hit_count < ($clog2(HIT_DEPTH) + 1)'(HIT_DEPTH) || hit_pop);

  hit_no_underflow :
  assert property (hit_pop |-> hit_count != '0);

  out_no_overflow :
  assert property (out_push |-> out_count < ($clog2(OUT_DEPTH) + 1)'(OUT_DEPTH) || out_pop);

  out_no_underflow :
  assert property (out_pop |-> out_count != '0);

  fin_no_overflow :
  assert property (fin_push |-> int'(fin_level) < FIN_DEPTH);

  // Thresholds of the next trial never overwrite those of samples still in flight
  bank_free :
  assert property (bank_write |-> !old_bank_busy);

  table_reads :
  assert property (thresh_en |-> prep_state == PREP_TABLE);

  block_start_pulse :
  assert property (block_start |-> dd_valid && dd_ready && expect_block_first);

  // One-port RAMs of the prefetch
  tail_port_shared :
  assert property (!(tail_rd && tail_wr));

  // Tail words are written between fetches, so no write holds the prefetch
  tail_write_apart :
  assert property (tail_wr |-> !(prep_state == PREP_FETCH && fetch_count[LANE_W-1:0] == '0));

  // Statistics written with the clip off only when invalid or after too many outliers
  clip_off_rule :
  assert property (fin_pop |=> state_word[STATE_W-1] == $past(!fin_stats_ok || heavy_tail));

  // Mean written as the block mean, limited to its range outside the span of a storm veto, or 0
  // when invalid
  mean_limit_rule :
  assert property (fin_pop |=> written_mean == $past(expected_mean));

  mean_within_range :
  assert property (fin_pop && fin_stats_ok && fin_use_valid && !span_expected |=>
                   written_mean <= popped_upper && written_mean >= popped_lower);

  mean_unheld_in_span :
  assert property (fin_pop && fin_stats_ok && span_expected |=> written_mean == $past(block_mean));

  // The span is kept as a count of blocks, which holds only while each storm release names the
  // block that was started last
  span_of_last_block :
  assert property (span_set |-> have_block && span_index == last_block_index);

  span_flag_rule :
  assert property (fin_pop |-> fin_span == span_expected);

  span_queue_no_overflow :
  assert property (int'(span_level) <= SPAN_QUEUE_DEPTH);

  span_queue_no_underflow :
  assert property (fin_pop |-> span_level != '0);

  outliers_within_block :
  assert property (fin_pop |-> int'(fin_outliers) <= int'(fin_total) &&
                   int'(fin_total) <= BLOCK_SPECTRA);

  state_port_shared :
  assert property (!(state_rd && state_wr));

  acc_port_shared :
  assert property (!(acc_rd && acc_wr));

  seen_settled :
  assert property (state_rd |-> !seen_update);

  // The start sums are selected a stage ahead and must still be those of the trial's bank
  start_acc_of_bank :
  assert property (start_acc_first |-> start_acc_current);

  // The mean is scaled a stage ahead of the threshold add, so it must hold across that stage
  threshold_mean_held :
  assert property (thresh_done |-> $stable(shadow_mu));

  // The negated sum of a finished trial, formed beside the sum
  trial_sum1_negated_rule :
  assert property (trial_push |-> trial_sum1_negated == -trial_sum1);

endmodule

bind chl_bxs chl_bxs_chk #(
    .NUM_COARSE(NUM_COARSE)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dd_valid(dd_in.valid),
    .dd_ready(dd_in.ready),
    .sample(dd_in.sample),
    .hit_valid(hit_out.valid),
    .hit_ready(hit_out.ready),
    .hit(hit_out.hit),
    .thresh_en(thresh_rd.en),
    .expect_dm_first(expect_dm_first),
    .expect_block_first(expect_block_first),
    .last_time(u_search.stage_time[1]),
    .last_dm(u_search.stage_dm[1]),
    .last_sweep(u_search.stage_sweep[1]),
    .prep_state(u_prep.prep_state),
    .fetch_count(u_prep.fetch_count),
    .active_sel(active_sel),
    .stage_valid(u_search.stage_valid),
    .stage_sel(u_search.stage_sel),
    .bank_write(u_prep.thresh_valid[1]),
    .hit_push(u_queue.hit_push),
    .hit_pop(u_queue.hit_pop),
    .hit_count(u_queue.hit_count),
    .out_push(u_queue.out_push),
    .out_pop(u_queue.out_pop),
    .out_count(u_queue.out_count),
    .fin_push(u_search.fin_push),
    .fin_level(fin_level),
    .block_start(block_start),
    .tail_rd(u_prep.tail_rd_en),
    .tail_wr(u_prep.tail_wr_en),
    .state_rd(u_prep.state_rd_en),
    .state_wr(u_prep.state_wr_en),
    .seen_update(u_prep.seen_set || u_prep.seen_clear),
    .out_frac(cfg.bxs_out_frac),
    .fin_pop(u_fin.pop),
    .fin_stats_ok(u_fin.stats_ok),
    .fin_outliers(u_fin.head.outliers),
    .fin_total(u_fin.head.total),
    .fin_use_valid(u_fin.head.use_valid),
    .fin_use_mu(u_fin.head.use_mu),
    .fin_use_sigma(u_fin.head.use_sigma),
    .fin_negative(u_fin.head.negative),
    .fin_mean_abs(u_fin.mean_abs),
    .fin_span(u_fin.head.span),
    .state_word(u_fin.state_wr_data),
    .span_set(span_set),
    .span_tier(span_tier),
    .span_index(span_index),
    .acc_rd(u_prep.acc_rd_en),
    .acc_wr(u_prep.acc_wr_en),
    .start_acc_first(u_search.stage_valid[3] && u_search.stage_first[3]),
    .start_acc_current(u_search.start_acc == bank.acc[u_search.stage_sel[3]]),
    .thresh_done(u_prep.thresh_valid[4]),
    .shadow_mu(u_prep.shadow_mu),
    .trial_push(trial.push),
    .trial_sum1(trial.sum1),
    .trial_sum1_negated(trial.sum1_negated)
);

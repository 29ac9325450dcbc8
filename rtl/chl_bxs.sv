// Boxcar search

module chl_bxs
  import chl_pkg::*;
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
  localparam int LEAD_SAMPLES = MAX_WIDTH;
  localparam int X_W = S2_SUM_W;
  localparam int BOX_W = 24;
  localparam int MU_W = 27;
  localparam int SIGMA_W = 26;
  localparam int STATE_W = MU_W + SIGMA_W + 2;
  localparam int DIVISOR_W = 29;
  localparam int TH_W = 40;
  localparam int EXCESS_W = 34;
  localparam int IRT_W = 17;
  localparam int SCORE_W = EXCESS_W - 1 + IRT_W;
  localparam int CLIP_W = SIGMA_W + 8;
  localparam int DEV_W = MU_W + 1;
  localparam int COUNT_W = 9;
  localparam int SUM1_W = 27;
  localparam int SUM2_W = 43;
  localparam int SUM2_SEGMENT_W = 11;
  localparam int SUM2_SEGMENTS = (SUM2_W + SUM2_SEGMENT_W - 1) / SUM2_SEGMENT_W;
  localparam int SUM2_PADDED_W = SUM2_SEGMENTS * SUM2_SEGMENT_W;
  localparam int EXCESS_SEGMENT_W = 9;
  localparam int EXCESS_SEGMENTS = (EXCESS_W + EXCESS_SEGMENT_W - 1) / EXCESS_SEGMENT_W;
  localparam int EXCESS_PADDED_W = EXCESS_SEGMENTS * EXCESS_SEGMENT_W;
  localparam int SQUARE_W = 2 * X_W;
  localparam int NUM_W = 55;
  localparam int QUO_W = 39;
  localparam int SNR_NUM_W = EXCESS_W + 8;
  localparam int SAT_SHIFT = 16;
  localparam int HIT_DEPTH = 8;
  localparam int HIT_PTR_W = $clog2(HIT_DEPTH);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int FIN_DEPTH = 4;
  localparam int FIN_LEVEL_W = $clog2(FIN_DEPTH + 1);
  localparam int STAGES = 7;
  localparam int SPAN_GAP_W = SWEEP_W - BLOCK_W + 1;
  localparam int SPAN_LIMIT_W = SWEEP_W + 3;

  typedef enum logic [2:0] {
    OP_HIT,
    OP_DM_END,
    OP_BLOCK_END,
    OP_MEAN,
    OP_VAR
  } op_e;

  typedef struct packed {
    logic valid;
    logic [WIDTH_CODE_W-1:0] code;
    logic [SCORE_W-1:0] score;
    logic [EXCESS_W-1:0] excess;
  } pick_t;

  typedef struct packed {
    hit_kind_e kind;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic [WIDTH_CODE_W-1:0] code;
    logic fault;
    logic slot;
    logic [SNR_NUM_W-1:0] numerator;
    logic [DIVISOR_W-1:0] divisor;
  } entry_t;

  typedef struct packed {
    op_e op;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic [WIDTH_CODE_W-1:0] code;
    logic fault;
    logic slot;
    logic saturated;
  } div_tag_t;

  localparam int DIV_TAG_W = $bits(div_tag_t);

  // Sums of a trial, kept between the passes of a tier super-block
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] outliers;
    logic signed [SUM1_W-1:0] sum1;
    logic [SUM2_W-1:0] sum2;
  } acc_t;

  localparam int ACC_W = $bits(acc_t);

  function automatic logic [STATE_AW-1:0] state_address(input logic [TIER_W-1:0] tier,
                                                        input logic [DM_AW-1:0] dm);
    if (tier == '0) return STATE_AW'(dm);
    return {3'(tier) + 3'd1, dm[TIER_AW-1:0]};
  endfunction

  function automatic logic [IRT_W-1:0] inverse_root_width(input int code);
    case (code)
      0: return 17'd65536;
      1: return 17'd46341;
      2: return 17'd32768;
      3: return 17'd23170;
      4: return 17'd16384;
      5: return 17'd11585;
      default: return 17'd8192;
    endcase
  endfunction

  // Add in segments of 11 bits that form the sum both with and without a carry in, so the
  // carry crosses each segment through one multiplexer
  function automatic logic [SUM2_W-1:0] add_sum2(input logic [SUM2_W-1:0] left,
                                                 input logic [SUM2_W-1:0] right);
    logic [SUM2_PADDED_W-1:0] left_padded;
    logic [SUM2_PADDED_W-1:0] right_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding above the top segment is not returned
    logic [SUM2_PADDED_W-1:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SUM2_SEGMENT_W:0] plain;
    logic [SUM2_SEGMENT_W:0] carried;
    logic carry;
    left_padded = SUM2_PADDED_W'(left);
    right_padded = SUM2_PADDED_W'(right);
    carry = 1'b0;
    for (int s = 0; s < SUM2_SEGMENTS; s++) begin
      plain = {1'b0, left_padded[s*SUM2_SEGMENT_W+:SUM2_SEGMENT_W]} +
          {1'b0, right_padded[s*SUM2_SEGMENT_W+:SUM2_SEGMENT_W]};
      carried = {1'b0, left_padded[s*SUM2_SEGMENT_W+:SUM2_SEGMENT_W]} +
          {1'b0, right_padded[s*SUM2_SEGMENT_W+:SUM2_SEGMENT_W]} + (SUM2_SEGMENT_W + 1)'(1);
      result[s*SUM2_SEGMENT_W+:SUM2_SEGMENT_W] =
          carry ? carried[SUM2_SEGMENT_W-1:0] : plain[SUM2_SEGMENT_W-1:0];
      carry = carry ? carried[SUM2_SEGMENT_W] : plain[SUM2_SEGMENT_W];
    end
    return SUM2_W'(result);
  endfunction

  // Subtract in segments of 9 bits in the same way
  function automatic logic [EXCESS_W-1:0] subtract_excess(input logic [EXCESS_W-1:0] minuend,
                                                          input logic [EXCESS_W-1:0] subtrahend);
    logic [EXCESS_PADDED_W-1:0] minuend_padded;
    logic [EXCESS_PADDED_W-1:0] subtrahend_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding above the top segment is not returned
    logic [EXCESS_PADDED_W-1:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [EXCESS_SEGMENT_W:0] plain;
    logic [EXCESS_SEGMENT_W:0] borrowed;
    logic borrow;
    minuend_padded = EXCESS_PADDED_W'(minuend);
    subtrahend_padded = EXCESS_PADDED_W'(subtrahend);
    borrow = 1'b0;
    for (int s = 0; s < EXCESS_SEGMENTS; s++) begin
      plain = {1'b0, minuend_padded[s*EXCESS_SEGMENT_W+:EXCESS_SEGMENT_W]} -
          {1'b0, subtrahend_padded[s*EXCESS_SEGMENT_W+:EXCESS_SEGMENT_W]};
      borrowed = {1'b0, minuend_padded[s*EXCESS_SEGMENT_W+:EXCESS_SEGMENT_W]} -
          {1'b0, subtrahend_padded[s*EXCESS_SEGMENT_W+:EXCESS_SEGMENT_W]} -
          (EXCESS_SEGMENT_W + 1)'(1);
      result[s*EXCESS_SEGMENT_W+:EXCESS_SEGMENT_W] =
          borrow ? borrowed[EXCESS_SEGMENT_W-1:0] : plain[EXCESS_SEGMENT_W-1:0];
      borrow = borrow ? borrowed[EXCESS_SEGMENT_W] : plain[EXCESS_SEGMENT_W];
    end
    return EXCESS_W'(result);
  endfunction

  function automatic pick_t pick(input pick_t narrow, input pick_t wide);
    if (narrow.valid && (!wide.valid || narrow.score >= wide.score)) return narrow;
    return wide;
  endfunction

  // Stream position
  logic accept;
  logic advance;
  logic expect_dm_first;
  logic expect_block_first;
  logic active_sel;
  logic block_slot;
  logic [INDEX_W-1:0] slot_index[2];
  logic [1:0] slot_flush;
  logic marker_dm_end;
  logic marker_block_end;
  logic [DM_W-1:0] marker_dm;
  logic [SWEEP_W-1:0] marker_sweep;
  logic marker_fault;
  logic marker_slot;

  // Veto span
  logic stream_start;
  logic span_valid;
  logic [SPAN_GAP_W-1:0] span_gap;
  logic [1:0] slot_span_valid;
  logic [SPAN_GAP_W-1:0] slot_span_gap[2];
  logic push_span;
  logic base_span;
  logic base_start;
  logic base_span_set;

  // Tier passes
  logic [TIER_W-1:0] slot_tier[2];
  logic [1:0] slot_close;
  logic [1:0] slot_tier_span;
  logic [1:0] slot_tier_span_all;
  logic [SPAN_LIMIT_W-1:0] slot_tier_span_limit[2];
  logic pass_start;
  logic pass_restart;
  logic pass_fresh;
  logic pass_resume;
  logic pass_close;
  logic pass_span_valid;
  logic pass_span_all;
  logic [SPAN_LIMIT_W-1:0] pass_span_limit;
  logic tier_span;
  logic lead_sample;
  logic lead_out;
  acc_t bank_acc[2];
  acc_t start_acc;
  logic acc_wr_en;
  logic [ACC_AW-1:0] acc_wr_addr;
  acc_t acc_wr_data;

  // Next trial and its thresholds
  logic prep_ready;
  logic old_in_flight;
  logic [BOX_W-1:0] shadow_sum[MAX_WIDTH];
  logic [MAX_WIDTH-2:0] shadow_flag;
  logic signed [MU_W-1:0] bank_mu[2];
  logic [1:0] bank_valid;
  logic [1:0] bank_clip_off;
  logic [CLIP_W-1:0] bank_clip[2];
  logic [DIVISOR_W-1:0] bank_divisor[2][NUM_WIDTHS];
  logic signed [TH_W-1:0] bank_threshold[2][NUM_WIDTHS];

  // Prefix-sum history
  logic [BOX_W-1:0] hist_sum[MAX_WIDTH+1];
  logic [MAX_WIDTH-1:0] hist_flag;
  logic [BOX_W-1:0] source_sum[MAX_WIDTH];
  logic [MAX_WIDTH-2:0] source_flag;
  logic [BOX_W-1:0] newest_sum;

  // Sample pipeline
  logic [STAGES:1] stage_valid;
  logic [STAGES:1] stage_sel;
  logic [STAGES:1] stage_first;
  logic [STAGES:1] stage_last;
  logic [STAGES:1] stage_block_last;
  logic [STAGES:1] stage_fault;
  logic [STAGES:1] stage_slot;
  logic [STAGES:1] stage_lead;
  logic [DM_W-1:0] stage_dm[1:STAGES];
  logic [SWEEP_W-1:0] stage_sweep[1:STAGES];
  logic [BLOCK_W-1:0] stage_time[1:STAGES];
  logic signed [X_W-1:0] s1_x;
  logic s1_flag;
  logic signed [X_W-1:0] s2_x;
  logic s2_flag;
  logic [BOX_W-1:0] s2_box[NUM_WIDTHS];
  logic [NUM_WIDTHS-1:0] s2_box_ok;
  logic signed [DEV_W-1:0] s2_dev;
  logic signed [DEV_W-1:0] s2_dev_negated;
  logic signed [X_W-1:0] s3_x;
  logic s3_flag;
  logic s3_in_clip;
  logic [NUM_WIDTHS-1:0] s3_pass;
  logic signed [EXCESS_W-1:0] s3_excess[NUM_WIDTHS];
  logic [SQUARE_W-1:0] s3_square;
  logic [NUM_WIDTHS-1:0] s4_pass;
  logic [EXCESS_W-1:0] s4_excess[NUM_WIDTHS];
  logic [NUM_WIDTHS-1:0] s5_pass;
  logic [EXCESS_W-1:0] s5_excess[NUM_WIDTHS];
  logic [SCORE_W-1:0] s5_score[NUM_WIDTHS];
  pick_t width_pick[NUM_WIDTHS];
  pick_t s5_pick[4];
  logic [DIVISOR_W-1:0] best_divisor;
  pick_t s6_pick[4];
  pick_t s6_best[2];
  pick_t s7_pick[2];
  /* verilator lint_off UNUSEDSIGNAL */
  // The score of the winner is not needed once it has been picked
  pick_t best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [X_W-1:0] magnitude;

  // Accumulators
  logic [COUNT_W-1:0] acc_count;
  logic [COUNT_W-1:0] acc_outliers;
  logic signed [SUM1_W-1:0] acc_sum1;
  logic [SUM2_W-1:0] acc_sum2;
  logic [COUNT_W-1:0] next_count;
  logic [COUNT_W-1:0] next_outliers;
  logic signed [SUM1_W-1:0] next_sum1;
  logic [SUM2_W-1:0] next_sum2;
  logic take;
  logic reject;
  logic fin_push;
  logic [FIN_LEVEL_W-1:0] fin_level;

  // Hit queue and divider
  entry_t hit_fifo[HIT_DEPTH];
  logic [HIT_PTR_W-1:0] hit_wr_ptr;
  logic [HIT_PTR_W-1:0] hit_rd_ptr;
  logic [HIT_PTR_W:0] hit_count;
  logic hit_push;
  logic hit_pop;
  entry_t hit_entry;
  entry_t hit_head;
  logic div_enable;
  logic div_in_valid;
  logic [NUM_W-1:0] div_numerator;
  logic [DIVISOR_W-1:0] div_denominator;
  div_tag_t div_in_tag;
  logic div_out_valid;
  logic [QUO_W-1:0] div_quotient;
  logic [DIV_TAG_W-1:0] div_out_bits;
  div_tag_t div_out_tag;
  logic head_saturated;
  logic fin_request;
  logic fin_request_var;
  logic [NUM_W-1:0] fin_numerator;
  logic [DIVISOR_W-1:0] fin_denominator;
  logic fin_grant;
  logic state_wr_en;
  logic [STATE_AW-1:0] state_wr_addr;
  logic [STATE_W-1:0] state_wr_data;

  // Output queue
  hit_t out_fifo[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_PTR_W:0] out_count;
  logic out_push;
  logic out_pop;
  hit_t out_record;

  // Accept a sample. The hit queue keeps two places free, so the pipeline can stop on a registered
  // count. A pending marker lets the pipeline move on while a lead-in sample leaves it, because
  // that sample raises no hit.
  assign lead_out = stage_valid[STAGES] && stage_lead[STAGES];
  assign advance = (lead_out || (!marker_dm_end && !marker_block_end)) &&
      hit_count <= (HIT_PTR_W + 1)'(HIT_DEPTH - 2);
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
      slot_index[!block_slot] <= dd_in.sample.block_index;
      slot_flush[!block_slot] <= dd_in.sample.flush;
      slot_tier[!block_slot]  <= dd_in.sample.tier;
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
    if (!rst_n) slot_span_valid <= '0;
    else if (base_start)
      slot_span_valid[!block_slot] <= (span_valid || base_span_set) && !stream_start;
  end

  always_ff @(posedge clk) begin
    if (base_start) slot_span_gap[!block_slot] <= base_span_set ? '0 : span_gap;
  end

  // Test each trial's sweep against its block's span as the trial ends
  assign base_span = slot_span_valid[stage_slot[3]] &&
      {1'b0, stage_sweep[3]} > {slot_span_gap[stage_slot[3]], BLOCK_W'(0)};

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
      slot_close <= '1;
      slot_tier_span <= '0;
    end else if (block_start) begin
      slot_close[!block_slot] <= dd_in.sample.tier == '0 || pass_close;
      slot_tier_span[!block_slot] <= dd_in.sample.tier != '0 && pass_span_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      slot_tier_span_all[!block_slot]   <= pass_span_all;
      slot_tier_span_limit[!block_slot] <= pass_span_limit;
    end
  end

  assign tier_span = slot_tier_span[stage_slot[3]] && (slot_tier_span_all[stage_slot[3]] ||
      SPAN_LIMIT_W'(stage_sweep[3]) > slot_tier_span_limit[stage_slot[3]]);
  assign push_span = slot_tier[stage_slot[3]] == '0 ? base_span : tier_span;

  // Extend the prefix sums by the new sample. They wrap at 24 bits, which never shows because
  // only differences over at most 64 samples are used.
  always_comb begin
    for (int i = 0; i < MAX_WIDTH; i++) begin
      source_sum[i] = expect_dm_first ? shadow_sum[i] : hist_sum[i];
    end
    source_flag = expect_dm_first ? shadow_flag : hist_flag[MAX_WIDTH-2:0];
    newest_sum  = source_sum[0] + BOX_W'(signed'(dd_in.sample.value));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hist_flag <= '1;
    else if (accept) hist_flag <= {source_flag, dd_in.sample.flag};
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hist_sum[0] <= newest_sum;
      for (int i = 1; i <= MAX_WIDTH; i++) hist_sum[i] <= source_sum[i-1];
    end
  end

  // Let the next trial's thresholds in once the old ones have drained
  always_comb begin
    old_in_flight = 1'b0;
    for (int i = 1; i <= STAGES; i++) begin
      if (stage_valid[i] && stage_sel[i] != active_sel) old_in_flight = 1'b1;
    end
  end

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
      .bank_mu(bank_mu),
      .bank_valid(bank_valid),
      .bank_clip_off(bank_clip_off),
      .bank_clip(bank_clip),
      .bank_divisor(bank_divisor),
      .bank_threshold(bank_threshold),
      .bank_acc(bank_acc)
  );

  // Register the sample beside its history. Lead-in samples of a tier pass raise no hit and are
  // not accumulated.
  assign lead_sample = dd_in.sample.tier != '0 && dd_in.sample.time_offset < BLOCK_W'(LEAD_SAMPLES);

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else if (advance) stage_valid <= {stage_valid[STAGES-1:1], accept};
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_x <= dd_in.sample.value;
      s1_flag <= dd_in.sample.flag;
      stage_dm[1] <= dd_in.sample.dm;
      stage_sweep[1] <= dd_in.sample.sweep;
      stage_time[1] <= dd_in.sample.time_offset;
      stage_first[1] <= expect_dm_first;
      stage_last[1] <= dd_in.sample.dm_last;
      stage_block_last[1] <= dd_in.sample.block_last;
      stage_fault[1] <= dd_in.sample.fault;
      stage_sel[1] <= expect_dm_first ? !active_sel : active_sel;
      stage_slot[1] <= expect_block_first ? !block_slot : block_slot;
      stage_lead[1] <= lead_sample;
    end
    if (advance) begin
      for (int i = 2; i <= STAGES; i++) begin
        stage_dm[i] <= stage_dm[i-1];
        stage_sweep[i] <= stage_sweep[i-1];
        stage_time[i] <= stage_time[i-1];
        stage_first[i] <= stage_first[i-1];
        stage_last[i] <= stage_last[i-1];
        stage_block_last[i] <= stage_block_last[i-1];
        stage_fault[i] <= stage_fault[i-1];
        stage_sel[i] <= stage_sel[i-1];
        stage_slot[i] <= stage_slot[i-1];
        stage_lead[i] <= stage_lead[i-1];
      end
    end
  end

  // Form the boxcars and the deviation from the mean
  assign magnitude = s1_x[X_W-1] ? X_W'(-s1_x) : X_W'(s1_x);

  chl_bxs_mul #(
      .A_W(X_W),
      .B_W(X_W)
  ) u_square (
      .clk(clk),
      .enable(advance),
      .a(magnitude),
      .b(magnitude),
      .product(s3_square)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < NUM_WIDTHS; k++) begin
        s2_box[k] <= hist_sum[0] - hist_sum[1<<k];
        s2_box_ok[k] <= ~|(hist_flag & MAX_WIDTH'((65'(1) << (1 << k)) - 1));
      end
      s2_dev <= DEV_W'(signed'({s1_x, 8'd0})) - DEV_W'(bank_mu[stage_sel[1]]);
      s2_dev_negated <= DEV_W'(bank_mu[stage_sel[1]]) - DEV_W'(signed'({s1_x, 8'd0}));
      s2_x <= s1_x;
      s2_flag <= s1_flag;
    end
  end

  // Test the thresholds and the clip
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < NUM_WIDTHS; k++) begin
        s3_pass[k] <= s2_box_ok[k] && bank_valid[stage_sel[2]] && !stage_lead[2] &&
            TH_W'(signed'({s2_box[k], 8'd0})) > bank_threshold[stage_sel[2]][k];
        s3_excess[k] <= subtract_excess(
            EXCESS_W'(signed'({s2_box[k], 8'd0})), EXCESS_W'(bank_mu[stage_sel[2]]) <<< k
        );
      end
      s3_in_clip <= bank_clip_off[stage_sel[2]] ||
          CLIP_W'({s2_dev[DEV_W-1] ? s2_dev_negated : s2_dev, 4'd0}) <= bank_clip[stage_sel[2]];
      s3_x <= s2_x;
      s3_flag <= s2_flag;
    end
  end

  // Accumulate the statistics
  // Accumulate the statistics, from the sums of the earlier passes in a tier super-block
  assign start_acc = bank_acc[stage_sel[3]];
  assign take = stage_valid[3] && !s3_flag && s3_in_clip && !stage_lead[3];
  assign reject = stage_valid[3] && !s3_flag && !s3_in_clip && !stage_lead[3];
  assign next_count = (stage_first[3] ? start_acc.count : acc_count) + COUNT_W'(take);
  assign next_outliers = (stage_first[3] ? start_acc.outliers : acc_outliers) + COUNT_W'(reject);
  assign next_sum1 = (stage_first[3] ? start_acc.sum1 : acc_sum1) + (take ? SUM1_W'(s3_x) : '0);
  assign next_sum2 = add_sum2(
      stage_first[3] ? start_acc.sum2 : acc_sum2, take ? SUM2_W'(s3_square) : '0
  );
  assign fin_push = advance && stage_valid[3] && stage_last[3] && slot_close[stage_slot[3]];

  // Keep the sums of a tier trial whose super-block goes on
  always_ff @(posedge clk) begin
    if (!rst_n) acc_wr_en <= 1'b0;
    else acc_wr_en <= advance && stage_valid[3] && stage_last[3] && !slot_close[stage_slot[3]];
  end

  always_ff @(posedge clk) begin
    if (advance && stage_valid[3] && stage_last[3]) begin
      acc_wr_addr <= {slot_tier[stage_slot[3]] - 1'b1, stage_dm[3][TIER_AW-1:0]};
      acc_wr_data <= '{
          count: next_count,
          outliers: next_outliers,
          sum1: next_sum1,
          sum2: next_sum2
      };
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stage_valid[3]) begin
      acc_count <= next_count;
      acc_outliers <= next_outliers;
      acc_sum1 <= next_sum1;
      acc_sum2 <= next_sum2;
    end
  end

  // Score every width with constant multipliers
  for (genvar k = 0; k < NUM_WIDTHS; k++) begin : g_score
    chl_bxs_mul #(
        .A_W(EXCESS_W - 1),
        .B_W(IRT_W)
    ) u_score (
        .clk(clk),
        .enable(advance),
        .a(s3_excess[k][EXCESS_W-2:0]),
        .b(inverse_root_width(k)),
        .product(s5_score[k])
    );
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_pass <= s3_pass;
      s5_pass <= s4_pass;
      for (int k = 0; k < NUM_WIDTHS; k++) begin
        s4_excess[k] <= s3_excess[k];
        s5_excess[k] <= s4_excess[k];
      end
    end
  end

  // Pick the best width, the narrower on a tie
  always_comb begin
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      width_pick[k].valid  = s5_pass[k];
      width_pick[k].code   = WIDTH_CODE_W'(k);
      width_pick[k].score  = s5_score[k];
      width_pick[k].excess = s5_excess[k];
    end
    for (int k = 0; k < 3; k++) s5_pick[k] = pick(width_pick[2*k], width_pick[2*k+1]);
    s5_pick[3] = width_pick[NUM_WIDTHS-1];
    s6_best[0] = pick(s6_pick[0], s6_pick[1]);
    s6_best[1] = pick(s6_pick[2], s6_pick[3]);
    best = pick(s7_pick[0], s7_pick[1]);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_pick <= s5_pick;
      s7_pick <= s6_best;
    end
  end

  // Queue the hit, then the scan markers
  always_comb begin
    best_divisor = '0;
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      if (best.code == WIDTH_CODE_W'(k)) best_divisor = bank_divisor[stage_sel[STAGES]][k];
    end
  end

  always_comb begin
    hit_entry = '0;
    hit_push  = 1'b0;
    if (advance && stage_valid[STAGES] && best.valid) begin
      hit_push = 1'b1;
      hit_entry.kind = HIT_HIT;
      hit_entry.dm = stage_dm[STAGES];
      hit_entry.sweep = stage_sweep[STAGES];
      hit_entry.time_offset = stage_time[STAGES];
      hit_entry.code = best.code;
      hit_entry.fault = stage_fault[STAGES];
      hit_entry.slot = stage_slot[STAGES];
      hit_entry.numerator = {best.excess, 8'd0};
      hit_entry.divisor = best_divisor;
    end else if (hit_count < (HIT_PTR_W + 1)'(HIT_DEPTH) && (marker_dm_end || marker_block_end)) begin
      hit_push = 1'b1;
      hit_entry.kind = marker_dm_end ? HIT_DM_END : HIT_BLOCK_END;
      hit_entry.dm = marker_dm;
      hit_entry.sweep = marker_dm_end ? marker_sweep : '0;
      hit_entry.fault = marker_fault;
      hit_entry.slot = marker_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_dm_end <= 1'b0;
      marker_block_end <= 1'b0;
    end else if (advance && stage_valid[STAGES] && stage_last[STAGES]) begin
      marker_dm_end <= 1'b1;
      marker_block_end <= stage_block_last[STAGES];
    end else if (hit_push && marker_dm_end) begin
      marker_dm_end <= 1'b0;
    end else if (hit_push && marker_block_end) begin
      marker_block_end <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stage_valid[STAGES] && stage_last[STAGES]) begin
      marker_dm <= stage_dm[STAGES];
      marker_sweep <= stage_sweep[STAGES];
      marker_fault <= stage_fault[STAGES];
      marker_slot <= stage_slot[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_wr_ptr <= '0;
      hit_rd_ptr <= '0;
      hit_count  <= '0;
    end else begin
      if (hit_push) hit_wr_ptr <= hit_wr_ptr + 1'b1;
      if (hit_pop) hit_rd_ptr <= hit_rd_ptr + 1'b1;
      hit_count <= hit_count + (HIT_PTR_W + 1)'(hit_push) - (HIT_PTR_W + 1)'(hit_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (hit_push) hit_fifo[hit_wr_ptr] <= hit_entry;
  end

  assign hit_head = hit_fifo[hit_rd_ptr];

  // Feed the divider, finalization first
  assign div_enable = out_count <= (OUT_PTR_W + 1)'(OUT_DEPTH - 2);
  assign fin_grant = div_enable && fin_request;
  assign hit_pop = div_enable && !fin_request && hit_count != '0;
  assign head_saturated = hit_head.kind == HIT_HIT &&
      NUM_W'(hit_head.numerator) >= NUM_W'({hit_head.divisor, SAT_SHIFT'(0)});

  always_comb begin
    div_in_valid = fin_grant || hit_pop;
    div_in_tag   = '0;
    if (fin_request) begin
      div_in_tag.op   = fin_request_var ? OP_VAR : OP_MEAN;
      div_numerator   = fin_numerator;
      div_denominator = fin_denominator;
    end else begin
      unique case (hit_head.kind)
        HIT_DM_END: div_in_tag.op = OP_DM_END;
        HIT_BLOCK_END: div_in_tag.op = OP_BLOCK_END;
        default: div_in_tag.op = OP_HIT;
      endcase
      div_in_tag.dm = hit_head.dm;
      div_in_tag.sweep = hit_head.sweep;
      div_in_tag.time_offset = hit_head.time_offset;
      div_in_tag.code = hit_head.code;
      div_in_tag.fault = hit_head.fault;
      div_in_tag.slot = hit_head.slot;
      div_in_tag.saturated = head_saturated;
      div_numerator = (hit_head.kind == HIT_HIT && !head_saturated) ? NUM_W'(hit_head.numerator) : '0;
      div_denominator = hit_head.kind == HIT_HIT ? hit_head.divisor : DIVISOR_W'(1);
    end
  end

  chl_bxs_div #(
      .NUM_W(NUM_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .TAG_W(DIV_TAG_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .enable(div_enable),
      .in_valid(div_in_valid),
      .numerator(div_numerator),
      .denominator(div_denominator),
      .in_tag(div_in_tag),
      .out_valid(div_out_valid),
      .quotient(div_quotient),
      .out_tag(div_out_bits)
  );

  assign div_out_tag = div_out_bits;

  // Finalize each trial's statistics against those in use. The width-1 divisor equals sigma in
  // use, because its root factor is exactly 4096.
  chl_bxs_fin #(
      .ADDR_W(STATE_AW),
      .COUNT_W(COUNT_W),
      .SUM1_W(SUM1_W),
      .SUM2_W(SUM2_W),
      .MU_W(MU_W),
      .SIGMA_W(SIGMA_W),
      .NUM_W(NUM_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .DEPTH(FIN_DEPTH)
  ) u_fin (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .push(fin_push),
      .push_addr(state_address(slot_tier[stage_slot[3]], stage_dm[3][DM_AW-1:0])),
      .push_count(next_count),
      .push_outliers(next_outliers),
      .push_sum1(next_sum1),
      .push_sum2(next_sum2),
      .push_use_valid(bank_valid[stage_sel[3]]),
      .push_use_mu(bank_mu[stage_sel[3]]),
      .push_use_sigma(SIGMA_W'(bank_divisor[stage_sel[3]][0])),
      .push_span(push_span),
      .level(fin_level),
      .request(fin_request),
      .request_var(fin_request_var),
      .numerator(fin_numerator),
      .denominator(fin_denominator),
      .grant(fin_grant),
      .mean_valid(div_enable && div_out_valid && div_out_tag.op == OP_MEAN),
      .var_valid(div_enable && div_out_valid && div_out_tag.op == OP_VAR),
      .quotient(div_quotient),
      .state_wr_en(state_wr_en),
      .state_wr_addr(state_wr_addr),
      .state_wr_data(state_wr_data)
  );

  // Collect records for clustering
  assign out_push = div_enable && div_out_valid &&
      (div_out_tag.op == OP_HIT || div_out_tag.op == OP_DM_END || div_out_tag.op == OP_BLOCK_END);

  always_comb begin
    out_record = '0;
    out_record.tier = slot_tier[div_out_tag.slot];
    out_record.dm = div_out_tag.dm;
    out_record.sweep = div_out_tag.sweep;
    out_record.block_index = slot_index[div_out_tag.slot];
    out_record.flush = slot_flush[div_out_tag.slot];
    out_record.fault = div_out_tag.fault;
    unique case (div_out_tag.op)
      OP_DM_END: out_record.kind = HIT_DM_END;
      OP_BLOCK_END: out_record.kind = HIT_BLOCK_END;
      default: begin
        out_record.kind = HIT_HIT;
        out_record.time_offset = div_out_tag.time_offset;
        out_record.width_code = div_out_tag.code;
        out_record.snr = div_out_tag.saturated ? '1 : div_quotient[SNR_W-1:0];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (out_push) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) out_rd_ptr <= out_rd_ptr + 1'b1;
      out_count <= out_count + (OUT_PTR_W + 1)'(out_push) - (OUT_PTR_W + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) out_fifo[out_wr_ptr] <= out_record;
  end

  assign hit_out.valid = out_count != '0;
  assign hit_out.hit = out_fifo[out_rd_ptr];
  assign out_pop = hit_out.valid && hit_out.ready;

  // Count hits and searched blocks of the base pass, and those of each tier on their own. The
  // register file has no tier counters yet, so the tier outputs are left open at the top.
  always_comb begin
    events = '0;
    events[int'(EV_HITS)] = out_pop && hit_out.hit.tier == '0 && hit_out.hit.kind == HIT_HIT;
    events[int'(EV_BLOCKS)] = out_pop && hit_out.hit.tier == '0 &&
        hit_out.hit.kind == HIT_BLOCK_END;
    for (int k = 0; k < NUM_TIERS; k++) begin
      tier_hits[k] = out_pop && hit_out.hit.tier == TIER_W'(k + 1) && hit_out.hit.kind == HIT_HIT;
      tier_passes[k] = out_pop && hit_out.hit.tier == TIER_W'(k + 1) &&
          hit_out.hit.kind == HIT_BLOCK_END;
    end
  end

endmodule

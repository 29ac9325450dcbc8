// Boxcar sums, thresholds and statistics

module chl_bxs_search
  import chl_pkg::*;
  import chl_bxs_pkg::*;
#(
    parameter int NUM_DMS = 1024,
    localparam int DM_AW = $clog2(NUM_DMS),
    localparam int TIER_AW = DM_AW - 1,
    localparam int STATE_AW = TIER_AW + 3,
    localparam int ACC_AW = TIER_AW + TIER_W
) (
    input logic clk,
    input logic rst_n,

    // Stream position
    /* verilator lint_off UNUSEDSIGNAL */
    // The dm_first marker, the block index, the bank and the flush bit are not needed here
    input dd_sample_t sample,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic accept,
    input logic advance,
    input logic expect_dm_first,
    input logic expect_block_first,
    input logic active_sel,
    input logic block_slot,
    output logic old_in_flight,
    output logic lead_out,

    // History of the next trial
    input logic [BOX_W-1:0] shadow_sum[MAX_WIDTH],
    input logic [MAX_WIDTH-2:0] shadow_flag,

    // Thresholds and block rules
    chl_bxs_bank_if.sink   bank,
    chl_bxs_slot_if.search slots,

    // Accumulator write-back of tier trials
    output logic acc_wr_en,
    output logic [ACC_AW-1:0] acc_wr_addr,
    output acc_t acc_wr_data,

    // Finished trials and hits
    chl_bxs_trial_if.source trial,
    chl_bxs_pick_if.source  picked
);

  localparam int LEAD_SAMPLES = MAX_WIDTH;
  localparam int IRT_W = 17;
  localparam int SCORE_W = EXCESS_W - 1 + IRT_W;
  localparam int DEV_W = MU_W + 1;
  localparam int SUM1_SEGMENT_W = 9;
  localparam int SUM1_SEGMENTS = SUM1_W / SUM1_SEGMENT_W;
  localparam int SUM2_SEGMENT_W = 11;
  localparam int SUM2_SEGMENTS = (SUM2_W + SUM2_SEGMENT_W - 1) / SUM2_SEGMENT_W;
  localparam int SUM2_PADDED_W = SUM2_SEGMENTS * SUM2_SEGMENT_W;
  localparam int EXCESS_SEGMENT_W = 9;
  localparam int EXCESS_SEGMENTS = (EXCESS_W + EXCESS_SEGMENT_W - 1) / EXCESS_SEGMENT_W;
  localparam int EXCESS_PADDED_W = EXCESS_SEGMENTS * EXCESS_SEGMENT_W;
  localparam int SQUARE_W = 2 * X_W;

  typedef struct packed {
    logic valid;
    logic [WIDTH_CODE_W-1:0] code;
    logic [SCORE_W-1:0] score;
    logic [EXCESS_W-1:0] excess;
  } pick_t;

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

  // Add S1 in segments of 9 bits, each formed with and without a carry in
  function automatic logic [SUM1_W-1:0] add_sum1(input logic [SUM1_W-1:0] left,
                                                 input logic [SUM1_W-1:0] right);
    logic [SUM1_SEGMENT_W:0] plain;
    logic [SUM1_SEGMENT_W:0] carried;
    logic carry;
    carry = 1'b0;
    for (int s = 0; s < SUM1_SEGMENTS; s++) begin
      plain = {1'b0, left[s*SUM1_SEGMENT_W+:SUM1_SEGMENT_W]} +
          {1'b0, right[s*SUM1_SEGMENT_W+:SUM1_SEGMENT_W]};
      carried = {1'b0, left[s*SUM1_SEGMENT_W+:SUM1_SEGMENT_W]} +
          {1'b0, right[s*SUM1_SEGMENT_W+:SUM1_SEGMENT_W]} + (SUM1_SEGMENT_W + 1)'(1);
      add_sum1[s*SUM1_SEGMENT_W+:SUM1_SEGMENT_W] =
          carry ? carried[SUM1_SEGMENT_W-1:0] : plain[SUM1_SEGMENT_W-1:0];
      carry = carry ? carried[SUM1_SEGMENT_W] : plain[SUM1_SEGMENT_W];
    end
  endfunction

  // Add S2 in segments of 11 bits that form the sum both with and without a carry in, so the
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

  // Prefix-sum history
  logic [BOX_W-1:0] hist_sum[MAX_WIDTH+1];
  logic [MAX_WIDTH-1:0] hist_flag;
  logic [BOX_W-1:0] source_sum[MAX_WIDTH];
  logic [MAX_WIDTH-2:0] source_flag;
  logic [BOX_W-1:0] newest_sum;
  logic lead_sample;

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
  pick_t s6_pick[4];
  pick_t s6_best[2];
  pick_t s7_pick[2];
  /* verilator lint_off UNUSEDSIGNAL */
  // The score of the winner is not needed once it has been picked
  pick_t best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [X_W-1:0] magnitude;

  // Veto span of the ending trial
  logic base_span;
  logic tier_span;

  // Accumulators
  acc_t start_acc;
  logic [COUNT_W-1:0] acc_count;
  logic [COUNT_W-1:0] acc_outliers;
  logic signed [SUM1_W-1:0] acc_sum1;
  logic [SUM2_W-1:0] acc_sum2;
  logic [COUNT_W-1:0] next_count;
  logic [COUNT_W-1:0] next_outliers;
  logic signed [SUM1_W-1:0] next_sum1;
  logic signed [SUM1_W-1:0] sum1_start;
  logic signed [SUM1_W-1:0] sum1_step;
  logic signed [SUM1_W-1:0] next_sum1_negated;
  logic signed [SUM1_W-1:0] sum1_step_less;
  logic signed [SUM1_W-1:0] s3_x_less;
  logic [SUM2_W-1:0] next_sum2;
  logic take;
  logic reject;
  logic fin_push;

  // Extend the prefix sums by the new sample. They wrap at 24 bits, which never shows because
  // only differences over at most 64 samples are used.
  always_comb begin
    for (int i = 0; i < MAX_WIDTH; i++) begin
      source_sum[i] = expect_dm_first ? shadow_sum[i] : hist_sum[i];
    end
    source_flag = expect_dm_first ? shadow_flag : hist_flag[MAX_WIDTH-2:0];
    newest_sum  = source_sum[0] + BOX_W'(signed'(sample.value));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hist_flag <= '1;
    else if (accept) hist_flag <= {source_flag, sample.flag};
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

  // Register the sample beside its history. Lead-in samples of a tier pass raise no hit and are
  // not accumulated.
  assign lead_sample = sample.tier != '0 && sample.time_offset < BLOCK_W'(LEAD_SAMPLES);

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else if (advance) stage_valid <= {stage_valid[STAGES-1:1], accept};
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_x <= sample.value;
      s1_flag <= sample.flag;
      stage_dm[1] <= sample.dm;
      stage_sweep[1] <= sample.sweep;
      stage_time[1] <= sample.time_offset;
      stage_first[1] <= expect_dm_first;
      stage_last[1] <= sample.dm_last;
      stage_block_last[1] <= sample.block_last;
      stage_fault[1] <= sample.fault;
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
      s2_dev <= DEV_W'(signed'({s1_x, 8'd0})) - DEV_W'(bank.mu[stage_sel[1]]);
      s2_dev_negated <= DEV_W'(bank.mu[stage_sel[1]]) - DEV_W'(signed'({s1_x, 8'd0}));
      s2_x <= s1_x;
      s2_flag <= s1_flag;
    end
  end

  // Test the thresholds and the clip
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < NUM_WIDTHS; k++) begin
        s3_pass[k] <= s2_box_ok[k] && bank.valid[stage_sel[2]] && !stage_lead[2] &&
            TH_W'(signed'({s2_box[k], 8'd0})) > bank.threshold[stage_sel[2]][k];
        s3_excess[k] <= subtract_excess(
            EXCESS_W'(signed'({s2_box[k], 8'd0})), EXCESS_W'(bank.mu[stage_sel[2]]) <<< k
        );
      end
      s3_in_clip <= bank.clip_off[stage_sel[2]] ||
          CLIP_W'({s2_dev[DEV_W-1] ? s2_dev_negated : s2_dev, 4'd0}) <= bank.clip[stage_sel[2]];
      s3_x <= s2_x;
      s3_x_less <= SUM1_W'(s2_x) - 1'b1;
      s3_flag <= s2_flag;
    end
  end

  // Select the start sums of a trial a stage early, so that the bank select stays off the sums.
  // The bank of a trial in flight is never written.
  always_ff @(posedge clk) begin
    if (advance) start_acc <= bank.acc[stage_sel[2]];
  end

  // Accumulate the statistics, from the sums of the earlier passes in a tier super-block
  assign take = stage_valid[3] && !s3_flag && s3_in_clip && !stage_lead[3];
  assign reject = stage_valid[3] && !s3_flag && !s3_in_clip && !stage_lead[3];
  assign next_count = (stage_first[3] ? start_acc.count : acc_count) + COUNT_W'(take);
  assign next_outliers = (stage_first[3] ? start_acc.outliers : acc_outliers) + COUNT_W'(reject);
  assign sum1_start = stage_first[3] ? start_acc.sum1 : acc_sum1;
  assign sum1_step = take ? SUM1_W'(s3_x) : '0;
  assign next_sum1 = add_sum1(sum1_start, sum1_step);

  // Form the negated sum beside the sum, as the complement of the sum less one, from a sample
  // less one that the stage before registers. The magnitude that finalization queues then takes
  // one carry chain and a select instead of two chains in a row.
  assign sum1_step_less = take ? s3_x_less : '1;
  assign next_sum1_negated = ~add_sum1(sum1_start, sum1_step_less);
  assign next_sum2 = add_sum2(
      stage_first[3] ? start_acc.sum2 : acc_sum2, take ? SUM2_W'(s3_square) : '0
  );
  assign fin_push = advance && stage_valid[3] && stage_last[3] && slots.close[stage_slot[3]];

  // Keep the sums of a tier trial whose super-block goes on
  always_ff @(posedge clk) begin
    if (!rst_n) acc_wr_en <= 1'b0;
    else acc_wr_en <= advance && stage_valid[3] && stage_last[3] && !slots.close[stage_slot[3]];
  end

  always_ff @(posedge clk) begin
    if (advance && stage_valid[3] && stage_last[3]) begin
      acc_wr_addr <= {slots.tier[stage_slot[3]] - 1'b1, stage_dm[3][TIER_AW-1:0]};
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

  // Test each trial's sweep against its block's span as the trial ends
  assign base_span = slots.span_valid[stage_slot[3]] &&
      {1'b0, stage_sweep[3]} > {slots.span_gap[stage_slot[3]], BLOCK_W'(0)};
  assign tier_span = slots.tier_span[stage_slot[3]] && (slots.tier_span_all[stage_slot[3]] ||
      SPAN_LIMIT_W'(stage_sweep[3]) > slots.tier_span_limit[stage_slot[3]]);

  // Hand the finished trial to finalization. The width-1 divisor equals sigma in use, because its
  // root factor is exactly 4096.
  assign trial.push = fin_push;
  assign trial.addr = state_address(slots.tier[stage_slot[3]], stage_dm[3][DM_AW-1:0]);
  assign trial.count = next_count;
  assign trial.outliers = next_outliers;
  assign trial.sum1 = next_sum1;
  assign trial.sum1_negated = next_sum1_negated;
  assign trial.sum2 = next_sum2;
  assign trial.use_valid = bank.valid[stage_sel[3]];
  assign trial.use_mu = bank.mu[stage_sel[3]];
  assign trial.use_sigma = SIGMA_W'(bank.divisor[stage_sel[3]][0]);
  assign trial.span = slots.tier[stage_slot[3]] == '0 ? base_span : tier_span;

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

  // Hand the best width to the hit queue
  assign picked.valid = stage_valid[STAGES];
  assign picked.last = stage_last[STAGES];
  assign picked.block_last = stage_block_last[STAGES];
  assign picked.dm = stage_dm[STAGES];
  assign picked.sweep = stage_sweep[STAGES];
  assign picked.time_offset = stage_time[STAGES];
  assign picked.fault = stage_fault[STAGES];
  assign picked.slot = stage_slot[STAGES];
  assign picked.hit = best.valid;
  assign picked.code = best.code;
  assign picked.excess = best.excess;

  always_comb begin
    picked.divisor = '0;
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      if (best.code == WIDTH_CODE_W'(k)) picked.divisor = bank.divisor[stage_sel[STAGES]][k];
    end
  end

  assign lead_out = stage_valid[STAGES] && stage_lead[STAGES];

endmodule

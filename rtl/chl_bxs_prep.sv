// Boxcar search prefetch and thresholds

module chl_bxs_prep
  import chl_pkg::*;
#(
    parameter int NUM_DMS = 1024,
    parameter int BOX_W = 24,
    parameter int MU_W = 27,
    parameter int SIGMA_W = 26,
    parameter int DIVISOR_W = 29,
    parameter int TH_W = 40,
    parameter int CLIP_W = 34,
    parameter int ACC_W = 88,
    localparam int DM_AW = $clog2(NUM_DMS),
    localparam int TIER_AW = DM_AW - 1,
    localparam int STATE_AW = TIER_AW + 3,
    localparam int ACC_AW = TIER_AW + TIER_W,
    localparam int STATE_W = MU_W + SIGMA_W + 2
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the clip factor of the configuration is read here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stream position
    input logic sample_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The dm_first and block_last markers and the fault bit are not needed here
    input dd_sample_t sample,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic accept,
    input logic expect_dm_first,
    input logic expect_block_first,
    input logic active_sel,
    input logic old_in_flight,
    output logic ready,
    output logic block_bank,
    output logic stream_start,
    output logic pass_start,
    output logic pass_restart,

    // Rules of the tier pass
    input logic pass_fresh,
    input logic pass_resume,

    // Statistics write-back
    input logic state_wr_en,
    input logic [STATE_AW-1:0] state_wr_addr,
    input logic [STATE_W-1:0] state_wr_data,

    // Accumulator write-back of tier trials
    input logic acc_wr_en,
    input logic [ACC_AW-1:0] acc_wr_addr,
    input logic [ACC_W-1:0] acc_wr_data,

    // Threshold table
    chl_tbl_rd_if.reader thresh_rd,

    // History of the next trial
    output logic [BOX_W-1:0] shadow_sum[MAX_WIDTH],
    output logic [MAX_WIDTH-2:0] shadow_flag,

    // Thresholds, one bank per trial in turn
    chl_bxs_bank_if.source bank
);

  localparam int TAIL_OFFSET_W = $clog2(MAX_WIDTH);
  localparam int X_W = S2_SUM_W;
  localparam int TAIL_W = X_W + 1;
  localparam int TAIL_LANES = 8;
  localparam int LANE_W = $clog2(TAIL_LANES);
  localparam int TAIL_WORD_AW = DM_AW + TAIL_OFFSET_W - LANE_W;
  localparam int RT_W = 16;
  localparam int RT_SHIFT = 12;
  localparam int TABLE_LATENCY = 2;
  localparam int TH_SEGMENT_W = 10;
  localparam int TH_SEGMENTS = (TH_W + TH_SEGMENT_W - 1) / TH_SEGMENT_W;
  localparam int TH_PADDED_W = TH_SEGMENTS * TH_SEGMENT_W;
  localparam int NUM_TIER_DMS = NUM_DMS / 2;
  localparam int NUM_STATES = NUM_DMS + NUM_TIERS * NUM_TIER_DMS;

  typedef enum logic [2:0] {
    PREP_FETCH,
    PREP_DRAIN,
    PREP_TABLE,
    PREP_THRESH,
    PREP_READY
  } prep_e;

  function automatic logic [RT_W-1:0] root_width(input int code);
    case (code)
      0: return 16'd4096;
      1: return 16'd5793;
      2: return 16'd8192;
      3: return 16'd11585;
      4: return 16'd16384;
      5: return 16'd23170;
      default: return 16'd32768;
    endcase
  endfunction

  // Add in segments of 10 bits that form the sum both with and without a carry in, so the
  // carry crosses each segment through one multiplexer
  function automatic logic [TH_W-1:0] add_threshold(input logic [TH_W-1:0] left,
                                                    input logic [TH_W-1:0] right);
    logic [TH_PADDED_W-1:0] left_padded;
    logic [TH_PADDED_W-1:0] right_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding above the top segment is not returned
    logic [TH_PADDED_W-1:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [TH_SEGMENT_W:0] plain;
    logic [TH_SEGMENT_W:0] carried;
    logic carry;
    left_padded = TH_PADDED_W'(left);
    right_padded = TH_PADDED_W'(right);
    carry = 1'b0;
    for (int s = 0; s < TH_SEGMENTS; s++) begin
      plain = {1'b0, left_padded[s*TH_SEGMENT_W+:TH_SEGMENT_W]} +
          {1'b0, right_padded[s*TH_SEGMENT_W+:TH_SEGMENT_W]};
      carried = {1'b0, left_padded[s*TH_SEGMENT_W+:TH_SEGMENT_W]} +
          {1'b0, right_padded[s*TH_SEGMENT_W+:TH_SEGMENT_W]} + (TH_SEGMENT_W + 1)'(1);
      result[s*TH_SEGMENT_W+:TH_SEGMENT_W] =
          carry ? carried[TH_SEGMENT_W-1:0] : plain[TH_SEGMENT_W-1:0];
      carry = carry ? carried[TH_SEGMENT_W] : plain[TH_SEGMENT_W];
    end
    return TH_W'(result);
  endfunction

  // Test index == previous + BLOCK_SPECTRA without a carry chain. The carry out of each bit
  // follows from that bit alone once the sum is assumed, and must match the carry that the next
  // bit needs.
  function automatic logic next_block(input logic [INDEX_W-1:0] index,
                                      input logic [INDEX_W-1:0] previous);
    logic [INDEX_W-1:0] step;
    logic [INDEX_W-2:0] carry_out;
    step = INDEX_W'(BLOCK_SPECTRA);
    carry_out = (previous[INDEX_W-2:0] & step[INDEX_W-2:0]) |
        ((previous[INDEX_W-2:0] | step[INDEX_W-2:0]) & ~index[INDEX_W-2:0]);
    return (index ^ previous ^ step) == {carry_out, 1'b0};
  endfunction

  // Place tier k's trials after the base trials, at (k + 1) NUM_TIER_DMS
  function automatic logic [STATE_AW-1:0] state_address(input logic [TIER_W-1:0] tier,
                                                        input logic [DM_AW-1:0] dm);
    if (tier == '0) return STATE_AW'(dm);
    return {3'(tier) + 3'd1, dm[TIER_AW-1:0]};
  endfunction

  prep_e prep_state;
  logic [NUM_DMS-1:0] dm_seen;
  logic seen_set;
  logic [DM_AW-1:0] seen_dm;
  logic seen_clear;
  logic have_previous;
  logic [INDEX_W-1:0] previous_index;
  logic [INDEX_W-1:0] previous_base;
  logic [DM_AW-1:0] next_dm;
  logic [TAIL_OFFSET_W:0] fetch_count;
  logic fetch_seen;
  logic flush_block;
  logic fetch_flush;
  logic fetch_valid_1;
  logic fetch_valid_2;
  logic [TAIL_OFFSET_W-1:0] fetch_index_1;
  logic [TAIL_OFFSET_W-1:0] fetch_index_2;
  logic fetch_go;
  logic tail_take;
  logic [LANE_W-1:0] tail_lane;
  logic [TAIL_LANES-1:0][TAIL_W-1:0] tail_collect;
  logic tail_wr_en;
  logic [TAIL_WORD_AW-1:0] tail_wr_addr;
  logic tail_rd_en;
  logic [TAIL_WORD_AW-1:0] tail_rd_addr;
  logic [TAIL_LANES-1:0][TAIL_W-1:0] tail_rd_word;
  logic [TAIL_LANES-1:0][TAIL_W-1:0] tail_word_q;
  logic [TAIL_W-1:0] tail_sample;
  logic state_rd_en;
  logic [STATE_W-1:0] state_rd_data;
  logic [BOX_W-1:0] shadow_next;
  logic signed [MU_W-1:0] shadow_mu;
  logic [SIGMA_W-1:0] shadow_sigma;
  logic shadow_valid;
  logic shadow_clip_off;
  logic [3:0] table_issue;
  logic [TABLE_LATENCY:1] table_valid;
  logic [WIDTH_CODE_W-1:0] table_code[1:TABLE_LATENCY];
  logic [THRESH_W-1:0] threshold_entry[NUM_WIDTHS];
  logic restart;
  logic table_start;
  logic [3:0] thresh_issue;
  logic [4:1] thresh_valid;
  logic [WIDTH_CODE_W-1:0] thresh_code[1:4];
  logic signed [TH_W-1:0] scaled_mu;
  logic [SIGMA_W+RT_W-1:0] scaled_sigma;
  logic [DIVISOR_W-1:0] divisor_now;
  logic [THRESH_W+DIVISOR_W-1:0] spread;
  logic [CLIP_W-1:0] clip_product;
  logic [THRESH_W-1:0] entry_now;
  logic [TIER_W-1:0] pass_tier;
  logic refetch;
  logic tier_fetch;
  logic fetch_tier_1;
  logic fetch_tier_2;
  logic base_start;
  logic acc_rd_en;
  logic [ACC_W-1:0] acc_rd_data;
  logic [ACC_W-1:0] shadow_acc;
  logic [DM_AW-1:0] last_dm;

  assign ready = prep_state == PREP_READY;

  // Mark DM trials whose tail and statistics belong to the current stream. Register the set and
  // the clear first, to keep the block index compare and the sample port off the wide vector. No
  // prefetch starts in the cycle after either.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_set   <= 1'b0;
      seen_clear <= 1'b0;
    end else begin
      seen_set   <= accept && sample.dm_last && sample.tier == '0;
      seen_clear <= base_start && restart;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && sample.dm_last) seen_dm <= sample.dm[DM_AW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) dm_seen <= '0;
    else if (seen_clear) dm_seen <= '0;
    else if (seen_set) dm_seen[seen_dm] <= 1'b1;
  end

  // Collect the newest 64 samples eight to a word
  assign tail_take = accept && sample.tier == '0 &&
      sample.time_offset >= BLOCK_W'(BLOCK_SPECTRA - MAX_WIDTH);
  assign tail_lane = sample.time_offset[LANE_W-1:0];

  always_ff @(posedge clk) begin
    if (tail_take) tail_collect[tail_lane] <= {sample.flag, sample.value};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) tail_wr_en <= 1'b0;
    else tail_wr_en <= tail_take && tail_lane == '1;
  end

  always_ff @(posedge clk) begin
    if (tail_take && tail_lane == '1) begin
      tail_wr_addr <= {sample.dm[DM_AW-1:0], sample.time_offset[TAIL_OFFSET_W-1:LANE_W]};
    end
  end

  // Share one port between tail words and the prefetch, writes first. A word is written in the
  // cycle after its last sample, before the next sample can overwrite its first lane.
  chl_ram_1p #(
      .DEPTH(NUM_DMS * MAX_WIDTH / TAIL_LANES),
      .WIDTH(TAIL_LANES * TAIL_W)
  ) u_tail (
      .clk(clk),
      .en(tail_wr_en || tail_rd_en),
      .we(tail_wr_en),
      .addr(tail_wr_en ? tail_wr_addr : tail_rd_addr),
      .wdata(tail_collect),
      .rdata(tail_rd_word)
  );

  // Share one port between the statistics write-back and the prefetch, writes first
  chl_ram_1p #(
      .DEPTH(NUM_STATES),
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .en(state_wr_en || state_rd_en),
      .we(state_wr_en),
      .addr(state_wr_en ? state_wr_addr : state_address(tier_fetch ? pass_tier : '0, next_dm)),
      .wdata(state_wr_data),
      .rdata(state_rd_data)
  );

  // Keep the sums of tier trials between the passes of a super-block, writes first
  chl_ram_1p #(
      .DEPTH(NUM_TIERS * NUM_TIER_DMS),
      .WIDTH(ACC_W)
  ) u_acc (
      .clk(clk),
      .en(acc_wr_en || acc_rd_en),
      .we(acc_wr_en),
      .addr(acc_wr_en ? acc_wr_addr : {pass_tier - 1'b1, next_dm[TIER_AW-1:0]}),
      .wdata(acc_wr_data),
      .rdata(acc_rd_data)
  );

  // Fetch a tier trial as one read of its statistics and sums, since the lead-in of the pass
  // refills its history. Trial 0 of a pass is fetched as a base trial before the pass is known,
  // and fetched again after the table read when the pass is a tier pass.
  assign tier_fetch = pass_tier != '0 && (next_dm != '0 || refetch);
  assign last_dm = pass_tier == '0 ? DM_AW'(NUM_DMS - 1) : DM_AW'(NUM_TIER_DMS - 1);

  // Prefetch the next DM trial. A pending write holds the fetch for a cycle where it needs the
  // same RAM.
  assign fetch_go = prep_state == PREP_FETCH &&
      !(tail_wr_en && fetch_count[LANE_W-1:0] == '0) && !(state_wr_en && fetch_count == '0) &&
      !(acc_wr_en && tier_fetch);
  assign acc_rd_en = fetch_go && tier_fetch;
  assign tail_rd_en = fetch_go && fetch_count[LANE_W-1:0] == '0 && !tier_fetch;
  assign tail_rd_addr = {next_dm, fetch_count[TAIL_OFFSET_W-1:LANE_W]};
  assign state_rd_en = fetch_go && fetch_count == '0;
  assign table_start = prep_state == PREP_TABLE && table_issue == '0 && sample_valid && expect_block_first;
  assign restart = !have_previous || !next_block(sample.block_index, previous_base);
  assign base_start = table_start && sample.tier == '0;
  assign pass_start = table_start;
  assign pass_restart = restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_state <= PREP_FETCH;
      next_dm <= '0;
      fetch_count <= '0;
      table_issue <= '0;
      thresh_issue <= '0;
      have_previous <= 1'b0;
      refetch <= 1'b0;
    end else begin
      unique case (prep_state)
        PREP_FETCH: begin
          if (fetch_go) begin
            fetch_count <= fetch_count + 1'b1;
            if (tier_fetch || fetch_count == (TAIL_OFFSET_W + 1)'(MAX_WIDTH - 1)) begin
              prep_state <= PREP_DRAIN;
            end
          end
        end
        PREP_DRAIN: begin
          if (!fetch_valid_1 && !fetch_valid_2) begin
            prep_state <= next_dm == '0 && !refetch ? PREP_TABLE : PREP_THRESH;
          end
        end
        PREP_TABLE: begin
          if (table_issue != '0 || table_start) table_issue <= table_issue + 1'b1;
          if (base_start) have_previous <= 1'b1;
          if (table_issue == 4'(NUM_WIDTHS + TABLE_LATENCY)) begin
            table_issue <= '0;
            if (pass_tier == '0) prep_state <= PREP_THRESH;
            else begin
              fetch_count <= '0;
              refetch <= 1'b1;
              prep_state <= PREP_FETCH;
            end
          end
        end
        PREP_THRESH: begin
          if (thresh_issue != '0 || !old_in_flight) thresh_issue <= thresh_issue + 1'b1;
          if (thresh_issue == 4'(NUM_WIDTHS + 4)) begin
            thresh_issue <= '0;
            prep_state   <= PREP_READY;
          end
        end
        PREP_READY: begin
          if (accept && expect_dm_first) begin
            fetch_count <= '0;
            next_dm <= (next_dm == last_dm) ? '0 : next_dm + 1'b1;
            refetch <= 1'b0;
            prep_state <= PREP_FETCH;
          end
        end
        default: prep_state <= PREP_FETCH;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (base_start) previous_index <= sample.block_index;
    if (table_start) block_bank <= sample.bank;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pass_tier <= '0;
    else if (table_start) pass_tier <= sample.tier;
  end

  // Keep whether the base block starts the stream until its first sample is accepted
  always_ff @(posedge clk) begin
    if (!rst_n) stream_start <= 1'b1;
    else if (base_start) stream_start <= restart;
  end

  // Hold the previous block index for one more cycle, as the base of the next one
  always_ff @(posedge clk) begin
    previous_base <= previous_index;
  end

  // Flag every tail of a flushed block but keep its statistics. The tail of trial 0 is fetched
  // before the block is known, so it is flagged at the block start instead.
  always_ff @(posedge clk) begin
    if (!rst_n) flush_block <= 1'b0;
    else if (base_start) flush_block <= sample.flush;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_1 <= 1'b0;
      fetch_valid_2 <= 1'b0;
      fetch_tier_1  <= 1'b0;
      fetch_tier_2  <= 1'b0;
    end else begin
      fetch_valid_1 <= fetch_go;
      fetch_valid_2 <= fetch_valid_1;
      fetch_tier_1  <= fetch_go && tier_fetch;
      fetch_tier_2  <= fetch_tier_1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_rd_en) begin
      fetch_seen  <= dm_seen[next_dm];
      fetch_flush <= flush_block && next_dm != '0;
    end
    fetch_index_1 <= fetch_count[TAIL_OFFSET_W-1:0];
    fetch_index_2 <= fetch_index_1;
    if (fetch_valid_1 && fetch_index_1[LANE_W-1:0] == '0) tail_word_q <= tail_rd_word;
  end

  // Take the fetched samples from the word one per cycle
  assign tail_sample = tail_word_q[fetch_index_2[LANE_W-1:0]];

  // Rebuild the prefix sums of the tail in the shadow history
  assign shadow_next = fetch_index_2 == '0 ? '0 : shadow_sum[0] + BOX_W'(signed'(tail_sample[X_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n) shadow_flag <= '1;
    else if (base_start && (restart || sample.flush)) shadow_flag <= '1;
    else if (fetch_tier_2) shadow_flag <= '1;
    else if (fetch_valid_2) begin
      shadow_flag <= {
        shadow_flag[MAX_WIDTH-3:0],
        fetch_index_2 == '0 || tail_sample[X_W] || !fetch_seen || fetch_flush
      };
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_2) begin
      shadow_sum[0] <= shadow_next;
      for (int i = 1; i < MAX_WIDTH; i++) shadow_sum[i] <= shadow_sum[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      shadow_clip_off <= 1'b1;
    end else if (base_start && restart) begin
      shadow_valid <= 1'b0;
      shadow_clip_off <= 1'b1;
    end else if (fetch_tier_1) begin
      shadow_valid <= !pass_fresh && state_rd_data[STATE_W-2];
      shadow_clip_off <= pass_fresh || state_rd_data[STATE_W-1];
    end else if (fetch_valid_1 && fetch_index_1 == '0) begin
      shadow_valid <= fetch_seen && state_rd_data[STATE_W-2];
      shadow_clip_off <= !fetch_seen || state_rd_data[STATE_W-1];
    end
  end

  // Resume the sums of an earlier pass of the super-block, or start them at zero
  always_ff @(posedge clk) begin
    if (fetch_valid_1 && fetch_index_1 == '0) begin
      shadow_acc <= fetch_tier_1 && pass_resume ? acc_rd_data : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_1 && fetch_index_1 == '0) begin
      shadow_sigma <= state_rd_data[MU_W+:SIGMA_W];
      shadow_mu <= state_rd_data[MU_W-1:0];
    end
  end

  // Read the block's seven thresholds
  assign thresh_rd.en = prep_state == PREP_TABLE &&
      (table_start || (table_issue != '0 && table_issue < 4'(NUM_WIDTHS)));
  assign thresh_rd.bank = sample.bank;
  assign thresh_rd.addr = {sample.tier, table_issue[WIDTH_CODE_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) table_valid <= '0;
    else table_valid <= {table_valid[TABLE_LATENCY-1:1], thresh_rd.en};
  end

  always_ff @(posedge clk) begin
    table_code[1] <= table_issue[WIDTH_CODE_W-1:0];
    table_code[2] <= table_code[1];
    if (table_valid[TABLE_LATENCY]) threshold_entry[table_code[TABLE_LATENCY]] <= thresh_rd.data;
  end

  // Form Div_w, then Th_w, one width per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) thresh_valid <= '0;
    else begin
      thresh_valid <= {
        thresh_valid[3:1],
        prep_state == PREP_THRESH && (thresh_issue != '0 || !old_in_flight) &&
            thresh_issue < 4'(NUM_WIDTHS)
      };
    end
  end

  always_ff @(posedge clk) begin
    thresh_code[1] <= thresh_issue[WIDTH_CODE_W-1:0];
    for (int i = 2; i <= 4; i++) thresh_code[i] <= thresh_code[i-1];
  end

  // Scale the mean by the width a stage ahead of the threshold add, so that the shift and the
  // add do not meet in one cycle. The shadow mean holds from its fetch until the bank is ready.
  always_ff @(posedge clk) scaled_mu <= TH_W'(shadow_mu) <<< thresh_code[3];

  chl_bxs_mul #(
      .A_W(SIGMA_W),
      .B_W(RT_W)
  ) u_rt (
      .clk(clk),
      .enable(1'b1),
      .a(shadow_sigma),
      .b(root_width(int'(thresh_issue))),
      .product(scaled_sigma)
  );

  assign divisor_now = DIVISOR_W'(scaled_sigma >> RT_SHIFT);

  always_comb begin
    entry_now = '0;
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      if (thresh_code[2] == WIDTH_CODE_W'(k)) entry_now = threshold_entry[k];
    end
  end

  chl_bxs_mul #(
      .A_W(DIVISOR_W),
      .B_W(THRESH_W)
  ) u_threshold (
      .clk(clk),
      .enable(1'b1),
      .a(divisor_now),
      .b(entry_now),
      .product(spread)
  );

  chl_bxs_mul #(
      .A_W(SIGMA_W),
      .B_W(8)
  ) u_clip (
      .clk(clk),
      .enable(1'b1),
      .a(shadow_sigma),
      .b(cfg.bxs_clip),
      .product(clip_product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.valid <= '0;
      bank.clip_off <= '1;
    end else if (thresh_valid[4] && thresh_code[4] == '0) begin
      bank.valid[!active_sel] <= shadow_valid;
      bank.clip_off[!active_sel] <= shadow_clip_off;
    end
  end

  always_ff @(posedge clk) begin
    if (thresh_valid[2]) bank.divisor[!active_sel][thresh_code[2]] <= divisor_now;
    if (thresh_valid[4]) begin
      bank.threshold[!active_sel][thresh_code[4]] <= add_threshold(scaled_mu, TH_W'(spread >> 8));
    end
    if (thresh_valid[4] && thresh_code[4] == '0) begin
      bank.mu[!active_sel]   <= shadow_mu;
      bank.clip[!active_sel] <= clip_product;
      bank.acc[!active_sel]  <= shadow_acc;
    end
  end

endmodule

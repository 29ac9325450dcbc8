// Stage-2 subband dedispersion

module chl_sb2
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int SUBBAND_IDX_W = $clog2(NUM_CHANNELS / SUBBAND_CHANNELS)
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stage-1 ring sizes and the mask fraction are used here.
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_stage_if.stage stage,
    chl_mem_rd_if.client s1_rd,
    chl_dd_if.source dd_out,
    chl_tbl_rd_if.reader k2_rd,
    chl_tbl_rd_if.reader dmf_rd,
    chl_tbl_rd_if.reader dmc_sweep_rd,
    input logic [FACTOR_W-1:0] k1_top[2],
    input logic poison_valid,
    input logic [TIER_W-1:0] poison_tier,
    input logic [TIER_PART_W-1:0] poison_part,
    input logic [RECENT_W-1:0] poison_block,
    input logic [COARSE_IDX_W-1:0] poison_coarse,
    input logic [SUBBAND_IDX_W-1:0] poison_subband,
    input logic poison_failed,
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_clamp,
    output logic [FAULT_W-1:0] faults
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_DMS = NUM_COARSE * FINE_PER_COARSE;
  localparam int SUBBAND_CNT_W = SUBBAND_W + 1;
  localparam int COARSE_CNT_W = COARSE_W + 1;

  // Window buffer geometry
  localparam int SUMS_PER_BEAT = AXI_DATA_W / S1_SUM_W;
  localparam int WORD_SAMPLES = S2_LANES;
  localparam int ROW_WORDS = (S2_WINDOW_BEATS * SUMS_PER_BEAT + WORD_SAMPLES - 1) / WORD_SAMPLES;
  localparam int BANK_WORDS = (ROW_WORDS + 1) / 2;
  localparam int BUFFER_ENTRIES = NUM_SUBBANDS * BANK_WORDS;
  localparam int RAM_ADDR_W = $clog2(BUFFER_ENTRIES);
  localparam int WORD_IDX_W = $clog2(ROW_WORDS);
  localparam int BANK_IDX_W = $clog2(BANK_WORDS);
  localparam int HALF_W = AXI_DATA_W;
  localparam int WORD_W = 2 * HALF_W;
  localparam int POS_W = $clog2(S2_WINDOW_BEATS * SUMS_PER_BEAT);
  localparam int SHIFT_W = $clog2(S2_LANES);
  localparam int ROUND_W = $clog2(SUMS_PER_BEAT);

  // Delays and history
  localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1);
  localparam int DELAY1_BITS = $clog2(DELAY1_MAX + 1);
  localparam int SPREAD_W = $clog2(SPREAD_MAX + 1);
  localparam int GAP_W = DELAY_BITS + 1;
  localparam int GAP_MAX = (1 << GAP_W) - 1;
  localparam int LIMIT_W = GAP_W + 2;

  // Compute loop
  localparam int CHUNKS = BLOCK_SPECTRA / S2_LANES;
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int LANE_W = $clog2(S2_LANES);
  localparam int PIPE_STAGES = 12;
  localparam int DELAY_STAGE = 3;
  localparam int CLAMP_STAGE = 6;
  localparam int READ_STAGE = 7;
  localparam int ADD_STAGE = 11;
  localparam int OUT_SLOTS = 4;
  localparam int OUT_SLOT_W = $clog2(OUT_SLOTS);
  localparam int SLOT_CNT_W = OUT_SLOT_W + 1;
  localparam int OUT_STAGE = 3;

  // Tier passes: a lead-in of 64 outputs before the block's L = 256 / D
  localparam int TIER_LEAD = 64;
  localparam int BEAT_ROUND = SUMS_PER_BEAT - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GAP,
    ST_FACTORS,
    ST_RUN,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic release_buffer;
    logic buffer;
    logic error;
    logic [COARSE_W-1:0] group;
    logic [FINE_W-1:0] fine;
    logic [CHUNK_W-1:0] chunk;
    logic [SUBBAND_W-1:0] subband;
  } ctrl_t;

  typedef struct packed {
    logic [COARSE_W-1:0] group;
    logic [FINE_W-1:0] fine;
    logic [CHUNK_W-1:0] chunk;
    logic error;
    logic signed [LIMIT_W-1:0] limit;
    logic [SWEEP_W-1:0] sweep;
  } slot_t;

  state_e state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The restart, gap and ring position fields of the descriptor are for other stages.
  blk_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GAP_W-1:0] history_gap;
  logic [INDEX_W-1:0] pass_index;
  logic clamp_seen;
  logic read_error_seen;
  logic block_end;

  // Pass geometry
  logic tier_pass;
  logic [COARSE_CNT_W-1:0] pass_groups;
  logic [CHUNK_W-1:0] last_chunk;
  logic [BLOCK_W-1:0] last_offset;
  logic [DM_W-1:0] last_dm;
  logic [RUN_W-1:0] pass_beats;
  logic [RING_POS_W-1:0] ring_blocks;
  logic [SLOT_CNT_W-1:0] slot_limit;

  // Factor caches
  logic [FACTOR_W-1:0] k2_cache[NUM_SUBBANDS];
  logic [SUBBAND_CNT_W-1:0] factor_index;
  logic [1:0] factor_valid;
  logic [SUBBAND_W-1:0] factor_slot[2];
  logic [FACTOR_W-1:0] fine_dm[2][FINE_PER_COARSE];
  logic [DELAY_BITS-1:0] top[2][NUM_SUBBANDS];
  logic [DELAY1_BITS-1:0] top_channel_delay[2];

  // Window loader outputs
  logic [1:0] buffer_full;
  logic [1:0] buffer_error;
  logic write_valid;
  logic write_error;
  logic write_buffer;
  logic [RAM_ADDR_W-1:0] write_addr;
  logic [1:0] write_part;
  logic [HALF_W-1:0] write_data;

  // Compute state
  logic [COARSE_CNT_W-1:0] cp_group;
  logic [FINE_W-1:0] cp_fine;
  logic [CHUNK_W-1:0] cp_chunk;
  logic [SUBBAND_W-1:0] cp_subband;
  logic cp_buffer;
  logic chunk_start;
  logic group_end;
  logic issue;
  ctrl_t ctrl[1:PIPE_STAGES];
  logic [FACTOR_W-1:0] op_factor;
  logic [FACTOR_W-1:0] op_dm;
  logic [DELAY_BITS-1:0] op_top[1:5];
  logic [FACTOR_W-1:0] delay_raw;
  logic [DELAY_BITS-1:0] fine_delay;
  logic [DELAY_BITS-1:0] top_floor;
  logic [ROUND_W-1:0] round_up[4:6];
  logic clamp_raw;
  logic clamp_raw_q;
  logic [DELAY_BITS-1:0] top_floor_q;
  logic signed [DELAY_BITS+1:0] top_margin;
  logic [DELAY_BITS-1:0] fine_delay_q;
  logic [SPREAD_W-1:0] spread;
  logic [DELAY_BITS-1:0] delta2;
  logic [DELAY_BITS-1:0] delta2_max;
  logic [POS_W-1:0] position;
  logic [RAM_ADDR_W-1:0] subband_base;
  logic [WORD_IDX_W-1:0] word;
  logic [BANK_IDX_W-1:0] even_idx;
  logic [BANK_IDX_W-1:0] odd_idx;
  logic [RAM_ADDR_W-1:0] even_addr;
  logic [RAM_ADDR_W-1:0] odd_addr;
  logic word_odd[8:9];
  logic [SHIFT_W-1:0] word_shift[8:9];
  logic [DELAY_BITS-1:0] chunk_max[8:PIPE_STAGES];
  logic [SWEEP_W-1:0] trial_sweep;
  logic [SWEEP_W-1:0] chunk_sweep[8:PIPE_STAGES];

  // Window buffer words, index {bank, half}
  logic [HALF_W-1:0] ram_q[4];
  logic [2*WORD_W-1:0] funnel_in;
  logic [WORD_W-1:0] window;

  // Lanes and output slots
  logic [S2_LANES*S2_SUM_W-1:0] lanes;
  logic [S2_LANES*S2_SUM_W-1:0] slot_sums[OUT_SLOTS];
  slot_t slot_info[OUT_SLOTS];
  logic [OUT_SLOT_W-1:0] slot_wr_ptr;
  logic [OUT_SLOT_W-1:0] slot_rd_ptr;
  logic [SLOT_CNT_W-1:0] slot_count;
  logic [SLOT_CNT_W-1:0] slot_reserved;
  logic slot_push;
  logic [LANE_W-1:0] drain_lane;
  logic drain_load;
  logic drain_slot_end;
  logic advance;
  logic [OUT_STAGE:1] pipe_valid;
  dd_sample_t drained;
  dd_sample_t counted;
  dd_sample_t out_sample;

  // Masked-spectra fraction
  logic trial_start;
  logic base_masked;
  logic tier_masked;
  logic window_masked;

  // Block hand-off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      stage.start <= 1'b0;
      stage.done <= 1'b0;
      stage.fault <= '0;
      events <= '0;
      tier_clamp <= '0;
      faults <= '0;
    end else begin
      stage.start <= 1'b0;
      stage.done <= 1'b0;
      stage.fault <= '0;
      events <= '0;
      tier_clamp <= '0;
      faults <= '0;
      case (state)
        ST_IDLE: begin
          if (stage.avail) begin
            stage.start <= 1'b1;
            state <= ST_GAP;
          end
        end
        ST_GAP: state <= ST_FACTORS;
        ST_FACTORS: begin
          if (factor_index == SUBBAND_CNT_W'(NUM_SUBBANDS) && factor_valid == '0) state <= ST_RUN;
        end
        ST_RUN: begin
          if (block_end) state <= ST_DONE;
        end
        default: begin
          stage.done <= 1'b1;
          stage.fault[FAULT_TABLE] <= clamp_seen;
          stage.fault[FAULT_RRESP] <= read_error_seen;
          // A tier pass counts its clamps in the tier's own counter
          if (tier_pass) tier_clamp[desc.tier-1] <= clamp_seen;
          else events[int'(EV_TABLE_CLAMP)] <= clamp_seen;
          faults[FAULT_TABLE] <= clamp_seen;
          state <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && stage.avail) desc <= stage.desc;
  end

  // Count a tier pass in tier samples, J = I / D
  assign pass_index = desc.index >> desc.tier;
  assign tier_pass  = desc.tier != '0;

  // Saturate the distance to the history start
  always_ff @(posedge clk) begin
    logic signed [INDEX_W:0] gap;
    if (state == ST_GAP) begin
      gap = history_distance(pass_index, desc.history_start);
      if (gap < 0) history_gap <= '0;
      else if (gap > (INDEX_W + 1)'(GAP_MAX)) history_gap <= GAP_W'(GAP_MAX);
      else history_gap <= GAP_W'(gap);
    end
  end

  // Size the pass: 64 + L outputs per trial and half the coarse groups in a tier pass. A tier-3
  // trial has three chunks, so it keeps one output slot free: a trial's first chunk then always
  // finds the trial before it draining, and the window count of the two never overlap.
  always_ff @(posedge clk) begin
    logic [BLOCK_W:0] outputs;
    logic [BLOCK_W:0] padded;
    if (state == ST_GAP) begin
      outputs = tier_pass ? (BLOCK_W + 1)'(TIER_LEAD + (BLOCK_SPECTRA >> desc.tier)) :
          (BLOCK_W + 1)'(BLOCK_SPECTRA);
      pass_groups <= tier_pass ? COARSE_CNT_W'(NUM_COARSE / 2) : COARSE_CNT_W'(NUM_COARSE);
      last_chunk <= CHUNK_W'((outputs >> LANE_W) - 1'b1);
      last_offset <= BLOCK_W'(outputs - 1'b1);
      last_dm <= tier_pass ? DM_W'(NUM_DMS / 2 - 1) : DM_W'(NUM_DMS - 1);
      padded = outputs + (BLOCK_W + 1)'(SPREAD_MAX + 2 * BEAT_ROUND);
      pass_beats <= RUN_W'(padded >> ROUND_W);
      ring_blocks <= RING_POS_W'({cfg.tier_s1_blocks, cfg.s1_blocks} >> (RING_POS_W * desc.tier));
      slot_limit <= desc.tier == TIER_W'(NUM_TIERS) ? SLOT_CNT_W'(OUT_SLOTS - 1) :
          SLOT_CNT_W'(OUT_SLOTS);
    end
  end

  // Sticky block flags
  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_GAP) begin
      clamp_seen <= 1'b0;
      read_error_seen <= 1'b0;
    end else begin
      if (ctrl[CLAMP_STAGE-1].valid && (clamp_raw_q || top_margin < 0 ||
                                        top_margin > (DELAY_BITS + 2)'(SPREAD_MAX)))
        clamp_seen <= 1'b1;
      if (write_valid && write_error) read_error_seen <= 1'b1;
    end
  end

  // Read the subband factors once per block
  assign k2_rd.en   = state == ST_FACTORS && factor_index < SUBBAND_CNT_W'(NUM_SUBBANDS);
  assign k2_rd.bank = desc.bank;
  assign k2_rd.addr = factor_index[SUBBAND_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_GAP) begin
      factor_index <= '0;
      factor_valid <= '0;
    end else begin
      if (k2_rd.en) factor_index <= factor_index + 1'b1;
      factor_valid <= {factor_valid[0], k2_rd.en};
    end
    factor_slot[0] <= SUBBAND_W'(factor_index);
    factor_slot[1] <= factor_slot[0];
    if (factor_valid[1]) k2_cache[factor_slot[1][SUBBAND_IDX_W-1:0]] <= k2_rd.data;
  end

  chl_sb2_load #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .block_start(state == ST_GAP),
      .run(state == ST_RUN),
      .bank(desc.bank),
      .tier(desc.tier),
      .s1_part(desc.s1_part),
      .s1_block(desc.s1_block),
      .s1_blocks(ring_blocks),
      .pass_groups(pass_groups),
      .pass_beats(pass_beats),
      .k2_cache(k2_cache),
      .k1_top(k1_top[desc.bank]),
      .release_valid(ctrl[READ_STAGE].valid && ctrl[READ_STAGE].release_buffer),
      .release_buffer(ctrl[READ_STAGE].buffer),
      .poison_valid(poison_valid),
      .poison_tier(poison_tier),
      .poison_part(poison_part),
      .poison_block(poison_block),
      .poison_coarse(poison_coarse),
      .poison_subband(poison_subband),
      .poison_failed(poison_failed),
      .s1_rd(s1_rd),
      .dmf_rd(dmf_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .buffer_full(buffer_full),
      .buffer_error(buffer_error),
      .fine_dm(fine_dm),
      .top(top),
      .top_channel_delay(top_channel_delay),
      .write_valid(write_valid),
      .write_error(write_error),
      .write_buffer(write_buffer),
      .write_addr(write_addr),
      .write_part(write_part),
      .write_data(write_data)
  );

  // Compute sequencing
  assign cp_buffer = cp_group[0];
  assign chunk_start = cp_subband == '0;
  assign group_end = cp_subband == SUBBAND_W'(NUM_SUBBANDS - 1) &&
      cp_chunk == last_chunk && cp_fine == FINE_W'(FINE_PER_COARSE - 1);
  // Reserve an output slot before the first subband of a chunk issues. The pipeline
  // never stalls, so a finished chunk must always find a free slot.
  assign issue = state == ST_RUN && cp_group < pass_groups &&
      buffer_full[cp_buffer] && (!chunk_start || slot_reserved < slot_limit);

  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_GAP) begin
      cp_group <= '0;
      cp_fine <= '0;
      cp_chunk <= '0;
      cp_subband <= '0;
    end else if (issue) begin
      if (cp_subband == SUBBAND_W'(NUM_SUBBANDS - 1)) begin
        cp_subband <= '0;
        cp_chunk   <= cp_chunk == last_chunk ? '0 : cp_chunk + 1'b1;
        if (cp_chunk == last_chunk) begin
          cp_fine <= cp_fine + 1'b1;
          if (cp_fine == FINE_W'(FINE_PER_COARSE - 1)) cp_group <= cp_group + 1'b1;
        end
      end else begin
        cp_subband <= cp_subband + 1'b1;
      end
    end
  end

  // Advance the control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= PIPE_STAGES; i++) ctrl[i] <= '0;
    end else begin
      ctrl[1].valid <= issue;
      ctrl[1].first <= chunk_start;
      ctrl[1].last <= cp_subband == SUBBAND_W'(NUM_SUBBANDS - 1);
      ctrl[1].release_buffer <= group_end;
      ctrl[1].buffer <= cp_buffer;
      ctrl[1].error <= buffer_error[cp_buffer];
      ctrl[1].group <= cp_group[COARSE_W-1:0];
      ctrl[1].fine <= cp_fine;
      ctrl[1].chunk <= cp_chunk;
      ctrl[1].subband <= cp_subband;
      for (int i = 2; i <= PIPE_STAGES; i++) ctrl[i] <= ctrl[i-1];
    end
  end

  assign block_end = dd_out.valid && dd_out.ready && dd_out.sample.block_last;

  // Register the multiply operands
  always_ff @(posedge clk) begin
    op_factor <= k2_cache[cp_subband[SUBBAND_IDX_W-1:0]];
    op_dm <= fine_dm[cp_buffer][cp_fine];
    op_top[1] <= top[cp_buffer][cp_subband[SUBBAND_IDX_W-1:0]];
    for (int i = 2; i <= 5; i++) op_top[i] <= op_top[i-1];
  end

  chl_sb_delay u_fine_delay (
      .clk(clk),
      .factor(op_factor),
      .dm(op_dm),
      .delay(delay_raw)
  );

  // Clamp the raw delay
  always_ff @(posedge clk) begin
    clamp_raw <= delay_raw > FACTOR_W'(DELAY2_MAX);
    fine_delay <= delay_raw > FACTOR_W'(DELAY2_MAX) ? DELAY_BITS'(DELAY2_MAX) :
        delay_raw[DELAY_BITS-1:0];
    top_floor <= op_top[DELAY_STAGE] - DELAY_BITS'(SPREAD_MAX);
    round_up[4] <= ROUND_W'(-op_top[DELAY_STAGE]);
  end

  // Measure the delay against the top of the group
  always_ff @(posedge clk) begin
    top_margin   <= $signed({2'b0, op_top[DELAY_STAGE+1]}) - $signed({2'b0, fine_delay});
    fine_delay_q <= fine_delay;
    top_floor_q  <= top_floor;
    clamp_raw_q  <= clamp_raw;
    round_up[5]  <= round_up[4];
  end

  // Limit the delay to the spread below the top
  always_ff @(posedge clk) begin
    if (top_margin < 0) begin
      delta2 <= op_top[5];
      spread <= '0;
    end else if (top_margin > (DELAY_BITS + 2)'(SPREAD_MAX)) begin
      delta2 <= top_floor_q;
      spread <= SPREAD_W'(SPREAD_MAX);
    end else begin
      delta2 <= fine_delay_q;
      spread <= SPREAD_W'(top_margin);
    end
    round_up[6] <= round_up[5];
  end

  // Keep the largest delay of the DM trial
  always_ff @(posedge clk) begin
    if (ctrl[CLAMP_STAGE].valid) begin
      if (ctrl[CLAMP_STAGE].first || delta2 > delta2_max) delta2_max <= delta2;
    end
  end

  // Add the highest subband's delay to the highest channel's stage-1 delay
  always_ff @(posedge clk) begin
    if (ctrl[CLAMP_STAGE].valid && ctrl[CLAMP_STAGE].last) begin
      trial_sweep <= SWEEP_W'(top_channel_delay[ctrl[CLAMP_STAGE].buffer]) + SWEEP_W'(delta2);
    end
  end

  // Form the window start
  always_ff @(posedge clk) begin
    position <= POS_W'(ctrl[CLAMP_STAGE].chunk * S2_LANES) + POS_W'(spread) + POS_W'(round_up[6]);
    subband_base <= RAM_ADDR_W'(ctrl[CLAMP_STAGE].subband * BANK_WORDS);
  end

  // Address one word in each bank
  assign word = position[POS_W-1:SHIFT_W];
  assign even_idx = BANK_IDX_W'((word + 1'b1) >> 1);
  assign odd_idx = BANK_IDX_W'(word >> 1);
  assign even_addr = subband_base + RAM_ADDR_W'(even_idx);
  assign odd_addr = subband_base + RAM_ADDR_W'(odd_idx);

  always_ff @(posedge clk) begin
    word_odd[8] <= word[0];
    word_shift[8] <= position[SHIFT_W-1:0];
    word_odd[9] <= word_odd[8];
    word_shift[9] <= word_shift[8];
    chunk_max[8] <= delta2_max;
    chunk_sweep[8] <= trial_sweep;
    for (int i = 9; i <= PIPE_STAGES; i++) begin
      chunk_max[i]   <= chunk_max[i-1];
      chunk_sweep[i] <= chunk_sweep[i-1];
    end
  end

  // Load one buffer while the other is read
  chl_sb_buffer #(
      .ENTRIES(BUFFER_ENTRIES),
      .WIDTH  (HALF_W)
  ) u_buffer (
      .clk(clk),
      .write_valid(write_valid),
      .write_buffer(write_buffer),
      .write_part(write_part),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_valid(ctrl[READ_STAGE].valid),
      .read_buffer(ctrl[READ_STAGE].buffer),
      .even_addr(even_addr),
      .odd_addr(odd_addr),
      .read_data(ram_q)
  );

  // Put the earlier word first
  assign funnel_in = word_odd[9] ? {ram_q[1], ram_q[0], ram_q[3], ram_q[2]} :
      {ram_q[3], ram_q[2], ram_q[1], ram_q[0]};

  chl_sb_funnel #(
      .LANES(S2_LANES),
      .SAMPLE_W(S1_SUM_W)
  ) u_funnel (
      .clk(clk),
      .words(funnel_in),
      .shift(word_shift[9]),
      .window(window)
  );

  // Add one subband to every lane
  always_ff @(posedge clk) begin
    if (ctrl[ADD_STAGE].valid) begin
      for (int lane = 0; lane < S2_LANES; lane++) begin
        logic signed [S2_SUM_W-1:0] sample;
        sample = S2_SUM_W'($signed(window[lane*S1_SUM_W+:S1_SUM_W]));
        if (ctrl[ADD_STAGE].first) lanes[lane*S2_SUM_W+:S2_SUM_W] <= sample;
        else lanes[lane*S2_SUM_W+:S2_SUM_W] <= lanes[lane*S2_SUM_W+:S2_SUM_W] + sample;
      end
    end
  end

  // Store a finished chunk in an output slot
  assign slot_push = ctrl[PIPE_STAGES].valid && ctrl[PIPE_STAGES].last;

  always_ff @(posedge clk) begin
    if (slot_push) begin
      slot_sums[slot_wr_ptr] <= lanes;
      slot_info[slot_wr_ptr].group <= ctrl[PIPE_STAGES].group;
      slot_info[slot_wr_ptr].fine <= ctrl[PIPE_STAGES].fine;
      slot_info[slot_wr_ptr].chunk <= ctrl[PIPE_STAGES].chunk;
      slot_info[slot_wr_ptr].error <= ctrl[PIPE_STAGES].error;
      slot_info[slot_wr_ptr].sweep <= chunk_sweep[PIPE_STAGES];
      // A tier sample at offset o lies 64 tier samples before J + o
      slot_info[slot_wr_ptr].limit <= $signed(
          {2'b0, chunk_max[PIPE_STAGES]}
      ) + LIMIT_W'(DELAY1_MAX) + (tier_pass ? LIMIT_W'(TIER_LEAD) : '0) - $signed(
          {2'b0, history_gap}
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_wr_ptr <= '0;
      slot_rd_ptr <= '0;
      slot_count <= '0;
      slot_reserved <= '0;
    end else begin
      if (slot_push) slot_wr_ptr <= slot_wr_ptr + 1'b1;
      if (drain_slot_end) slot_rd_ptr <= slot_rd_ptr + 1'b1;
      slot_count <= slot_count + SLOT_CNT_W'(slot_push) - SLOT_CNT_W'(drain_slot_end);
      slot_reserved <= slot_reserved + SLOT_CNT_W'(issue && chunk_start) -
          SLOT_CNT_W'(drain_slot_end);
    end
  end

  // Drain the slots one sample per transfer
  assign advance = !pipe_valid[OUT_STAGE] || dd_out.ready;
  assign drain_load = slot_count != '0 && advance;
  assign drain_slot_end = drain_load && drain_lane == LANE_W'(S2_LANES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      drain_lane <= '0;
    end else if (advance) begin
      pipe_valid <= {pipe_valid[OUT_STAGE-1:1], drain_load};
      if (drain_load) drain_lane <= drain_lane + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    slot_t info;
    logic [BLOCK_W-1:0] time_offset;
    logic flagged;
    if (drain_load) begin
      info = slot_info[slot_rd_ptr];
      time_offset = {info.chunk, drain_lane};
      flagged = info.error || $signed(LIMIT_W'(time_offset)) < info.limit;
      drained.tier <= desc.tier;
      drained.dm <= {info.group, info.fine};
      drained.sweep <= info.sweep;
      drained.time_offset <= time_offset;
      drained.value <= flagged ? '0 : slot_sums[slot_rd_ptr][drain_lane*S2_SUM_W+:S2_SUM_W];
      drained.flag <= flagged;
      drained.dm_first <= time_offset == '0;
      drained.dm_last <= time_offset == last_offset;
      drained.block_last <= time_offset == last_offset && {info.group, info.fine} == last_dm;
      drained.block_index <= desc.index;
      drained.bank <= desc.bank;
      drained.fault <= desc.fault || info.error;
      drained.flush <= desc.flush;
    end
  end

  // Count the masked spectra in each sample's window, of the base or of the pass's tier
  chl_sb2_mask u_mask (
      .clk(clk),
      .rst_n(rst_n),
      .block_start(state == ST_GAP && !tier_pass),
      .block_index(desc.index),
      .history_blocks(history_gap[GAP_W-1:BLOCK_W]),
      .spectrum_mask(desc.spectrum_mask),
      .mask_frac(cfg.mask_frac),
      .trial_start(trial_start && !tier_pass),
      .trial_delay(delta2_max),
      .sample_valid(pipe_valid[1] && !tier_pass),
      .sample_advance(advance),
      .sample_time(drained.time_offset),
      .sample_masked(base_masked)
  );

  chl_sb2_tier_mask u_tier_mask (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(state == ST_GAP && tier_pass),
      .tier(desc.tier),
      .spectrum_mask(desc.spectrum_mask),
      .mask_frac(cfg.mask_frac),
      .trial_start(trial_start && tier_pass),
      .trial_delay(delta2_max),
      .sample_valid(pipe_valid[1] && tier_pass),
      .sample_advance(advance),
      .sample_time(drained.time_offset),
      .sample_masked(tier_masked)
  );

  assign window_masked = tier_pass ? tier_masked : base_masked;

  // Start each trial's window count as soon as chunk 0 has its largest delay. The count is
  // ready six cycles later, one cycle before the trial's first sample can be drained, so it
  // cannot wait for the output slot.
  assign trial_start = ctrl[CLAMP_STAGE+1].valid && ctrl[CLAMP_STAGE+1].last &&
      ctrl[CLAMP_STAGE+1].chunk == '0;

  // Flag the samples whose window holds too many masked spectra
  always_ff @(posedge clk) begin
    if (advance) begin
      counted <= drained;
      out_sample <= counted;
      if (window_masked) begin
        out_sample.flag  <= 1'b1;
        out_sample.value <= '0;
      end
    end
  end

  assign dd_out.valid  = pipe_valid[OUT_STAGE];
  assign dd_out.sample = out_sample;

endmodule

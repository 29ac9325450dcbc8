// Normalizer

module chl_norm
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the normalizer fields are used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_spec_if.sink spec_in,
    chl_norm_if.source norm_out,
    chl_tbl_rd_if.reader chmask_rd,
    output logic [NUM_EVENTS-1:0] events,
    output logic fill_tile
);

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);
  localparam int LANES = 2;
  localparam int PAIRS = GROUP_CHANNELS / LANES;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int STATE_DEPTH = NUM_CHANNELS / LANES;
  localparam int COUNT_W = TILE_W + 1;
  localparam int WARM_W = 7;
  localparam int S2_W = 19;
  localparam int S4_W = 33;
  localparam int ACC_FRAC = 12;
  localparam int MEAN_ACC_W = MEAN_W + ACC_FRAC;
  localparam int VAR_ACC_W = VAR_W + ACC_FRAC;
  localparam int STATE_W = MEAN_ACC_W + VAR_ACC_W + GAIN_W + WARM_W + 2 * COUNT_W + S2_W + S4_W;
  localparam int LAST = 13;
  localparam int LANE_IN = 2;
  localparam int EARLY = 5;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = OUT_PTR_W + 1;
  localparam int Z_W = NORM_W + $clog2(NUM_CHANNELS) + 1;
  localparam int ZPOS_W = Z_W - 1;
  localparam int ZSQ_W = 2 * ZPOS_W;
  localparam int K_W = $clog2(NUM_CHANNELS) + 1;
  localparam int ZK_W = K_W + 8;
  localparam int PENDING_W = 12;
  localparam logic [PENDING_W-1:0] PENDING_LIMIT = PENDING_W'(1024);
  localparam logic [TILE_W-1:0] TILE_LAST = '1;
  localparam logic [GROUP_BITS-1:0] LAST_GROUP = GROUP_BITS'(NUM_GROUPS - 1);
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(PAIRS - 1);

  typedef enum logic [1:0] {
    TOKEN_PAIR,
    TOKEN_END,
    TOKEN_FILL
  } token_kind_e;

  typedef enum logic [2:0] {
    COUNT_SATURATED,
    COUNT_CLIPPED,
    COUNT_RESEED,
    COUNT_KURTOSIS,
    COUNT_ZERO_DM
  } counted_e;

  localparam int NUM_COUNTED = int'(COUNT_ZERO_DM) + 1;

  typedef struct packed {
    logic valid;
    token_kind_e kind;
    logic [GROUP_BITS-1:0] group;
    logic [PAIR_W-1:0] pair;
    logic [OUT_PTR_W-1:0] entry;
    logic [LANES*RAW_W-1:0] samples;
    logic present;
    logic invalid;
    logic tile_first;
    logic tile_last;
    logic fill_pass;
    logic spectrum_mask;
  } token_t;

  // Issue
  spec_beat_t held;
  logic held_valid;
  logic [PAIR_W-1:0] pair;
  logic at_end;
  logic [GROUP_BITS-1:0] fill_group;
  logic fill_pass;
  logic tile_started;
  logic tile_data;
  token_t issue;
  logic issue_alloc;
  logic issue_final;
  logic issue_fire;
  logic pending_full;
  logic [OUT_PTR_W-1:0] group_entry;

  // Pipeline
  token_t stage[1:LAST];
  logic [STATE_W-1:0] state_rd[LANES];
  logic [STATE_W-1:0] state_q[LANES];
  logic [GROUP_CHANNELS-1:0] mask_hold;
  logic [GROUP_CHANNELS-1:0] mask_byte;
  logic [NUM_CHANNELS-1:0] seeded;
  logic enable_q;

  // Lane ports
  logic lane_valid;
  logic [RAW_W-1:0] lane_sample[LANES];
  logic lane_flagged[LANES];
  logic lane_seeded[LANES];
  logic lane_saturated[LANES];
  logic signed [NORM_W-1:0] early_value[LANES];
  logic early_counted[LANES];
  logic clip_event[LANES];
  logic out_valid[LANES];
  logic signed [NORM_W-1:0] out_value[LANES];
  logic out_tile_mask[LANES];
  logic out_seeded[LANES];
  logic reseed_event[LANES];
  logic kurtosis_event[LANES];
  logic [STATE_W-1:0] state_wr[LANES];

  // Zero-DM test
  logic signed [Z_W-1:0] z_sum;
  logic [K_W-1:0] k_sum;
  logic signed [Z_W-1:0] z6;
  logic [K_W-1:0] k6;
  logic [ZSQ_W-1:0] zsq_low7;
  logic [ZSQ_W-1:0] zsq_high7;
  logic [ZK_W-1:0] zk_low7;
  logic [ZK_W-1:0] zk_high7;
  logic z_positive7;
  logic [ZSQ_W-1:0] zsq8;
  logic [ZK_W-1:0] zk8;
  logic z_positive8;
  logic zero_dm_event;

  // Output buffer
  norm_beat_t out_buffer[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] alloc_ptr;
  logic [OUT_PTR_W-1:0] commit_ptr;
  logic [OUT_PTR_W-1:0] read_ptr;
  logic [OUT_COUNT_W-1:0] alloc_count;
  logic [OUT_COUNT_W-1:0] ready_count;
  logic out_commit;
  logic out_pop;

  // Event pacing
  logic [PENDING_W-1:0] pending[NUM_COUNTED];
  logic [1:0] pending_add[NUM_COUNTED];

  // Form the next token from the held beat
  always_comb begin
    issue = '0;
    issue.valid = held_valid;
    issue.group = fill_pass ? fill_group : GROUP_BITS'(held.group);
    issue.pair = pair;
    issue.entry = (pair == '0) ? alloc_ptr : group_entry;
    issue.samples = held.data[pair*LANES*RAW_W+:LANES*RAW_W];
    issue.present = held.kind == SPEC_GROUP && held.present;
    issue.invalid = held.invalid;
    issue.tile_first = !tile_started;
    issue.tile_last = held.index[TILE_W-1:0] == TILE_LAST;
    issue.fill_pass = fill_pass;
    issue_alloc = 1'b1;
    issue_final = 1'b0;
    if (held.kind == SPEC_FILL && !fill_pass) begin
      issue.kind = TOKEN_FILL;
      issue.group = '0;
      issue.entry = alloc_ptr;
      issue.spectrum_mask = 1'b1;
      issue_final = 1'b1;
    end else if (at_end) begin
      issue.kind  = TOKEN_END;
      issue.group = '0;
      issue.entry = alloc_ptr;
      issue_final = 1'b1;
    end else begin
      issue.kind  = TOKEN_PAIR;
      issue_alloc = pair == '0;
      issue_final = pair == LAST_PAIR && !fill_pass && !held.last;
    end
  end

  assign issue_fire = held_valid && !pending_full &&
      (!issue_alloc || alloc_count < OUT_COUNT_W'(OUT_DEPTH));
  assign spec_in.ready = !held_valid || (issue_fire && issue_final);

  // Take the tile as started by an end token issued in the cycle that takes the next beat
  assign tile_data = tile_started || (issue_fire && issue.kind == TOKEN_END);

  // Step through pairs, groups of a tile-end fill, and the end token. The tile sums start
  // from zero with the first spectrum of a tile that runs through the channels, which is
  // not always the one at tile position 0, because that one can be a fill. A tile-end fill
  // makes a pass only when such a spectrum ran. Over a tile of fills the pass would only zero
  // the sums and mask every channel, so the fill leaves as a plain one and fill_tile stands
  // for the masks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_valid <= 1'b0;
      pair <= '0;
      at_end <= 1'b0;
      fill_group <= '0;
      fill_pass <= 1'b0;
      group_entry <= '0;
      tile_started <= 1'b0;
    end else begin
      if (issue_fire) begin
        if (issue_final) held_valid <= 1'b0;
        if (issue.kind == TOKEN_END) tile_started <= 1'b1;
        if (issue.kind == TOKEN_PAIR) begin
          pair <= pair + 1'b1;
          if (pair == '0) group_entry <= alloc_ptr;
          if (pair == LAST_PAIR) begin
            if (fill_pass) begin
              fill_group <= fill_group + 1'b1;
              if (fill_group == LAST_GROUP) at_end <= 1'b1;
            end else if (held.last) begin
              at_end <= 1'b1;
            end
          end
        end
      end
      if (spec_in.valid && spec_in.ready) begin
        held <= spec_in.beat;
        held_valid <= 1'b1;
        pair <= '0;
        at_end <= 1'b0;
        fill_group <= '0;
        fill_pass <= spec_in.beat.kind == SPEC_FILL &&
            spec_in.beat.index[TILE_W-1:0] == TILE_LAST && tile_data;
        if (spec_in.beat.index[TILE_W-1:0] == '0) tile_started <= 1'b0;
      end
    end
  end

  // Read the channel mask byte and the state of both lanes
  assign chmask_rd.en   = issue_fire && issue.kind == TOKEN_PAIR && pair == '0;
  assign chmask_rd.addr = GROUP_W'(issue.group);
  assign chmask_rd.bank = held.bank;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_state
    chl_ram_1w1r #(
        .DEPTH(STATE_DEPTH),
        .WIDTH(STATE_W)
    ) u_state (
        .clk(clk),
        .wr_en(out_valid[lane]),
        .wr_addr({stage[LAST].group, stage[LAST].pair}),
        .wr_data(state_wr[lane]),
        .rd_en(issue_fire && issue.kind == TOKEN_PAIR),
        .rd_addr({issue.group, issue.pair}),
        .rd_data(state_rd[lane])
    );
  end

  // Advance the token pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 1; index <= LAST; index++) stage[index] <= '0;
      mask_hold <= '0;
    end else begin
      stage[1] <= issue_fire ? issue : '0;
      for (int index = 2; index <= LAST; index++) stage[index] <= stage[index-1];
      if (stage[LANE_IN].valid && stage[LANE_IN].kind == TOKEN_PAIR) mask_hold <= mask_byte;
      if (stage[EARLY].valid && stage[EARLY].kind == TOKEN_END) begin
        stage[EARLY+1].spectrum_mask <= stage[EARLY].fill_pass;
      end
      if (stage[8].valid && stage[8].kind == TOKEN_END && !stage[8].fill_pass) begin
        stage[9].spectrum_mask <= cfg.zero_dm_sq != '0 && z_positive8 &&
            ({zsq8, 2'b00} > (ZSQ_W + 2)'({zk8, 8'h00}));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) state_q[lane] <= state_rd[lane];
  end

  // Flag the samples
  assign mask_byte  = (stage[LANE_IN].pair == '0) ? chmask_rd.data[GROUP_CHANNELS-1:0] : mask_hold;
  assign lane_valid = stage[LANE_IN].valid && stage[LANE_IN].kind == TOKEN_PAIR;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic masked;
      logic saturated;
      lane_sample[lane] = stage[LANE_IN].samples[lane*RAW_W+:RAW_W];
      masked = mask_byte[{stage[LANE_IN].pair, 1'(lane)}];
      saturated = lane_sample[lane] >= cfg.sat_level;
      lane_flagged[lane] = !stage[LANE_IN].present || stage[LANE_IN].invalid || masked || saturated;
      lane_saturated[lane] = lane_valid && stage[LANE_IN].present && !stage[LANE_IN].invalid &&
          !masked && saturated;
      lane_seeded[lane] = seeded[{stage[LANE_IN].group, stage[LANE_IN].pair, 1'(lane)}];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [MEAN_ACC_W-1:0] mean;
    logic [VAR_ACC_W-1:0] variance;
    logic [GAIN_W-1:0] gain;
    logic [WARM_W-1:0] warm;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] clips;
    logic [S2_W-1:0] s2;
    logic [S4_W-1:0] s4;
    logic [MEAN_ACC_W-1:0] new_mean;
    logic [VAR_ACC_W-1:0] new_var;
    logic [GAIN_W-1:0] new_gain;
    logic [WARM_W-1:0] new_warm;
    logic [COUNT_W-1:0] new_count;
    logic [COUNT_W-1:0] new_clips;
    logic [S2_W-1:0] new_s2;
    logic [S4_W-1:0] new_s4;

    assign {mean, variance, gain, warm, count, clips, s2, s4} = state_q[lane];
    assign state_wr[lane] = {
      new_mean, new_var, new_gain, new_warm, new_count, new_clips, new_s2, new_s4
    };

    chl_norm_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .alpha_shift(cfg.norm_alpha_shift),
        .clip_sq(cfg.norm_clip_sq),
        .seed_var(cfg.norm_seed_var),
        .kurt_low(cfg.kurt_low),
        .kurt_high(cfg.kurt_high),
        .in_valid(lane_valid),
        .in_sample(lane_sample[lane]),
        .in_flagged(lane_flagged[lane]),
        .in_seeded(lane_seeded[lane]),
        .in_tile_first(stage[LANE_IN].tile_first),
        .in_tile_last(stage[LANE_IN].tile_last),
        .in_mean(mean),
        .in_var(variance),
        .in_gain(gain),
        .in_warm(warm),
        .in_count(count),
        .in_clips(clips),
        .in_s2(s2),
        .in_s4(s4),
        .early_value(early_value[lane]),
        .early_counted(early_counted[lane]),
        .clip_event(clip_event[lane]),
        .out_valid(out_valid[lane]),
        .out_value(out_value[lane]),
        .out_tile_mask(out_tile_mask[lane]),
        .out_seeded(out_seeded[lane]),
        .reseed_event(reseed_event[lane]),
        .kurtosis_event(kurtosis_event[lane]),
        .out_mean(new_mean),
        .out_var(new_var),
        .out_gain(new_gain),
        .out_warm(new_warm),
        .out_count(new_count),
        .out_clips(new_clips),
        .out_s2(new_s2),
        .out_s4(new_s4)
    );
  end

  // Keep the seeded bits, cleared when the block is enabled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seeded   <= '0;
      enable_q <= 1'b0;
    end else begin
      enable_q <= cfg.enable;
      if (cfg.enable && !enable_q) begin
        seeded <= '0;
      end else if (stage[LAST].valid && stage[LAST].kind == TOKEN_PAIR) begin
        for (int lane = 0; lane < LANES; lane++) begin
          seeded[{stage[LAST].group, stage[LAST].pair, 1'(lane)}] <= out_seeded[lane];
        end
      end
    end
  end

  // Sum the output values of a spectrum and test them at its end token
  always_ff @(posedge clk) begin
    logic [ZPOS_W-1:0] z_magnitude;
    if (!rst_n) begin
      z_sum <= '0;
      k_sum <= '0;
    end else if (stage[EARLY].valid && stage[EARLY].kind == TOKEN_END) begin
      z_sum <= '0;
      k_sum <= '0;
    end else if (stage[EARLY].valid && stage[EARLY].kind == TOKEN_PAIR) begin
      z_sum <= z_sum + Z_W'(early_value[0]) + Z_W'(early_value[1]);
      k_sum <= k_sum + K_W'(early_counted[0]) + K_W'(early_counted[1]);
    end
    z6 <= z_sum;
    k6 <= k_sum;
    z_magnitude = z6[Z_W-1] ? '0 : ZPOS_W'(z6);
    z_positive7 <= !z6[Z_W-1] && z6 != '0;
    zsq_low7 <= ZSQ_W'(z_magnitude * z_magnitude[ZPOS_W/2-1:0]);
    zsq_high7 <= ZSQ_W'(z_magnitude * z_magnitude[ZPOS_W-1:ZPOS_W/2]);
    zk_low7 <= ZK_W'(cfg.zero_dm_sq * k6[K_W/2-1:0]);
    zk_high7 <= ZK_W'(cfg.zero_dm_sq * k6[K_W-1:K_W/2]);
    zsq8 <= zsq_low7 + (zsq_high7 << (ZPOS_W / 2));
    zk8 <= zk_low7 + (zk_high7 << (K_W / 2));
    z_positive8 <= z_positive7;
  end

  assign zero_dm_event = stage[9].valid && stage[9].kind == TOKEN_END && !stage[9].fill_pass &&
      stage[9].spectrum_mask;

  // Allocate output entries at issue and fill them at the end of the pipeline
  assign out_commit = stage[LAST].valid &&
      (stage[LAST].kind != TOKEN_PAIR || stage[LAST].pair == LAST_PAIR);
  assign out_pop = norm_out.valid && norm_out.ready;
  assign norm_out.valid = ready_count != '0;
  assign norm_out.beat = out_buffer[read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      commit_ptr <= '0;
      read_ptr <= '0;
      alloc_count <= '0;
      ready_count <= '0;
    end else begin
      if (issue_fire && issue_alloc) alloc_ptr <= alloc_ptr + 1'b1;
      if (out_commit) commit_ptr <= commit_ptr + 1'b1;
      if (out_pop) read_ptr <= read_ptr + 1'b1;
      alloc_count <= alloc_count + OUT_COUNT_W'(issue_fire && issue_alloc) - OUT_COUNT_W'(out_pop);
      ready_count <= ready_count + OUT_COUNT_W'(out_commit) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire && issue_alloc) begin
      out_buffer[alloc_ptr].kind <= issue.kind == TOKEN_PAIR ? NORM_GROUP :
          (issue.kind == TOKEN_END ? NORM_END : NORM_FILL);
      out_buffer[alloc_ptr].index <= held.index;
      out_buffer[alloc_ptr].group <= GROUP_W'(issue.group);
      out_buffer[alloc_ptr].restart <= held.restart;
      out_buffer[alloc_ptr].bank <= held.bank;
      out_buffer[alloc_ptr].spectrum_mask <= issue.kind == TOKEN_FILL;
      out_buffer[alloc_ptr].data <= '0;
      out_buffer[alloc_ptr].tile_mask <= '0;
    end
    if (stage[LAST].valid && stage[LAST].kind == TOKEN_PAIR) begin
      out_buffer[stage[LAST].entry].data[stage[LAST].pair*LANES*NORM_W+:LANES*NORM_W] <= {
        out_value[1], out_value[0]
      };
      out_buffer[stage[LAST].entry].tile_mask[stage[LAST].pair*LANES+:LANES] <= {
        out_tile_mask[1], out_tile_mask[0]
      };
    end
    if (stage[LAST].valid && stage[LAST].kind == TOKEN_END) begin
      out_buffer[stage[LAST].entry].spectrum_mask <= stage[LAST].spectrum_mask;
    end
  end

  // Pace events out one per cycle; the issue stalls before a counter could fill
  always_comb begin
    pending_add[COUNT_SATURATED] = 2'(lane_saturated[0]) + 2'(lane_saturated[1]);
    pending_add[COUNT_CLIPPED] = 2'(clip_event[0]) + 2'(clip_event[1]);
    pending_add[COUNT_RESEED] = 2'(reseed_event[0]) + 2'(reseed_event[1]);
    pending_add[COUNT_KURTOSIS] = 2'(kurtosis_event[0]) + 2'(kurtosis_event[1]);
    pending_add[COUNT_ZERO_DM] = 2'(zero_dm_event);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int kind = 0; kind < NUM_COUNTED; kind++) pending[kind] <= '0;
      events <= '0;
      fill_tile <= 1'b0;
      pending_full <= 1'b0;
    end else begin
      pending_full <= 1'b0;
      for (int kind = 0; kind < NUM_COUNTED; kind++) begin
        pending[kind] <= pending[kind] + PENDING_W'(pending_add[kind]) -
            PENDING_W'(pending[kind] != '0);
        if (pending[kind] >= PENDING_LIMIT) pending_full <= 1'b1;
      end
      events <= '0;
      events[int'(EV_SATURATED)] <= pending[COUNT_SATURATED] != '0;
      events[int'(EV_CLIPPED)] <= pending[COUNT_CLIPPED] != '0;
      events[int'(EV_RESEED)] <= pending[COUNT_RESEED] != '0;
      events[int'(EV_KURTOSIS)] <= pending[COUNT_KURTOSIS] != '0;
      events[int'(EV_ZERO_DM)] <= pending[COUNT_ZERO_DM] != '0;

      // Flag the last fill of a tile of fills
      fill_tile <= issue_fire && issue.kind == TOKEN_FILL && issue.tile_last;
    end
  end

endmodule

// Stage-1 subband dedispersion

module chl_sb1
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int SUBBAND_IDX_W = $clog2(NUM_CHANNELS / SUBBAND_CHANNELS)
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_stage_if.stage stage,
    chl_mem_rd_if.client tm_rd,
    chl_mem_wr_if.client s1_wr,
    output logic poison_valid,
    output logic [RECENT_W-1:0] poison_block,
    output logic [COARSE_IDX_W-1:0] poison_coarse,
    output logic [SUBBAND_IDX_W-1:0] poison_subband,
    output logic poison_failed,
    output logic [TIER_W-1:0] poison_tier,
    output logic [RING_POS_W-1:0] poison_slot,
    output logic [TIER_PART_W-1:0] poison_part,
    chl_tbl_rd_if.reader k1_rd,
    chl_tbl_rd_if.reader dmc_rd,
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_clamp,
    output logic [FAULT_W-1:0] faults
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int SUBBAND_CNT_W = SUBBAND_W + 1;
  localparam int COARSE_CNT_W = COARSE_W + 1;
  localparam int CHANNEL_W = $clog2(SUBBAND_CHANNELS);

  // Tile buffer geometry
  localparam int TILES = S1_TILE_SAMPLES / TILE_SPECTRA;
  localparam int TILE_IDX_W = $clog2(TILES);
  localparam int TILE_CNT_W = TILE_IDX_W + 1;
  localparam int HISTORY_SPAN = S1_HISTORY_BLOCKS * BLOCK_SPECTRA;
  localparam int ROW_WORDS = S1_TILE_SAMPLES / S1_LANES;
  localparam int BANK_WORDS = ROW_WORDS / 2;
  localparam int BUFFER_ENTRIES = SUBBAND_CHANNELS * BANK_WORDS;
  localparam int RAM_ADDR_W = $clog2(BUFFER_ENTRIES);
  localparam int WORD_IDX_W = $clog2(ROW_WORDS);
  localparam int BANK_IDX_W = $clog2(BANK_WORDS);
  localparam int HALF_W = TILE_SPECTRA * NORM_W;
  localparam int WORD_W = S1_LANES * NORM_W;
  localparam int POS_W = $clog2(S1_TILE_SAMPLES);
  localparam int SHIFT_W = $clog2(S1_LANES);
  localparam int LOAD_PENDING_W = $clog2(TILES * SUBBAND_CHANNELS) + 1;

  // Compute loop
  localparam int CHUNKS = BLOCK_SPECTRA / S1_LANES;
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int SUMS_PER_BEAT = AXI_DATA_W / S1_SUM_W;
  localparam int CHUNK_BEATS = S1_LANES / SUMS_PER_BEAT;
  localparam int SERIES_BEATS = BLOCK_SPECTRA / SUMS_PER_BEAT;
  localparam int BEAT_IDX_W = $clog2(CHUNK_BEATS);
  localparam int PIPE_STAGES = 12;
  localparam int DELAY_STAGE = 5;
  localparam int READ_STAGE = 7;
  localparam int WORD_STAGE = READ_STAGE + 1;
  localparam int ADD_STAGE = 11;

  // Write queues
  localparam int OUT_DEPTH = 16;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_CNT_W = OUT_PTR_W + 1;
  localparam int REQ_DEPTH = 4;
  localparam int REQ_PTR_W = $clog2(REQ_DEPTH);
  localparam int REQ_CNT_W = REQ_PTR_W + 1;
  localparam int ACK_CNT_W = 20;
  localparam int RUN_SLOTS = 16;
  localparam int RUN_SLOT_W = $clog2(RUN_SLOTS);
  localparam int RUN_BEAT_W = $clog2(SERIES_BEATS) + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GAP,
    ST_MASK,
    ST_RUN,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic release_buffer;
    logic buffer;
    logic [CHUNK_W-1:0] chunk;
    logic [CHANNEL_W-1:0] channel;
  } ctrl_t;

  typedef struct packed {
    logic [COARSE_IDX_W-1:0] coarse;
    logic [SUBBAND_IDX_W-1:0] subband;
    logic read_failed;
  } series_t;


  state_e state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The flags and the spectrum mask of the descriptor are for later stages.
  blk_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TILES-1:0] zero_tiles;
  logic [RECENT_W-1:0] pass_number;
  logic [RING_POS_W-1:0] first_pos;

  // Pass shape
  logic [RING_POS_W-1:0] ring_tiles;
  logic [COARSE_IDX_W-1:0] last_coarse;
  logic [CHUNK_W-1:0] last_chunk;
  logic [BEAT_IDX_W-1:0] last_push_beat;
  logic [RUN_BEAT_W-1:0] series_beats;
  logic [OFFSET_W-1:0] series_offset;
  logic base_pass;
  logic chunk_end;
  logic coarse_end;

  // Sticky pass flags
  logic clamp_seen;
  logic read_error_seen;
  logic write_error_seen;

  // Loader state
  logic [1:0] buffer_full;
  logic [SUBBAND_CNT_W-1:0] load_subband;
  logic load_active;
  logic [TILE_CNT_W-1:0] load_tile;
  logic [RING_POS_W-1:0] load_pos;
  logic [LOAD_PENDING_W-1:0] load_pending;
  logic load_buffer;
  logic load_step;
  logic load_finish;
  logic [1:0] load_failed;
  logic rd_req_valid;
  mem_req_t rd_req;

  // Registered response
  logic rsp_valid_q;
  logic rsp_error_q;
  logic rsp_buffer_q;
  logic [RAM_ADDR_W-1:0] rsp_addr_q;
  logic [1:0] rsp_part_q;
  logic [HALF_W-1:0] rsp_data_q;

  // Compute state
  logic [SUBBAND_CNT_W-1:0] cp_subband;
  logic [COARSE_CNT_W-1:0] cp_coarse;
  logic [CHUNK_W-1:0] cp_chunk;
  logic [CHANNEL_W-1:0] cp_channel;
  logic cp_buffer;
  logic series_start;
  logic chunk_start;
  logic issue;
  logic subband_end;
  ctrl_t ctrl[1:PIPE_STAGES];
  logic pipe_busy;

  // Delay and address stages
  localparam int DELAY_BITS = $clog2(DELAY1_MAX + 1);
  localparam int DM_SLICE_W = 4;
  localparam int DM_SLICES = FACTOR_W / DM_SLICE_W;
  localparam int SLICE_PRODUCT_W = FACTOR_W + DM_SLICE_W;
  localparam int PRODUCT_W = 2 * FACTOR_W;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (DELAY_FRAC - 1);
  logic [FACTOR_W-1:0] factor_q;
  logic [FACTOR_W-1:0] dm_q;
  logic [SLICE_PRODUCT_W-1:0] slice_product[DM_SLICES];
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits of the rounded product are dropped.
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FACTOR_W-1:0] delay_raw;
  logic [DELAY_BITS-1:0] delta1;
  logic [POS_W-1:0] position;
  logic [RAM_ADDR_W-1:0] channel_base;
  logic [WORD_IDX_W-1:0] word;
  logic [BANK_IDX_W:0] even_idx;
  logic [BANK_IDX_W-1:0] odd_idx;
  logic [RAM_ADDR_W-1:0] even_addr;
  logic [RAM_ADDR_W-1:0] odd_addr;
  logic [2**(WORD_IDX_W+1)+3:0] zero_padded;
  logic [2**TILE_IDX_W-1:0] zero_tiles_padded;
  logic word_odd[WORD_STAGE:WORD_STAGE+1];
  logic [SHIFT_W-1:0] word_shift[WORD_STAGE:WORD_STAGE+1];
  logic [3:0] word_zero[WORD_STAGE:WORD_STAGE+1];

  // Tile buffer words, index {bank, half}
  logic [HALF_W-1:0] ram_q[4];
  logic [2*WORD_W-1:0] funnel_in;
  logic [WORD_W-1:0] window;

  // Lanes and output
  logic [S1_LANES*S1_SUM_W-1:0] lanes;
  logic [S1_LANES*S1_SUM_W-1:0] chunk_sums;
  logic push_active;
  logic [BEAT_IDX_W-1:0] push_beat;
  logic [AXI_DATA_W-1:0] out_fifo[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_CNT_W-1:0] out_count;
  logic [OUT_CNT_W-1:0] out_reserved;
  logic out_pop;
  series_t req_fifo[REQ_DEPTH];
  logic [REQ_PTR_W-1:0] req_wr_ptr;
  logic [REQ_PTR_W-1:0] req_rd_ptr;
  logic [REQ_CNT_W-1:0] req_count;
  logic req_pop;
  logic [ACK_CNT_W-1:0] ack_pending;

  // Series runs awaiting acknowledgement, by tag
  series_t run_series[RUN_SLOTS];
  logic [RUN_BEAT_W-1:0] run_acked[RUN_SLOTS];
  logic [RUN_SLOTS-1:0] run_failed;
  logic [RUN_SLOTS-1:0] run_busy;
  logic [RUN_SLOTS-1:0] run_free;
  logic [RUN_SLOT_W-1:0] run_pick;
  logic run_pick_valid;
  logic [RUN_SLOT_W-1:0] ack_slot;
  logic run_close;
  logic block_finished;

  function automatic logic [RUN_SLOT_W-1:0] lowest_slot(input logic [RUN_SLOTS-1:0] slots);
    lowest_slot = '0;
    for (int slot = RUN_SLOTS - 1; slot >= 0; slot--) begin
      if (slots[slot]) lowest_slot = RUN_SLOT_W'(slot);
    end
  endfunction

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
        ST_GAP:  state <= ST_MASK;
        ST_MASK: state <= ST_RUN;
        ST_RUN: begin
          if (block_finished) state <= ST_DONE;
        end
        default: begin
          stage.done <= 1'b1;
          stage.fault[FAULT_TABLE] <= clamp_seen;
          stage.fault[FAULT_RRESP] <= read_error_seen;
          stage.fault[FAULT_BRESP] <= write_error_seen;
          // Count a clamp in the counter of the pass's own tier
          events[int'(EV_TABLE_CLAMP)] <= clamp_seen && base_pass;
          for (int tier = 1; tier <= NUM_TIERS; tier++) begin
            tier_clamp[tier-1] <= clamp_seen && desc.tier == TIER_W'(tier);
          end
          faults[FAULT_TABLE] <= clamp_seen;
          state <= ST_IDLE;
        end
      endcase
    end
  end

  chl_sb1_pass #(
      .NUM_COARSE(NUM_COARSE)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .capture(state == ST_IDLE && stage.avail),
      .next_desc(stage.desc),
      .gap_step(state == ST_GAP),
      .mask_step(state == ST_MASK),
      .desc(desc),
      .ring_tiles(ring_tiles),
      .last_coarse(last_coarse),
      .last_chunk(last_chunk),
      .last_push_beat(last_push_beat),
      .series_beats(series_beats),
      .series_offset(series_offset),
      .first_pos(first_pos),
      .zero_tiles(zero_tiles),
      .pass_number(pass_number)
  );

  assign base_pass = desc.tier == '0;

  // Set the sticky pass flags
  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_GAP) begin
      clamp_seen <= 1'b0;
      read_error_seen <= 1'b0;
      write_error_seen <= 1'b0;
    end else begin
      if (ctrl[DELAY_STAGE].valid && delay_raw > FACTOR_W'(DELAY1_MAX)) clamp_seen <= 1'b1;
      if (rsp_valid_q && rsp_error_q) read_error_seen <= 1'b1;
      if (s1_wr.ack_valid && s1_wr.ack_error) write_error_seen <= 1'b1;
    end
  end

  // Loader sequencing
  assign load_buffer = load_subband[0];
  assign load_step = load_active && load_tile < TILE_CNT_W'(TILES) &&
      (!rd_req_valid || tm_rd.req_ready);
  assign load_finish = load_active && load_tile == TILE_CNT_W'(TILES) && !rd_req_valid &&
      load_pending == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_subband <= '0;
      load_active <= 1'b0;
      load_tile <= '0;
      load_failed <= '0;
      rd_req_valid <= 1'b0;
      buffer_full <= '0;
    end else begin
      if (rd_req_valid && tm_rd.req_ready) rd_req_valid <= 1'b0;
      if (state == ST_GAP) begin
        load_subband <= '0;
        buffer_full  <= '0;
      end else if (state == ST_RUN && !load_active && load_subband < SUBBAND_CNT_W'(NUM_SUBBANDS)
                   && !buffer_full[load_buffer]) begin
        load_active <= 1'b1;
        load_tile <= '0;
        load_pos <= first_pos;
        load_failed[load_buffer] <= 1'b0;
      end
      if (load_step) begin
        rd_req_valid <= !zero_tiles_padded[load_tile[TILE_IDX_W-1:0]];
        rd_req.ring <= RING_TM;
        rd_req.tier <= desc.tier;
        rd_req.stream <= '0;
        rd_req.offset <= OFFSET_W'(load_pos * NUM_CHANNELS) +
            OFFSET_W'(load_subband * SUBBAND_CHANNELS);
        rd_req.beats <= RUN_W'(SUBBAND_CHANNELS);
        rd_req.tag <= TAG_W'({load_buffer, load_tile[TILE_IDX_W-1:0]});
        load_tile <= load_tile + 1'b1;
        if (load_pos == ring_tiles - 1'b1) load_pos <= '0;
        else load_pos <= load_pos + 1'b1;
      end
      if (load_finish) begin
        load_active <= 1'b0;
        load_subband <= load_subband + 1'b1;
        buffer_full[load_buffer] <= 1'b1;
      end
      if (ctrl[READ_STAGE].valid && ctrl[READ_STAGE].release_buffer) begin
        buffer_full[ctrl[READ_STAGE].buffer] <= 1'b0;
      end

      // Mark a load with a failed beat, so that every series summed from it is poisoned
      if (rsp_valid_q && rsp_error_q) load_failed[rsp_buffer_q] <= 1'b1;
    end
  end

  assign tm_rd.req_valid = rd_req_valid;
  assign tm_rd.req = rd_req;

  // Count beats still to come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pending <= '0;
    end else begin
      load_pending <= load_pending +
          ((rd_req_valid && tm_rd.req_ready) ? LOAD_PENDING_W'(SUBBAND_CHANNELS) : '0) -
          LOAD_PENDING_W'(rsp_valid_q);
    end
  end

  // Register the returned beats
  always_ff @(posedge clk) begin
    logic [TILE_IDX_W-1:0] tile;
    logic [ CHANNEL_W-1:0] channel;
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= tm_rd.rsp_valid;
    end
    tile = tm_rd.rsp_tag[TILE_IDX_W-1:0];
    channel = tm_rd.rsp_beat[CHANNEL_W-1:0];
    rsp_error_q  <= tm_rd.rsp_error;
    rsp_data_q   <= tm_rd.rsp_error ? '0 : tm_rd.rsp_data;
    rsp_part_q   <= tile[1:0];
    rsp_buffer_q <= tm_rd.rsp_tag[TILE_IDX_W];
    rsp_addr_q   <= RAM_ADDR_W'(channel * BANK_WORDS) + RAM_ADDR_W'(tile[TILE_IDX_W-1:2]);
  end

  // Compute sequencing
  assign cp_buffer = cp_subband[0];
  assign chunk_start = cp_channel == '0;
  assign series_start = chunk_start && cp_chunk == '0;
  assign chunk_end = cp_chunk == last_chunk;
  assign coarse_end = cp_coarse == COARSE_CNT_W'(last_coarse);
  assign subband_end = cp_channel == CHANNEL_W'(SUBBAND_CHANNELS - 1) && chunk_end && coarse_end;
  // Reserve queue space for a whole chunk before its first channel issues. The pipeline
  // never stalls, so a chunk must always find room when its sums come out.
  assign issue = state == ST_RUN && cp_subband < SUBBAND_CNT_W'(NUM_SUBBANDS) &&
      buffer_full[cp_buffer] &&
      (!chunk_start || out_reserved <= OUT_CNT_W'(OUT_DEPTH - CHUNK_BEATS)) &&
      (!series_start || req_count < REQ_CNT_W'(REQ_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_GAP) begin
      cp_subband <= '0;
      cp_coarse  <= '0;
      cp_chunk   <= '0;
      cp_channel <= '0;
    end else if (issue) begin
      cp_channel <= cp_channel + 1'b1;
      if (cp_channel == CHANNEL_W'(SUBBAND_CHANNELS - 1)) begin
        cp_chunk <= chunk_end ? '0 : cp_chunk + 1'b1;
        if (chunk_end) begin
          if (coarse_end) begin
            cp_coarse  <= '0;
            cp_subband <= cp_subband + 1'b1;
          end else begin
            cp_coarse <= cp_coarse + 1'b1;
          end
        end
      end
    end
  end

  // Read the delay factors
  assign k1_rd.en = issue;
  assign k1_rd.bank = desc.bank;
  assign k1_rd.addr = CHAN_W'(cp_subband * SUBBAND_CHANNELS) + CHAN_W'(cp_channel);
  assign dmc_rd.en = issue;
  assign dmc_rd.bank = desc.bank;
  assign dmc_rd.addr = {desc.tier, cp_coarse[COARSE_W-1:0]};

  // Advance the control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= PIPE_STAGES; i++) ctrl[i] <= '0;
    end else begin
      ctrl[1].valid <= issue;
      ctrl[1].first <= cp_channel == '0;
      ctrl[1].last <= cp_channel == CHANNEL_W'(SUBBAND_CHANNELS - 1);
      ctrl[1].release_buffer <= subband_end;
      ctrl[1].buffer <= cp_buffer;
      ctrl[1].chunk <= cp_chunk;
      ctrl[1].channel <= cp_channel;
      for (int i = 2; i <= PIPE_STAGES; i++) ctrl[i] <= ctrl[i-1];
    end
  end

  always_comb begin
    pipe_busy = 1'b0;
    for (int i = 1; i <= PIPE_STAGES; i++) pipe_busy = pipe_busy | ctrl[i].valid;
  end

  // Multiply the channel factor by 4-bit slices of the DM factor. The table words are taken
  // into flops first, and the slices are this narrow because a product by half the DM factor
  // missed the clock in synthesis.
  always_ff @(posedge clk) begin
    factor_q <= k1_rd.data;
    dm_q <= dmc_rd.data;
  end

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < DM_SLICES; slice++) begin
      slice_product[slice] <= factor_q * dm_q[slice*DM_SLICE_W+:DM_SLICE_W];
    end
  end

  // Round half up and drop the fraction
  always_comb begin
    product = ROUND_HALF;
    for (int slice = 0; slice < DM_SLICES; slice++) begin
      product = product + (PRODUCT_W'(slice_product[slice]) << (slice * DM_SLICE_W));
    end
  end

  always_ff @(posedge clk) begin
    delay_raw <= product[PRODUCT_W-1:DELAY_FRAC];
  end

  // Clamp the delay
  always_ff @(posedge clk) begin
    delta1 <= delay_raw > FACTOR_W'(DELAY1_MAX) ? DELAY_BITS'(DELAY1_MAX) :
        delay_raw[DELAY_BITS-1:0];
  end

  // Form the window start
  always_ff @(posedge clk) begin
    channel_base <= RAM_ADDR_W'(ctrl[DELAY_STAGE+1].channel * BANK_WORDS);
    position <= POS_W'(HISTORY_SPAN) + POS_W'(ctrl[DELAY_STAGE+1].chunk * S1_LANES) -
        POS_W'(delta1);
  end

  // Address one word in each bank
  assign word = position[POS_W-1:SHIFT_W];
  assign even_idx = (BANK_IDX_W + 1)'((word + 1'b1) >> 1);
  assign odd_idx = BANK_IDX_W'(word >> 1);
  // A window that starts on the last word needs no even word, so its index is held in range.
  assign even_addr = channel_base +
      RAM_ADDR_W'(even_idx > (BANK_IDX_W + 1)'(BANK_WORDS - 1) ? BANK_WORDS - 1 : even_idx);
  assign odd_addr = channel_base + RAM_ADDR_W'(odd_idx);
  // Pad the tile flags to every index value, so no read passes an end
  assign zero_tiles_padded = {(2 ** TILE_IDX_W - TILES)'(0), zero_tiles};
  assign zero_padded = {(2 ** (WORD_IDX_W + 1) + 4 - TILES)'(0), zero_tiles};

  always_ff @(posedge clk) begin
    word_odd[WORD_STAGE] <= word[0];
    word_shift[WORD_STAGE] <= position[SHIFT_W-1:0];
    word_zero[WORD_STAGE] <= zero_padded[2*word+:4];
    word_odd[WORD_STAGE+1] <= word_odd[WORD_STAGE];
    word_shift[WORD_STAGE+1] <= word_shift[WORD_STAGE];
    word_zero[WORD_STAGE+1] <= word_zero[WORD_STAGE];
  end

  // Load one buffer while the other is read
  chl_sb_buffer #(
      .ENTRIES(BUFFER_ENTRIES),
      .WIDTH  (HALF_W)
  ) u_buffer (
      .clk(clk),
      .write_valid(rsp_valid_q),
      .write_buffer(rsp_buffer_q),
      .write_part(rsp_part_q),
      .write_addr(rsp_addr_q),
      .write_data(rsp_data_q),
      .read_valid(ctrl[READ_STAGE].valid),
      .read_buffer(ctrl[READ_STAGE].buffer),
      .even_addr(even_addr),
      .odd_addr(odd_addr),
      .read_data(ram_q)
  );

  // Order the two words and clear tiles before the history start
  always_comb begin
    logic [HALF_W-1:0] quarter[4];
    if (word_odd[WORD_STAGE+1]) begin
      quarter[0] = ram_q[2];
      quarter[1] = ram_q[3];
      quarter[2] = ram_q[0];
      quarter[3] = ram_q[1];
    end else begin
      quarter[0] = ram_q[0];
      quarter[1] = ram_q[1];
      quarter[2] = ram_q[2];
      quarter[3] = ram_q[3];
    end
    for (int i = 0; i < 4; i++) begin
      funnel_in[i*HALF_W+:HALF_W] = word_zero[WORD_STAGE+1][i] ? '0 : quarter[i];
    end
  end

  chl_sb_funnel #(
      .LANES(S1_LANES),
      .SAMPLE_W(NORM_W)
  ) u_funnel (
      .clk(clk),
      .words(funnel_in),
      .shift(word_shift[WORD_STAGE+1]),
      .window(window)
  );

  // Add one channel to every lane
  always_ff @(posedge clk) begin
    if (ctrl[ADD_STAGE].valid) begin
      for (int lane = 0; lane < S1_LANES; lane++) begin
        logic signed [S1_SUM_W-1:0] sample;
        sample = S1_SUM_W'($signed(window[lane*NORM_W+:NORM_W]));
        if (ctrl[ADD_STAGE].first) lanes[lane*S1_SUM_W+:S1_SUM_W] <= sample;
        else lanes[lane*S1_SUM_W+:S1_SUM_W] <= lanes[lane*S1_SUM_W+:S1_SUM_W] + sample;
      end
    end
  end

  // Hand a finished chunk to the output queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_active <= 1'b0;
      push_beat   <= '0;
    end else if (ctrl[ADD_STAGE+1].valid && ctrl[ADD_STAGE+1].last) begin
      push_active <= 1'b1;
      push_beat   <= '0;
    end else if (push_active) begin
      push_beat <= push_beat + 1'b1;
      if (push_beat == last_push_beat) push_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl[ADD_STAGE+1].valid && ctrl[ADD_STAGE+1].last) chunk_sums <= lanes;
  end

  // Output beat queue
  assign out_pop = s1_wr.data_valid && s1_wr.data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count <= '0;
      out_reserved <= '0;
    end else begin
      if (push_active) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) out_rd_ptr <= out_rd_ptr + 1'b1;
      out_count <= out_count + OUT_CNT_W'(push_active) - OUT_CNT_W'(out_pop);
      out_reserved <= out_reserved +
          ((issue && chunk_start) ? OUT_CNT_W'(last_push_beat) + 1'b1 : '0) - OUT_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_active) out_fifo[out_wr_ptr] <= chunk_sums[push_beat*AXI_DATA_W+:AXI_DATA_W];
  end

  assign s1_wr.data_valid = out_count != '0;
  assign s1_wr.data = out_fifo[out_rd_ptr];

  // Series request queue
  assign req_pop = s1_wr.req_valid && s1_wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wr_ptr <= '0;
      req_rd_ptr <= '0;
      req_count  <= '0;
    end else begin
      if (issue && series_start) req_wr_ptr <= req_wr_ptr + 1'b1;
      if (req_pop) req_rd_ptr <= req_rd_ptr + 1'b1;
      req_count <= req_count + REQ_CNT_W'(issue && series_start) - REQ_CNT_W'(req_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue && series_start) begin
      req_fifo[req_wr_ptr].coarse <= cp_coarse[COARSE_IDX_W-1:0];
      req_fifo[req_wr_ptr].subband <= cp_subband[SUBBAND_IDX_W-1:0];
      req_fifo[req_wr_ptr].read_failed <= load_failed[cp_buffer];
    end
  end

  assign s1_wr.req_valid = req_count != '0 && run_pick_valid;
  assign s1_wr.req.ring = RING_S1;
  assign s1_wr.req.tier = desc.tier;
  assign s1_wr.req.stream = STREAM_W'(req_fifo[req_rd_ptr].coarse * NUM_SUBBANDS) +
      STREAM_W'(req_fifo[req_rd_ptr].subband);
  assign s1_wr.req.offset = series_offset;
  assign s1_wr.req.beats = RUN_W'(series_beats);
  assign s1_wr.req.tag = TAG_W'(run_pick);

  // Pick the next run slot ahead of the request. The slot on offer is left out, so the pick
  // needs no term of the handshake and a slow run only holds its own slot.
  always_comb begin
    run_free = ~run_busy;
    if (run_pick_valid) run_free[run_pick] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_pick_valid <= 1'b0;
      run_pick <= '0;
    end else if (!run_pick_valid || req_pop) begin
      run_pick_valid <= |run_free;
      run_pick <= lowest_slot(run_free);
    end
  end

  // Collect the bursts of a run and report its result for the stage-2 poison map
  assign ack_slot = s1_wr.ack_tag[RUN_SLOT_W-1:0];
  assign run_close = s1_wr.ack_valid &&
      run_acked[ack_slot] + RUN_BEAT_W'(s1_wr.ack_beats) == series_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_busy   <= '0;
      run_failed <= '0;
      for (int slot = 0; slot < RUN_SLOTS; slot++) run_acked[slot] <= '0;
    end else begin
      if (req_pop) begin
        run_busy[run_pick]   <= 1'b1;
        run_acked[run_pick]  <= '0;
        run_failed[run_pick] <= 1'b0;
        run_series[run_pick] <= req_fifo[req_rd_ptr];
      end
      if (s1_wr.ack_valid) begin
        run_acked[ack_slot] <= run_acked[ack_slot] + RUN_BEAT_W'(s1_wr.ack_beats);
        if (s1_wr.ack_error) run_failed[ack_slot] <= 1'b1;
      end
      if (run_close) run_busy[ack_slot] <= 1'b0;
    end
  end

  // Report the run against the block or tier slot use in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_valid <= 1'b0;
    end else begin
      poison_valid <= run_close;
    end
    poison_block <= pass_number - 1'b1;
    poison_coarse <= run_series[ack_slot].coarse;
    poison_subband <= run_series[ack_slot].subband;
    poison_failed <= run_failed[ack_slot] || s1_wr.ack_error || run_series[ack_slot].read_failed;
    poison_tier <= desc.tier;
    poison_slot <= desc.s1_block;
    poison_part <= desc.s1_part;
  end

  // Count beats awaiting acknowledgement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_pending <= '0;
    end else begin
      ack_pending <= ack_pending + (req_pop ? ACK_CNT_W'(series_beats) : '0) -
          (s1_wr.ack_valid ? ACK_CNT_W'(s1_wr.ack_beats) : '0);
    end
  end

  assign block_finished = cp_subband == SUBBAND_CNT_W'(NUM_SUBBANDS) && !pipe_busy &&
      !push_active && out_count == '0 && req_count == '0 && ack_pending == '0;

endmodule

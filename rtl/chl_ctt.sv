// Corner turn

module chl_ctt
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring size is used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_norm_if.sink norm_in,
    chl_mem_wr_if.client tm_wr,
    chl_tile_if.ctt tile,
    input logic [NUM_TIERS-1:0] claim_tier_enable,
    input logic [RING_POS_W-1:0] claim_tier_pos[NUM_TIERS],
    chl_tier_beat_if.ctt tier_beat,
    output logic [NUM_EVENTS-1:0] events
);

  localparam int NUM_BANKS = TILE_SPECTRA;
  localparam int BANK_W = TILE_W;
  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int HALVES = 2;
  localparam int BEAT_COUNT_W = CHANNEL_W + 1;
  // Two bursts of buffer let the readout stream while one side lags by a burst
  localparam int OUT_DEPTH = 16;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = OUT_PTR_W + 1;
  localparam int RUN_BEATS = 8;
  // A slow acknowledgement may leave several earlier tiles open while later ones stream
  localparam int TRACK_DEPTH = 4;
  localparam int TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int TRACK_COUNT_W = TRACK_PTR_W + 1;
  localparam int MASK_COUNT_W = TILE_W + 1;
  localparam logic [TILE_W-1:0] LAST_SPECTRUM = TILE_W'(TILE_SPECTRA - 1);
  localparam logic [MASK_COUNT_W-1:0] ALL_MASKED = MASK_COUNT_W'(TILE_SPECTRA);
  localparam logic [BEAT_COUNT_W-1:0] TILE_BEATS = BEAT_COUNT_W'(NUM_CHANNELS);
  localparam logic [OFFSET_W-1:0] TILE_OFFSET_STEP = OFFSET_W'(NUM_CHANNELS);
  localparam logic [OUT_COUNT_W-1:0] OUT_FULL = OUT_COUNT_W'(OUT_DEPTH);
  localparam logic [OUT_COUNT_W-1:0] RUN_IN_HAND = OUT_COUNT_W'(RUN_BEATS);
  localparam logic [RUN_W-1:0] RUN_LENGTH = RUN_W'(RUN_BEATS);
  localparam logic [OFFSET_W-1:0] RUN_OFFSET_STEP = OFFSET_W'(RUN_BEATS);
  localparam logic [BEAT_COUNT_W-1:0] LAST_RUN_START = BEAT_COUNT_W'(NUM_CHANNELS - RUN_BEATS);
  localparam logic [TRACK_COUNT_W-1:0] TRACK_FULL = TRACK_COUNT_W'(TRACK_DEPTH);
  localparam int LANE_W = $clog2(GROUP_CHANNELS);
  localparam int GROUP_SEL_W = CHANNEL_W - LANE_W;
  localparam int SHIFT_W = $clog2(AXI_DATA_W);
  localparam logic [SHIFT_W-1:0] SAMPLE_BITS = SHIFT_W'(NORM_W);

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_STREAM
  } read_state_e;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_REQUEST,
    RUN_DATA
  } run_state_e;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic restart;
    logic bank;
    logic empty;
    logic [MASK_COUNT_W-1:0] masked;
    logic [TILE_SPECTRA-1:0] spectrum_mask;
  } tile_info_t;

  // Fill side
  logic fill_half;
  logic [1:0] half_full;
  logic in_fire;
  logic in_group;
  logic in_end;
  logic in_masked;
  logic [TILE_W-1:0] in_spectrum;

  // Per-half masks and tile fields
  logic [NUM_CHANNELS-1:0] tile_mask[2];
  logic [TILE_SPECTRA-1:0] spectrum_mask[2];
  logic [MASK_COUNT_W-1:0] masked_count[2];
  logic [INDEX_W-1:0] half_index[2];
  logic [1:0] half_restart;
  logic [1:0] half_bank;

  // Bank ports
  logic [CHANNEL_W-1:0] lane_channel[GROUP_CHANNELS];
  logic [BANK_W-1:0] lane_bank[GROUP_CHANNELS];
  logic [CHANNEL_W-1:0] lane_address[GROUP_CHANNELS];
  logic [NUM_BANKS-1:0] wr_en_next;
  logic [CHANNEL_W-1:0] wr_addr_next[NUM_BANKS];
  logic [NORM_W-1:0] wr_data_next[NUM_BANKS];
  logic [NUM_BANKS-1:0] wr_en;
  logic wr_half;
  logic [HALVES-1:0] half_write;
  logic [HALVES-1:0] half_read;
  logic [CHANNEL_W-1:0] wr_addr[NUM_BANKS];
  logic [NORM_W-1:0] wr_data[NUM_BANKS];
  logic [NORM_W-1:0] half_rd_data[NUM_BANKS][HALVES];
  logic [NORM_W-1:0] rd_data[NUM_BANKS];

  // Readout
  read_state_e read_state;
  logic read_half;
  logic claim;
  logic claim_empty;
  logic claim_skip;
  logic half_release;
  logic read_empty;
  logic empty_beat;
  logic [NUM_TIERS-1:0] tier_held_enable;
  logic [BEAT_COUNT_W-1:0] read_channel;
  logic [BANK_W-1:0] read_rotation;
  logic [CHANNEL_W-1:0] read_address;
  logic read_issue;
  logic valid_a;
  logic read_half_a;
  logic [BANK_W-1:0] rotation_a;
  logic tile_mask_a;
  logic valid_b;
  logic [BANK_W-1:0] rotation_b;
  logic tile_mask_b;
  logic [AXI_DATA_W-1:0] word_b;
  logic [AXI_DATA_W-1:0] beat_c;
  logic [AXI_DATA_W-1:0] rotated_c;
  logic [RING_POS_W-1:0] tile_pos;
  logic [OFFSET_W-1:0] tile_offset;
  logic tile_pos_wrap;

  // Output buffer, pointers one bit wider than the index
  logic [AXI_DATA_W-1:0] out_buffer[OUT_DEPTH];
  logic [OUT_COUNT_W-1:0] out_issue_ptr;
  logic [OUT_COUNT_W-1:0] out_wr_ptr;
  logic [OUT_COUNT_W-1:0] base_ptr;
  logic [OUT_COUNT_W-1:0] tier_ptr;
  logic [OUT_COUNT_W-1:0] base_count;
  logic [OUT_COUNT_W-1:0] tier_count;
  logic [OUT_COUNT_W-1:0] out_used;

  // Base runs and tier beats read the buffer each at their own pace
  run_state_e run_state;
  logic base_fire;
  logic tier_fire;
  logic [BEAT_COUNT_W-1:0] base_beats;
  logic [BEAT_COUNT_W-1:0] tier_beats;
  logic [BEAT_COUNT_W-1:0] run_start;
  logic [RUN_W-1:0] run_left;
  logic run_last;
  logic run_next;
  logic base_end;
  logic tier_end;
  logic [OFFSET_W-1:0] run_offset;
  logic [TAG_W-1:0] read_tag;
  logic [PLACE_W-1:0] read_place;
  logic [NUM_TIERS-1:0] read_tier_enable;
  logic [RING_POS_W-1:0] read_tier_pos[NUM_TIERS];

  // Tiles awaiting acknowledgement
  tile_info_t track_info[TRACK_DEPTH];
  logic [RING_POS_W-1:0] track_tile_pos[TRACK_DEPTH];
  logic [BEAT_COUNT_W-1:0] track_acked[TRACK_DEPTH];
  logic [TRACK_DEPTH-1:0] track_fault;
  logic [TRACK_DEPTH-1:0] track_valid;
  logic [TRACK_PTR_W-1:0] track_head;
  logic [TRACK_PTR_W-1:0] track_tail;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic track_pop;

  assign events = '0;

  // Accept beats while the half being filled is free
  assign norm_in.ready = !half_full[fill_half];
  assign in_fire = norm_in.valid && norm_in.ready;
  assign in_spectrum = norm_in.beat.index[TILE_W-1:0];
  assign in_group = in_fire && (norm_in.beat.kind == NORM_GROUP);
  assign in_end = in_fire && (norm_in.beat.kind == NORM_END || norm_in.beat.kind == NORM_FILL);
  assign in_masked = (norm_in.beat.kind == NORM_FILL) || norm_in.beat.spectrum_mask;

  // Map the eight lanes of a group
  for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_lane
    assign lane_channel[lane] = {norm_in.beat.group[GROUP_SEL_W-1:0], LANE_W'(lane)};

    chl_ctt_map #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .NUM_BANKS(NUM_BANKS)
    ) u_map (
        .spectrum(in_spectrum),
        .channel(lane_channel[lane]),
        .bank(lane_bank[lane]),
        .address(lane_address[lane])
    );
  end

  // Route each lane to its bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wr_en_next[bank]   = 1'b0;
      wr_addr_next[bank] = '0;
      wr_data_next[bank] = '0;
      for (int lane = 0; lane < GROUP_CHANNELS; lane++) begin
        if (lane_bank[lane] == bank[BANK_W-1:0]) begin
          wr_en_next[bank]   = in_group;
          wr_addr_next[bank] = lane_address[lane];
          wr_data_next[bank] = norm_in.beat.data[lane*NORM_W+:NORM_W];
        end
      end
    end
  end

  // Register the bank writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en <= '0;
    end else begin
      wr_en <= wr_en_next;
    end
  end

  always_ff @(posedge clk) begin
    wr_half <= fill_half;
    wr_addr <= wr_addr_next;
    wr_data <= wr_data_next;
  end

  // Fill state and masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_half <= 1'b0;
      half_full <= '0;
      for (int half = 0; half < 2; half++) begin
        tile_mask[half] <= '0;
        spectrum_mask[half] <= '0;
        masked_count[half] <= '0;
        half_index[half] <= '0;
      end
      half_restart <= '0;
      half_bank <= '0;
    end else begin
      if (in_fire && in_spectrum == '0) begin
        half_index[fill_half] <= {norm_in.beat.index[INDEX_W-1:TILE_W], TILE_W'(0)};
        half_restart[fill_half] <= norm_in.beat.restart;
        half_bank[fill_half] <= norm_in.beat.bank;
      end

      if (in_group) begin
        for (int lane = 0; lane < GROUP_CHANNELS; lane++) begin
          if (norm_in.beat.tile_mask[lane]) tile_mask[fill_half][lane_channel[lane]] <= 1'b1;
        end
      end

      if (in_end && in_masked) begin
        spectrum_mask[fill_half][in_spectrum] <= 1'b1;
        masked_count[fill_half] <= masked_count[fill_half] + 1'b1;
      end

      if (in_end && in_spectrum == LAST_SPECTRUM) begin
        half_full[fill_half] <= 1'b1;
        fill_half <= !fill_half;
      end

      // Clear the half just read out, never the one being filled
      if (half_release) begin
        half_full[read_half] <= 1'b0;
        tile_mask[read_half] <= '0;
        spectrum_mask[read_half] <= '0;
        masked_count[read_half] <= '0;
      end
    end
  end

  // Bank RAMs, one single-port RAM per tile half. A half is written only while it is not full
  // and read only while it is, so the two never meet on one RAM.
  for (genvar half = 0; half < HALVES; half++) begin : g_port
    assign half_write[half] = wr_en != '0 && wr_half == (half == 1);
    assign half_read[half]  = read_issue && read_half == (half == 1);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic write;

      assign write = wr_en[bank] && half_write[half];

      chl_ram_1p #(
          .DEPTH(NUM_CHANNELS),
          .WIDTH(NORM_W)
      ) u_ram (
          .clk(clk),
          .en(write || half_read[half]),
          .we(write),
          .addr(write ? wr_addr[bank] : read_address),
          .wdata(wr_data[bank]),
          .rdata(half_rd_data[bank][half])
      );
    end

    assign rd_data[bank] = half_rd_data[bank][read_half_a];
  end

  // Read one channel of all 32 spectra
  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_read_map (
      .spectrum('0),
      .channel(read_channel[CHANNEL_W-1:0]),
      .bank(read_rotation),
      .address(read_address)
  );

  assign claim = (read_state == READ_IDLE) && half_full[read_half] && tile.space &&
      (track_count < TRACK_FULL);
  assign claim_empty = masked_count[read_half] == ALL_MASKED;
  assign claim_skip = claim_empty && claim_tier_enable == '0 && tier_held_enable == '0;
  assign read_issue = (read_state == READ_STREAM) && (read_channel < TILE_BEATS) &&
      (out_used < OUT_FULL);
  assign base_fire = tm_wr.data_valid && tm_wr.data_ready;
  assign tier_fire = tier_beat.valid && tier_beat.ready;
  assign base_end = (base_beats == TILE_BEATS) || (base_fire && base_beats == TILE_BEATS - 1'b1);
  assign tier_end = (tier_beats == TILE_BEATS) ||
      (tier_fire && (empty_beat || tier_beats == TILE_BEATS - 1'b1));
  assign half_release = (read_state == READ_STREAM) && base_end && tier_end;
  assign tile_pos_wrap = (RING_POS_W + 1)'(tile_pos) + 1'b1 >= (RING_POS_W + 1)'(cfg.tm_tiles);

  assign tile.claim = claim;

  // Readout sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      read_half <= 1'b0;
      read_channel <= '0;
      tile_pos <= '0;
      tile_offset <= '0;
      read_tag <= '0;
      read_empty <= 1'b0;
    end else begin
      case (read_state)
        READ_IDLE: begin
          if (claim) begin
            read_tag <= tile_pos[TAG_W-1:0];
            tile_pos <= tile_pos_wrap ? '0 : tile_pos + 1'b1;
            tile_offset <= tile_pos_wrap ? '0 : tile_offset + TILE_OFFSET_STEP;
            read_channel <= claim_empty ? TILE_BEATS : '0;
            read_empty <= claim_empty;
            read_state <= READ_STREAM;
          end
        end
        READ_STREAM: begin
          if (half_release) begin
            read_half  <= !read_half;
            read_state <= READ_IDLE;
          end
        end
        default: read_state <= READ_IDLE;
      endcase

      if (read_issue) read_channel <= read_channel + 1'b1;
    end
  end

  // Read pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
    end else begin
      valid_a <= read_issue;
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    read_half_a <= read_half;
    rotation_a  <= read_rotation;
    tile_mask_a <= tile_mask[read_half][read_channel[CHANNEL_W-1:0]];
    rotation_b  <= rotation_a;
    tile_mask_b <= tile_mask_a;
    for (int bank = 0; bank < NUM_BANKS; bank++) word_b[bank*NORM_W+:NORM_W] <= rd_data[bank];
  end

  // Restore spectrum order and zero masked samples
  assign rotated_c = AXI_DATA_W'({word_b, word_b} >> (SHIFT_W'(rotation_b) * SAMPLE_BITS));

  always_comb begin
    for (int spectrum = 0; spectrum < TILE_SPECTRA; spectrum++) begin
      if (tile_mask_b || spectrum_mask[read_half][spectrum]) begin
        beat_c[spectrum*NORM_W+:NORM_W] = '0;
      end else begin
        beat_c[spectrum*NORM_W+:NORM_W] = rotated_c[spectrum*NORM_W+:NORM_W];
      end
    end
  end

  // Output buffer occupancy. An entry is reserved at its bank read and freed once both sides
  // passed it, so the side that lags holds the space.
  assign base_count = out_wr_ptr - base_ptr;
  assign tier_count = out_wr_ptr - tier_ptr;
  assign out_used   = out_issue_ptr - ((base_count > tier_count) ? base_ptr : tier_ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_issue_ptr <= '0;
      out_wr_ptr <= '0;
      base_ptr <= '0;
      tier_ptr <= '0;
    end else begin
      if (read_issue) out_issue_ptr <= out_issue_ptr + 1'b1;
      if (valid_b) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (base_fire) base_ptr <= base_ptr + 1'b1;
      if (tier_fire && !empty_beat) tier_ptr <= tier_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) out_buffer[out_wr_ptr[OUT_PTR_W-1:0]] <= beat_c;
  end

  // Ask for a run only once all its beats are buffered, so a granted run never waits for the
  // tier side. A run that closes goes straight to the next one if its beats are in hand.
  assign run_last = base_fire && (run_left == RUN_W'(1));
  assign run_next = (run_start <= LAST_RUN_START) && (base_count >= RUN_IN_HAND);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_state <= RUN_IDLE;
      run_left <= '0;
      run_start <= '0;
      run_offset <= '0;
      base_beats <= '0;
      tier_beats <= '0;
      tm_wr.req_valid <= 1'b0;
      tm_wr.req <= '0;
    end else begin
      case (run_state)
        RUN_IDLE: begin
          if (read_state == READ_STREAM && !read_empty && run_next) begin
            tm_wr.req_valid <= 1'b1;
            run_state <= RUN_REQUEST;
          end
        end
        RUN_REQUEST: begin
          if (tm_wr.req_ready) begin
            tm_wr.req_valid <= 1'b0;
            run_left <= RUN_LENGTH;
            run_start <= run_start + BEAT_COUNT_W'(RUN_BEATS);
            run_offset <= run_offset + RUN_OFFSET_STEP;
            run_state <= RUN_DATA;
          end
        end
        RUN_DATA: begin
          if (base_fire) run_left <= run_left - 1'b1;
          if (run_last) begin
            // The beat leaving now still counts in base_count
            if (run_start <= LAST_RUN_START && base_count > RUN_IN_HAND) begin
              tm_wr.req_valid <= 1'b1;
              run_state <= RUN_REQUEST;
            end else begin
              run_state <= RUN_IDLE;
            end
          end
        end
        default: run_state <= RUN_IDLE;
      endcase

      tm_wr.req.ring <= RING_TM;
      tm_wr.req.tier <= '0;
      tm_wr.req.stream <= '0;
      tm_wr.req.offset <= run_offset;
      tm_wr.req.beats <= RUN_LENGTH;
      tm_wr.req.tag <= read_tag;

      // An empty tile has no base beats, and a skipped one no tier beats either, so a skipped tile
      // is released in the cycle after its claim. Neither is read from the banks.
      if (claim) begin
        run_start  <= '0;
        run_offset <= tile_offset;
        base_beats <= claim_empty ? TILE_BEATS : '0;
        tier_beats <= claim_skip ? TILE_BEATS : '0;
      end else begin
        if (base_fire) base_beats <= base_beats + 1'b1;
        if (tier_fire) tier_beats <= tier_beats + 1'b1;
      end
    end
  end

  // Hand an empty tile with tiers to the tier unit as one beat, which takes no buffer entry
  always_ff @(posedge clk) begin
    if (!rst_n) empty_beat <= 1'b0;
    else if (claim) empty_beat <= claim_empty && !claim_skip;
    else if (tier_fire) empty_beat <= 1'b0;
  end

  // Hand buffered beats to the run and to the tier unit
  assign tm_wr.data_valid = run_state == RUN_DATA;
  assign tm_wr.data = out_buffer[base_ptr[OUT_PTR_W-1:0]];
  assign tier_beat.valid = ((read_state == READ_STREAM) && (tier_count != '0)) || empty_beat;
  assign tier_beat.data = empty_beat ? '0 : out_buffer[tier_ptr[OUT_PTR_W-1:0]];
  assign tier_beat.empty = empty_beat;
  assign tier_beat.channel = CHAN_W'(tier_beats[CHANNEL_W-1:0]);
  assign tier_beat.place = read_place;
  assign tier_beat.enable = read_tier_enable;
  assign tier_beat.tier_pos = read_tier_pos;

  // Take the tiers and tier slots of each tile as it is claimed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_place <= '0;
      read_tier_enable <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) read_tier_pos[tier] <= '0;
    end else if (claim) begin
      read_place <= half_index[read_half][BLOCK_W-1:TILE_W];
      read_tier_enable <= claim_tier_enable;
      read_tier_pos <= claim_tier_pos;
    end
  end

  // Follow the tiers that the tier unit holds for its block. It takes them from the first tile of
  // a block only, so an empty tile is skipped only while it holds none.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tier_held_enable <= '0;
    end else if (claim && half_index[read_half][BLOCK_W-1:TILE_W] == '0) begin
      tier_held_enable <= claim_tier_enable;
    end
  end

  // Track acknowledged beats per tile. Empty tiles can finish back to back, so a cycle is left
  // between two reports to keep done a single-cycle pulse.
  assign track_pop = track_valid[track_head] && (track_acked[track_head] == TILE_BEATS) &&
      !tile.done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= '0;
      track_fault <= '0;
      track_head  <= '0;
      track_tail  <= '0;
      track_count <= '0;
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        track_acked[entry] <= '0;
        track_info[entry] <= '0;
        track_tile_pos[entry] <= '0;
      end
    end else begin
      if (tm_wr.ack_valid) begin
        for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
          if (track_valid[entry] && track_tile_pos[entry][TAG_W-1:0] == tm_wr.ack_tag) begin
            track_acked[entry] <= track_acked[entry] + BEAT_COUNT_W'(tm_wr.ack_beats);
            if (tm_wr.ack_error) track_fault[entry] <= 1'b1;
          end
        end
      end

      // An empty tile writes no run, so it counts as acknowledged from its claim
      if (claim) begin
        track_valid[track_tail] <= 1'b1;
        track_fault[track_tail] <= 1'b0;
        track_acked[track_tail] <= claim_empty ? TILE_BEATS : '0;
        track_tile_pos[track_tail] <= tile_pos;
        track_info[track_tail].index <= half_index[read_half];
        track_info[track_tail].restart <= half_restart[read_half];
        track_info[track_tail].bank <= half_bank[read_half];
        track_info[track_tail].empty <= claim_empty;
        track_info[track_tail].masked <= masked_count[read_half];
        track_info[track_tail].spectrum_mask <= spectrum_mask[read_half];
        track_tail <= track_tail + 1'b1;
      end

      if (track_pop) begin
        track_valid[track_head] <= 1'b0;
        track_head <= track_head + 1'b1;
      end

      track_count <= track_count + TRACK_COUNT_W'(claim) - TRACK_COUNT_W'(track_pop);
    end
  end

  // Report finished tiles in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile.done <= 1'b0;
      tile.index <= '0;
      tile.tile_pos <= '0;
      tile.restart <= 1'b0;
      tile.bank <= 1'b0;
      tile.fault <= 1'b0;
      tile.empty <= 1'b0;
      tile.masked <= '0;
      tile.spectrum_mask <= '0;
    end else begin
      tile.done <= track_pop;
      if (track_pop) begin
        tile.index <= track_info[track_head].index;
        tile.tile_pos <= track_tile_pos[track_head];
        tile.restart <= track_info[track_head].restart;
        tile.bank <= track_info[track_head].bank;
        tile.fault <= track_fault[track_head];
        tile.empty <= track_info[track_head].empty;
        tile.masked <= track_info[track_head].masked;
        tile.spectrum_mask <= track_info[track_head].spectrum_mask;
      end
    end
  end

endmodule

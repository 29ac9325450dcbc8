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
  // Four buffered beats cover the three cycles from bank read to buffer at full rate
  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = OUT_PTR_W + 1;
  // A slow acknowledgement may leave several earlier tiles open while later ones stream
  localparam int TRACK_DEPTH = 4;
  localparam int TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int TRACK_COUNT_W = TRACK_PTR_W + 1;
  localparam int MASK_COUNT_W = TILE_W + 1;
  localparam logic [TILE_W-1:0] LAST_SPECTRUM = TILE_W'(TILE_SPECTRA - 1);
  localparam logic [BEAT_COUNT_W-1:0] TILE_BEATS = BEAT_COUNT_W'(NUM_CHANNELS);
  localparam logic [OFFSET_W-1:0] TILE_OFFSET_STEP = OFFSET_W'(NUM_CHANNELS);
  localparam logic [OUT_COUNT_W-1:0] OUT_FULL = OUT_COUNT_W'(OUT_DEPTH);
  localparam logic [TRACK_COUNT_W-1:0] TRACK_FULL = TRACK_COUNT_W'(TRACK_DEPTH);
  localparam int LANE_W = $clog2(GROUP_CHANNELS);
  localparam int GROUP_SEL_W = CHANNEL_W - LANE_W;
  localparam int SHIFT_W = $clog2(AXI_DATA_W);
  localparam logic [SHIFT_W-1:0] SAMPLE_BITS = SHIFT_W'(NORM_W);

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_REQUEST,
    READ_STREAM
  } read_state_e;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic restart;
    logic bank;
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
  logic half_release;
  logic [BEAT_COUNT_W-1:0] read_channel;
  logic [BEAT_COUNT_W-1:0] beats_sent;
  logic [BANK_W-1:0] read_rotation;
  logic [CHANNEL_W-1:0] read_address;
  logic read_issue;
  logic [OUT_COUNT_W-1:0] beats_pending;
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

  // Output buffer
  logic [AXI_DATA_W-1:0] out_buffer[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_pop;

  // Each beat goes to the time-major write and to the tier unit
  logic beat_ready;
  logic base_fire;
  logic tier_fire;
  logic base_sent;
  logic tier_sent;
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
  assign read_issue = (read_state != READ_IDLE) && (read_channel < TILE_BEATS) &&
      (beats_pending < OUT_FULL);
  assign base_fire = tm_wr.data_valid && tm_wr.data_ready;
  assign tier_fire = tier_beat.valid && tier_beat.ready;
  assign out_pop = (base_fire || base_sent) && (tier_fire || tier_sent);
  assign half_release = out_pop && (beats_sent == TILE_BEATS - 1'b1);
  assign tile_pos_wrap = (RING_POS_W + 1)'(tile_pos) + 1'b1 >= (RING_POS_W + 1)'(cfg.tm_tiles);

  assign tile.claim = claim;

  // Readout sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      read_half <= 1'b0;
      read_channel <= '0;
      beats_sent <= '0;
      tile_pos <= '0;
      tile_offset <= '0;
      tm_wr.req_valid <= 1'b0;
      tm_wr.req <= '0;
    end else begin
      case (read_state)
        READ_IDLE: begin
          if (claim) begin
            tm_wr.req_valid <= 1'b1;
            tm_wr.req.ring <= RING_TM;
            tm_wr.req.tier <= '0;
            tm_wr.req.stream <= '0;
            tm_wr.req.offset <= tile_offset;
            tm_wr.req.beats <= RUN_W'(NUM_CHANNELS);
            tm_wr.req.tag <= tile_pos[TAG_W-1:0];
            tile_pos <= tile_pos_wrap ? '0 : tile_pos + 1'b1;
            tile_offset <= tile_pos_wrap ? '0 : tile_offset + TILE_OFFSET_STEP;
            read_channel <= '0;
            beats_sent <= '0;
            read_state <= READ_REQUEST;
          end
        end
        READ_REQUEST: begin
          if (tm_wr.req_ready) begin
            tm_wr.req_valid <= 1'b0;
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
      if (out_pop) beats_sent <= beats_sent + 1'b1;
    end
  end

  // Read pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      beats_pending <= '0;
    end else begin
      valid_a <= read_issue;
      valid_b <= valid_a;
      beats_pending <= beats_pending + OUT_COUNT_W'(read_issue) - OUT_COUNT_W'(out_pop);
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

  // Output buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (valid_b) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) out_rd_ptr <= out_rd_ptr + 1'b1;
      out_count <= out_count + OUT_COUNT_W'(valid_b) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) out_buffer[out_wr_ptr] <= beat_c;
  end

  // Hand each beat to both sides, each with its own handshake, and move on once both took it
  assign beat_ready = (read_state == READ_STREAM) && (out_count != '0);
  assign tm_wr.data_valid = beat_ready && !base_sent;
  assign tm_wr.data = out_buffer[out_rd_ptr];
  assign tier_beat.valid = beat_ready && !tier_sent;
  assign tier_beat.data = out_buffer[out_rd_ptr];
  assign tier_beat.channel = CHAN_W'(beats_sent[CHANNEL_W-1:0]);
  assign tier_beat.place = read_place;
  assign tier_beat.enable = read_tier_enable;
  assign tier_beat.tier_pos = read_tier_pos;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_sent <= 1'b0;
      tier_sent <= 1'b0;
    end else if (out_pop) begin
      base_sent <= 1'b0;
      tier_sent <= 1'b0;
    end else begin
      if (base_fire) base_sent <= 1'b1;
      if (tier_fire) tier_sent <= 1'b1;
    end
  end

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

  // Track acknowledged beats per tile
  assign track_pop = track_valid[track_head] && (track_acked[track_head] == TILE_BEATS);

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

      if (claim) begin
        track_valid[track_tail] <= 1'b1;
        track_fault[track_tail] <= 1'b0;
        track_acked[track_tail] <= '0;
        track_tile_pos[track_tail] <= tile_pos;
        track_info[track_tail].index <= half_index[read_half];
        track_info[track_tail].restart <= half_restart[read_half];
        track_info[track_tail].bank <= half_bank[read_half];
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
        tile.masked <= track_info[track_head].masked;
        tile.spectrum_mask <= track_info[track_head].spectrum_mask;
      end
    end
  end

endmodule

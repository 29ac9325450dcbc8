// Downsampling tiers

module chl_tier
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    chl_tier_beat_if.tier beat_in,
    chl_tier_wr_if.client tier1_wr,
    chl_tier_wr_if.client tier2_wr,
    chl_tier_wr_if.client tier3_wr,
    chl_tier_done_if.tier done_out
);

  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int BEAT_COUNT_W = CHANNEL_W + 1;
  localparam int BURST_W = $clog2(TIER_BURST);
  localparam logic [BURST_W-1:0] BURST_LAST = BURST_W'(TIER_BURST - 1);
  localparam logic [BEAT_COUNT_W-1:0] TILE_BEATS = BEAT_COUNT_W'(NUM_CHANNELS);
  // Two bursts per tier keep the readout at one beat per cycle while one burst drains
  localparam int QUEUE_DEPTH = 2 * TIER_BURST;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);
  localparam logic [QUEUE_COUNT_W-1:0] BURST_BEATS = QUEUE_COUNT_W'(TIER_BURST);
  localparam int REQUEST_DEPTH = QUEUE_DEPTH / TIER_BURST;
  localparam int REQUEST_PTR_W = $clog2(REQUEST_DEPTH);
  localparam int REQUEST_COUNT_W = REQUEST_PTR_W + 1;
  // Tiles whose bursts wait for acknowledgements
  localparam int TRACK_DEPTH = 4;
  localparam int TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int TRACK_COUNT_W = TRACK_PTR_W + 1;
  localparam logic [TRACK_COUNT_W-1:0] TRACK_FULL = TRACK_COUNT_W'(TRACK_DEPTH);
  localparam int PAIRS = TILE_SPECTRA / 2;
  localparam int QUADS = TILE_SPECTRA / 4;
  localparam int OCTETS = TILE_SPECTRA / 8;
  localparam int PAIR_W = NORM_W + 1;
  localparam int QUAD_W = NORM_W + 2;
  localparam int OCTET_W = NORM_W + 3;

  // Input stage
  logic in_fire;
  logic tile_start;
  logic block_start;
  logic [NUM_TIERS-1:0] block_enable;
  logic [NUM_TIERS-1:0] beat_enable;
  logic [NUM_TIERS-1:0] start_write;
  logic [NUM_TIERS-1:0] beat_write;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] first_part;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] next_first;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] start_first;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] tile_first;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] beat_first;
  logic [TRACK_PTR_W-1:0] tile_entry;
  logic [TRACK_PTR_W-1:0] beat_entry;
  logic queue_room;

  // Zero sweep of the parts after the last one with data
  logic sweep_start;
  logic sweep_active;
  logic sweep_step;

  // Sum stage
  logic s1_valid;
  logic [AXI_DATA_W-1:0] s1_data;
  logic [CHANNEL_W-1:0] s1_channel;
  logic [NUM_TIERS-1:0] s1_write;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] s1_first;
  logic [PLACE_W-1:0] s1_place;
  logic [RING_POS_W-1:0] s1_tier_pos[NUM_TIERS];
  logic [TRACK_PTR_W-1:0] s1_entry;
  logic signed [PAIR_W-1:0] pair_sum[PAIRS];
  logic signed [QUAD_W-1:0] quad_sum[QUADS];
  logic signed [OCTET_W-1:0] octet_sum[OCTETS];

  // Queue stage
  logic s2_valid;
  logic [BURST_W-1:0] s2_beat;
  logic [NUM_TIERS-1:0] s2_write;
  logic [TRACK_PTR_W-1:0] s2_entry;
  logic s2_burst_end;

  // Write ports by tier
  logic [NUM_TIERS-1:0] wr_req_valid;
  logic [NUM_TIERS-1:0] wr_req_ready;
  logic [NUM_TIERS-1:0][OFFSET_W-1:0] wr_req_offset;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] wr_req_part;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] wr_req_first;
  logic [NUM_TIERS-1:0][TAG_W-1:0] wr_req_tag;
  logic [NUM_TIERS-1:0] wr_data_valid;
  logic [NUM_TIERS-1:0] wr_data_ready;
  logic [NUM_TIERS-1:0][AXI_DATA_W-1:0] wr_data;
  logic [NUM_TIERS-1:0][AXI_STRB_W-1:0] wr_strb;
  logic [NUM_TIERS-1:0] wr_ack_valid;
  logic [NUM_TIERS-1:0][TAG_W-1:0] wr_ack_tag;
  logic [NUM_TIERS-1:0][ACK_BEATS_W-1:0] wr_ack_beats;
  logic [NUM_TIERS-1:0] wr_ack_error;
  logic [NUM_TIERS-1:0][QUEUE_COUNT_W-1:0] credit;

  // Acknowledgement tracking
  logic [TRACK_DEPTH-1:0] track_valid;
  logic [NUM_TIERS-1:0] track_enable[TRACK_DEPTH];
  logic [NUM_TIERS-1:0] track_write[TRACK_DEPTH];
  logic [PLACE_W-1:0] track_place[TRACK_DEPTH];
  logic [RING_POS_W-1:0] track_tier_pos[TRACK_DEPTH][NUM_TIERS];
  logic [BEAT_COUNT_W-1:0] track_acked[TRACK_DEPTH][NUM_TIERS];
  logic [NUM_TIERS-1:0] track_fault[TRACK_DEPTH];
  logic [TRACK_PTR_W-1:0] track_head;
  logic [TRACK_PTR_W-1:0] track_tail;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic [NUM_TIERS-1:0] head_complete;
  logic [NUM_TIERS-1:0] head_last_part;
  logic [NUM_TIERS-1:0] tile_fault;
  logic [NUM_TIERS-1:0] fault_so_far;
  logic track_alloc;
  logic track_pop;

  // Connect the tier ports
  assign tier1_wr.req_valid = wr_req_valid[0];
  assign tier1_wr.req_offset = wr_req_offset[0];
  assign tier1_wr.req_part = wr_req_part[0];
  assign tier1_wr.req_first = wr_req_first[0];
  assign tier1_wr.req_tag = wr_req_tag[0];
  assign tier1_wr.data_valid = wr_data_valid[0];
  assign tier1_wr.data = wr_data[0];
  assign tier1_wr.strb = wr_strb[0];
  assign wr_req_ready[0] = tier1_wr.req_ready;
  assign wr_data_ready[0] = tier1_wr.data_ready;
  assign wr_ack_valid[0] = tier1_wr.ack_valid;
  assign wr_ack_tag[0] = tier1_wr.ack_tag;
  assign wr_ack_beats[0] = tier1_wr.ack_beats;
  assign wr_ack_error[0] = tier1_wr.ack_error;

  assign tier2_wr.req_valid = wr_req_valid[1];
  assign tier2_wr.req_offset = wr_req_offset[1];
  assign tier2_wr.req_part = wr_req_part[1];
  assign tier2_wr.req_first = wr_req_first[1];
  assign tier2_wr.req_tag = wr_req_tag[1];
  assign tier2_wr.data_valid = wr_data_valid[1];
  assign tier2_wr.data = wr_data[1];
  assign tier2_wr.strb = wr_strb[1];
  assign wr_req_ready[1] = tier2_wr.req_ready;
  assign wr_data_ready[1] = tier2_wr.data_ready;
  assign wr_ack_valid[1] = tier2_wr.ack_valid;
  assign wr_ack_tag[1] = tier2_wr.ack_tag;
  assign wr_ack_beats[1] = tier2_wr.ack_beats;
  assign wr_ack_error[1] = tier2_wr.ack_error;

  assign tier3_wr.req_valid = wr_req_valid[2];
  assign tier3_wr.req_offset = wr_req_offset[2];
  assign tier3_wr.req_part = wr_req_part[2];
  assign tier3_wr.req_first = wr_req_first[2];
  assign tier3_wr.req_tag = wr_req_tag[2];
  assign tier3_wr.data_valid = wr_data_valid[2];
  assign tier3_wr.data = wr_data[2];
  assign tier3_wr.strb = wr_strb[2];
  assign wr_req_ready[2] = tier3_wr.req_ready;
  assign wr_data_ready[2] = tier3_wr.data_ready;
  assign wr_ack_valid[2] = tier3_wr.ack_valid;
  assign wr_ack_tag[2] = tier3_wr.ack_tag;
  assign wr_ack_beats[2] = tier3_wr.ack_beats;
  assign wr_ack_error[2] = tier3_wr.ack_error;

  // Find room in every tier queue
  always_comb begin
    queue_room = 1'b1;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      if (credit[tier] >= QUEUE_FULL) queue_room = 1'b0;
    end
  end

  // Take a beat while every tier queue has room, a new tile only with a free tracker entry, and
  // no beat during a sweep
  assign tile_start = beat_in.channel[CHANNEL_W-1:0] == '0;
  assign block_start = tile_start && beat_in.place == '0;
  assign beat_in.ready = !sweep_active && queue_room && (!tile_start || track_count < TRACK_FULL);
  assign in_fire = beat_in.valid && beat_in.ready;
  assign track_alloc = in_fire && tile_start;

  // Enables change only at a block start, so that no tier tile is written in part
  assign beat_enable = block_start ? beat_in.enable : block_enable;
  assign beat_write = tile_start ? start_write : beat_enable;
  assign beat_first = tile_start ? start_first : tile_first;
  assign beat_entry = tile_start ? track_tail : tile_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_enable <= '0;
      tile_first   <= '0;
      tile_entry   <= '0;
    end else if (in_fire) begin
      if (block_start) block_enable <= beat_in.enable;
      tile_first <= beat_first;
      tile_entry <= beat_entry;
    end
  end

  // Start a sweep at an empty beat that writes, and end it at the tile's last channel
  assign sweep_start = in_fire && beat_in.empty && beat_write != '0;
  assign sweep_step  = sweep_active && queue_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
    end else if (sweep_start) begin
      sweep_active <= 1'b1;
    end else if (sweep_step && s1_channel == CHANNEL_W'(NUM_CHANNELS - 2)) begin
      sweep_active <= 1'b0;
    end
  end

  // Register the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_fire || sweep_step;
    end
  end

  // The empty beat's zero data and fields stay in place for the sweep, which steps the channel
  always_ff @(posedge clk) begin
    if (in_fire) begin
      s1_data <= beat_in.data;
      s1_channel <= beat_in.channel[CHANNEL_W-1:0];
      s1_write <= beat_write;
      s1_first <= beat_first;
      s1_place <= beat_in.place;
      s1_tier_pos <= beat_in.tier_pos;
      s1_entry <= beat_entry;
    end else if (sweep_step) begin
      s1_channel <= s1_channel + 1'b1;
    end
  end

  // Sum pairs, quads and octets of samples
  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_sum[pair] = PAIR_W'($signed(s1_data[2*pair*NORM_W+:NORM_W])) +
          PAIR_W'($signed(s1_data[(2*pair+1)*NORM_W+:NORM_W]));
    end
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_sum[quad] = QUAD_W'(pair_sum[2*quad]) + QUAD_W'(pair_sum[2*quad+1]);
    end
    for (int octet = 0; octet < OCTETS; octet++) begin
      octet_sum[octet] = OCTET_W'(quad_sum[2*octet]) + OCTET_W'(quad_sum[2*octet+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_beat  <= s1_channel[BURST_W-1:0];
      s2_write <= s1_write;
      s2_entry <= s1_entry;
    end
  end

  assign s2_burst_end = s2_beat == BURST_LAST;

  // One queue, request list and port per tier
  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier
    localparam int SAMPLES = tier_samples(tier);
    localparam int SHIFT = tier_shift(tier);
    localparam int SAMPLE_BITS = SAMPLES * NORM_W;
    localparam int SUM_W = NORM_W + tier + 1;
    localparam int ENTRY_W = 2 * PLACE_W + SAMPLE_BITS;
    localparam logic [PLACE_W-1:0] LAST_PART = PLACE_W'(tier_factor(tier) - 1);
    localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << (SHIFT - 1));
    localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'(SAMPLE_LIMIT);
    localparam logic signed [SUM_W-1:0] SAMPLE_MIN = SUM_W'(-SAMPLE_LIMIT);
    localparam int DATA_SHIFT_W = $clog2(AXI_DATA_W);

    logic signed [SUM_W-1:0] sum[SAMPLES];
    logic signed [SUM_W-1:0] rounded[SAMPLES];
    logic [SAMPLE_BITS-1:0] samples;
    logic [SAMPLE_BITS-1:0] s2_samples;
    logic [PLACE_W-1:0] beat_part;
    logic beat_last;
    logic [PLACE_W-1:0] part;
    logic [PLACE_W-1:0] s2_part;
    logic [PLACE_W-1:0] s2_first;
    logic [OFFSET_W-1:0] beat_offset;
    logic [OFFSET_W-1:0] s2_offset;
    /* verilator lint_off UNUSEDSIGNAL */
    // The strobe of a whole run of parts is formed at the queue head
    logic [AXI_STRB_W-1:0] burst_strobe;
    /* verilator lint_on UNUSEDSIGNAL */
    logic push;
    logic request_push;
    logic request_pop;
    logic pop;
    logic [ENTRY_W-1:0] queue[QUEUE_DEPTH];
    logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
    logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
    logic [QUEUE_COUNT_W-1:0] granted;
    logic [OFFSET_W-1:0] request_offset[REQUEST_DEPTH];
    logic [PLACE_W-1:0] request_part[REQUEST_DEPTH];
    logic [PLACE_W-1:0] request_first[REQUEST_DEPTH];
    logic [TAG_W-1:0] request_tag[REQUEST_DEPTH];
    logic [REQUEST_PTR_W-1:0] request_wr_ptr;
    logic [REQUEST_PTR_W-1:0] request_rd_ptr;
    logic [REQUEST_COUNT_W-1:0] request_count;
    logic [ENTRY_W-1:0] head;
    logic [PLACE_W-1:0] head_part;
    logic [PLACE_W-1:0] head_first;
    logic [SAMPLE_BITS-1:0] head_samples;
    logic [AXI_STRB_W-1:0] head_strobe;

    // Follow the first unwritten part of the tier tile. A data part writes from it to its own
    // part, an empty part writes nothing, and an empty last part sweeps zeros from it to the end
    // of the tile when an earlier part held data.
    assign beat_part = beat_in.place & LAST_PART;
    assign beat_last = beat_part == LAST_PART;
    assign start_first[tier] = (beat_part == '0) ? '0 : first_part[tier];
    assign start_write[tier] = beat_enable[tier] &&
        (!beat_in.empty || (beat_last && start_first[tier] != '0));
    assign next_first[tier] = beat_last ? '0 : beat_in.empty ? start_first[tier] : beat_part + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_part[tier] <= '0;
      end else if (track_alloc) begin
        first_part[tier] <= next_first[tier];
      end
    end

    // Take the sums of this tier's factor
    if (tier == 0) begin : g_pairs
      for (genvar sample = 0; sample < SAMPLES; sample ++) begin : g_sample
        assign sum[sample] = SUM_W'(pair_sum[sample]);
      end
    end else if (tier == 1) begin : g_quads
      for (genvar sample = 0; sample < SAMPLES; sample ++) begin : g_sample
        assign sum[sample] = SUM_W'(quad_sum[sample]);
      end
    end else begin : g_octets
      for (genvar sample = 0; sample < SAMPLES; sample ++) begin : g_sample
        assign sum[sample] = SUM_W'(octet_sum[sample]);
      end
    end

    // Round half up, then saturate symmetrically as the normalizer does
    always_comb begin
      for (int sample = 0; sample < SAMPLES; sample ++) begin
        rounded[sample] = (sum[sample] + HALF) >>> SHIFT;
        if (rounded[sample] > SAMPLE_MAX) begin
          samples[sample*NORM_W+:NORM_W] = NORM_W'(SAMPLE_MAX);
        end else if (rounded[sample] < SAMPLE_MIN) begin
          samples[sample*NORM_W+:NORM_W] = NORM_W'(SAMPLE_MIN);
        end else begin
          samples[sample*NORM_W+:NORM_W] = NORM_W'(rounded[sample]);
        end
      end
    end

    // Place the burst of eight channels in the tier tile
    chl_tier_map #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .TIER(tier)
    ) u_map (
        .place(s1_place),
        .channel(CHAN_W'(s1_channel) & ~CHAN_W'(TIER_BURST - 1)),
        .tile_pos(s1_tier_pos[tier]),
        .part(part),
        .offset(beat_offset),
        .strobe(burst_strobe)
    );

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        s2_samples <= samples;
        s2_part <= part;
        s2_first <= s1_first[tier];
        s2_offset <= beat_offset;
      end
    end

    assign push = s2_valid && s2_write[tier];
    assign request_push = push && s2_burst_end;
    assign request_pop = wr_req_valid[tier] && wr_req_ready[tier];
    assign pop = wr_data_valid[tier] && wr_data_ready[tier];

    // Beat queue
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_wr_ptr <= '0;
        queue_rd_ptr <= '0;
        credit[tier] <= '0;
        granted <= '0;
      end else begin
        if (push) queue_wr_ptr <= queue_wr_ptr + 1'b1;
        if (pop) queue_rd_ptr <= queue_rd_ptr + 1'b1;
        credit[tier] <= credit[tier] + QUEUE_COUNT_W'((in_fire && beat_write[tier]) ||
            (sweep_step && s1_write[tier])) - QUEUE_COUNT_W'(pop);
        granted <= granted + (request_pop ? BURST_BEATS : '0) - QUEUE_COUNT_W'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) queue[queue_wr_ptr] <= {s2_first, s2_part, s2_samples};
    end

    // Requests of complete bursts
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_wr_ptr <= '0;
        request_rd_ptr <= '0;
        request_count  <= '0;
      end else begin
        if (request_push) request_wr_ptr <= request_wr_ptr + 1'b1;
        if (request_pop) request_rd_ptr <= request_rd_ptr + 1'b1;
        request_count <= request_count + REQUEST_COUNT_W'(request_push) -
            REQUEST_COUNT_W'(request_pop);
      end
    end

    always_ff @(posedge clk) begin
      if (request_push) begin
        request_offset[request_wr_ptr] <= s2_offset;
        request_part[request_wr_ptr] <= s2_part;
        request_first[request_wr_ptr] <= s2_first;
        request_tag[request_wr_ptr] <= TAG_W'(s2_entry);
      end
    end

    assign wr_req_valid[tier] = request_count != '0;
    assign wr_req_offset[tier] = request_offset[request_rd_ptr];
    assign wr_req_part[tier] = request_part[request_rd_ptr];
    assign wr_req_first[tier] = request_first[request_rd_ptr];
    assign wr_req_tag[tier] = request_tag[request_rd_ptr];

    // Send the beats of accepted requests at their byte lanes
    assign head = queue[queue_rd_ptr];
    assign head_first = head[SAMPLE_BITS+PLACE_W+:PLACE_W];
    assign head_part = head[SAMPLE_BITS+:PLACE_W];
    assign head_samples = head[SAMPLE_BITS-1:0];

    // Set the lanes of the parts from the first unwritten one to the beat's own
    assign head_strobe = part_strobe(tier, head_first, head_part);

    assign wr_data_valid[tier] = granted != '0;
    assign wr_strb[tier] = head_strobe;
    assign wr_data[tier] = AXI_DATA_W'(head_samples) <<
        (DATA_SHIFT_W'(head_part) * DATA_SHIFT_W'(SAMPLE_BITS));

    // Completion of the head tile
    assign head_complete[tier] = !track_write[track_head][tier] ||
        track_acked[track_head][tier] == TILE_BEATS;
    assign head_last_part[tier] = (track_place[track_head] & LAST_PART) == LAST_PART;
  end

  // Count acknowledged beats per tile and tier
  assign track_pop = track_valid[track_head] && (&head_complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= '0;
      track_head  <= '0;
      track_tail  <= '0;
      track_count <= '0;
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        track_enable[entry] <= '0;
        track_write[entry]  <= '0;
        track_fault[entry]  <= '0;
        for (int tier = 0; tier < NUM_TIERS; tier++) track_acked[entry][tier] <= '0;
      end
    end else begin
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        if (wr_ack_valid[tier]) begin
          for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
            if (wr_ack_tag[tier] == TAG_W'(entry)) begin
              track_acked[entry][tier] <= track_acked[entry][tier] +
                  BEAT_COUNT_W'(wr_ack_beats[tier]);
              if (wr_ack_error[tier]) track_fault[entry][tier] <= 1'b1;
            end
          end
        end
      end

      if (track_alloc) begin
        track_valid[track_tail]  <= 1'b1;
        track_enable[track_tail] <= beat_enable;
        track_write[track_tail]  <= beat_write;
        track_fault[track_tail]  <= '0;
        for (int tier = 0; tier < NUM_TIERS; tier++) track_acked[track_tail][tier] <= '0;
        track_tail <= track_tail + 1'b1;
      end

      if (track_pop) begin
        track_valid[track_head] <= 1'b0;
        track_head <= track_head + 1'b1;
      end

      track_count <= track_count + TRACK_COUNT_W'(track_alloc) - TRACK_COUNT_W'(track_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (track_alloc) begin
      track_place[track_tail] <= beat_in.place;
      track_tier_pos[track_tail] <= beat_in.tier_pos;
    end
  end

  // Report each tier tile once its last part is acknowledged, failed if any part failed. The
  // last part writes unless no part held data, so its write bit tells an empty tier tile.
  assign tile_fault = fault_so_far | track_fault[track_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_so_far   <= '0;
      done_out.done  <= '0;
      done_out.fault <= '0;
      done_out.empty <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) done_out.tile_pos[tier] <= '0;
    end else begin
      done_out.done <= '0;
      if (track_pop) begin
        for (int tier = 0; tier < NUM_TIERS; tier++) begin
          if (track_enable[track_head][tier]) begin
            if (head_last_part[tier]) begin
              fault_so_far[tier] <= 1'b0;
              done_out.done[tier] <= 1'b1;
              done_out.fault[tier] <= tile_fault[tier];
              done_out.empty[tier] <= !track_write[track_head][tier];
              done_out.tile_pos[tier] <= track_tier_pos[track_head][tier];
            end else begin
              fault_so_far[tier] <= tile_fault[tier];
            end
          end
        end
      end
    end
  end

endmodule

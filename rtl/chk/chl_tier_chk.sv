// Tier unit checker

module chl_tier_chk
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int TRACK_DEPTH = 4,
    localparam int QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Readout beats
    input logic beat_valid,
    input logic beat_ready,
    input logic [CHAN_W-1:0] beat_channel,
    input logic [PLACE_W-1:0] beat_place,
    input logic [NUM_TIERS-1:0] beat_tiers,
    input logic [RING_POS_W-1:0] beat_tier_pos[NUM_TIERS],
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic beat_empty,

    // Tier writes
    input logic [NUM_TIERS-1:0] req_valid,
    input logic [NUM_TIERS-1:0] req_ready,
    input logic [NUM_TIERS-1:0][OFFSET_W-1:0] req_offset,
    input logic [NUM_TIERS-1:0][PLACE_W-1:0] req_first,
    input logic [NUM_TIERS-1:0][PLACE_W-1:0] req_part,
    input logic [NUM_TIERS-1:0][TAG_W-1:0] req_tag,
    input logic [NUM_TIERS-1:0] data_valid,
    input logic [NUM_TIERS-1:0] data_ready,
    input logic [NUM_TIERS-1:0][AXI_DATA_W-1:0] data,
    input logic [NUM_TIERS-1:0][AXI_STRB_W-1:0] strb,
    input logic [NUM_TIERS-1:0] ack_valid,
    input logic [NUM_TIERS-1:0][TAG_W-1:0] ack_tag,
    input logic [NUM_TIERS-1:0][ACK_BEATS_W-1:0] ack_beats,

    // Written tier tiles
    input logic [NUM_TIERS-1:0] done,
    input logic [NUM_TIERS-1:0] done_fault,
    input logic [NUM_TIERS-1:0] done_empty,

    // Internal state
    input logic [NUM_TIERS-1:0] beat_enable,
    input logic [NUM_TIERS-1:0][4:0] credit,
    input logic [2:0] track_count,
    input logic [TRACK_DEPTH-1:0] track_valid
);

  localparam int TILE_BYTES = NUM_CHANNELS * BEAT_BYTES;
  localparam int TILE_BYTE_W = $clog2(TILE_BYTES) + 1;

  logic beat_fire;
  logic [NUM_TIERS-1:0] req_fire;
  logic [NUM_TIERS-1:0] data_fire;
  logic [NUM_TIERS-1:0] ack_known;
  logic [NUM_TIERS-1:0][OFFSET_W+2*PLACE_W+TAG_W-1:0] request_fields;
  logic [NUM_TIERS-1:0][AXI_DATA_W+AXI_STRB_W-1:0] write_fields;

  // Readout order
  logic [CHANNEL_W-1:0] next_channel;
  logic [PLACE_W-1:0] tile_place;
  logic [NUM_TIERS-1:0] tile_tiers;
  logic [NUM_TIERS*RING_POS_W-1:0] beat_positions;
  logic [NUM_TIERS*RING_POS_W-1:0] tile_positions;
  logic in_tile;
  logic [CHAN_W+PLACE_W+NUM_TIERS*(RING_POS_W+1)+AXI_DATA_W:0] beat_fields;

  // Tier tile ledger, per tier
  logic [NUM_TIERS-1:0] tile_has_data;
  logic [NUM_TIERS-1:0] tile_part_last;
  logic [NUM_TIERS-1:0] tile_data_after;
  logic [OFFSET_W-1:0] expected_base[NUM_TIERS][$];
  logic expected_empty[NUM_TIERS][$];
  logic [OFFSET_W-1:0] burst_offset[NUM_TIERS][$];
  logic [PLACE_W-1:0] burst_first[NUM_TIERS][$];
  logic [PLACE_W-1:0] burst_part[NUM_TIERS][$];
  logic [2:0] burst_beat[NUM_TIERS];
  logic [NUM_TIERS-1:0] tile_open;
  logic [OFFSET_W-1:0] tile_base[NUM_TIERS];
  logic [TILE_BYTE_W-1:0] tile_bytes[NUM_TIERS];
  logic [AXI_STRB_W-1:0] written[NUM_TIERS][NUM_CHANNELS];

  // Checks of the write at hand
  logic [OFFSET_W-1:0] write_offset[NUM_TIERS];
  logic [PLACE_W-1:0] write_first[NUM_TIERS];
  logic [PLACE_W-1:0] write_part[NUM_TIERS];
  logic [OFFSET_W-1:0] write_line[NUM_TIERS];
  logic [TILE_BYTE_W-1:0] write_bytes[NUM_TIERS];
  logic [NUM_TIERS-1:0] write_known;
  logic [NUM_TIERS-1:0] write_in_tile;
  logic [NUM_TIERS-1:0] write_fresh;
  logic [NUM_TIERS-1:0] write_strobe;
  logic [NUM_TIERS-1:0] write_opens;
  logic [NUM_TIERS-1:0] write_closes;
  logic [NUM_TIERS-1:0] open_at_base;
  logic [NUM_TIERS-1:0] close_at_end;
  logic [NUM_TIERS-1:0] lanes_clear;
  logic [NUM_TIERS-1:0] report_known;
  logic [NUM_TIERS-1:0] report_empty;

  // Byte lanes of parts first to part of a tier tile
  function automatic logic [AXI_STRB_W-1:0] part_lanes(input int tier, input int first,
                                                       input int part);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      part_lanes[lane] = lane >= first * tier_samples(tier) &&
          lane < (part + 1) * tier_samples(tier);
    end
  endfunction

  assign beat_fire = beat_valid && beat_ready;
  assign req_fire  = req_valid & req_ready;
  assign data_fire = data_valid & data_ready;

  always_comb begin
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      beat_positions[tier*RING_POS_W+:RING_POS_W] = beat_tier_pos[tier];
    end
  end

  always_comb begin
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      request_fields[tier] = {req_offset[tier], req_first[tier], req_part[tier], req_tag[tier]};
      write_fields[tier]   = {data[tier], strb[tier]};
    end
  end

  assign beat_fields = {
    beat_channel, beat_place, beat_tiers, beat_positions, beat_data, beat_empty
  };

  always_comb begin
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      ack_known[tier] = ack_tag[tier] < TAG_W'(TRACK_DEPTH) &&
          track_valid[ack_tag[tier][$clog2(TRACK_DEPTH)-1:0]];
    end
  end

  // Follow the readout within a tile. An empty beat is a whole tile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tile <= 1'b0;
      next_channel <= '0;
      tile_place <= '0;
      tile_tiers <= '0;
      tile_positions <= '0;
    end else if (beat_fire) begin
      next_channel <= beat_channel[CHANNEL_W-1:0] + 1'b1;
      in_tile <= !beat_empty && beat_channel[CHANNEL_W-1:0] != CHANNEL_W'(NUM_CHANNELS - 1);
      tile_place <= beat_place;
      tile_tiers <= beat_tiers;
      tile_positions <= beat_positions;
    end
  end

  // Find the line, part and byte count of each write
  always_comb begin
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      write_known[tier] = burst_offset[tier].size() != 0;
      write_offset[tier] = write_known[tier] ?
          burst_offset[tier][0] + OFFSET_W'(burst_beat[tier]) : '0;
      write_first[tier] = write_known[tier] ? burst_first[tier][0] : '0;
      write_part[tier] = write_known[tier] ? burst_part[tier][0] : '0;
      write_line[tier] = tile_open[tier] ? write_offset[tier] - tile_base[tier] : '0;
      write_bytes[tier] = TILE_BYTE_W'($countones(strb[tier]));
      write_strobe[tier] = strb[tier] ==
          part_lanes(tier, int'(write_first[tier]), int'(write_part[tier]));
      write_opens[tier] = !tile_open[tier];
      open_at_base[tier] = expected_base[tier].size() != 0 && write_first[tier] == '0 &&
          write_offset[tier] == expected_base[tier][0];
      write_in_tile[tier] = write_opens[tier] || write_line[tier] < OFFSET_W'(NUM_CHANNELS);
      write_fresh[tier] = write_opens[tier] ||
          (written[tier][write_line[tier][CHANNEL_W-1:0]] & strb[tier]) == '0;
      write_closes[tier] = (write_opens[tier] ? '0 : tile_bytes[tier]) + write_bytes[tier] ==
          TILE_BYTE_W'(TILE_BYTES);
      close_at_end[tier] = write_part[tier] == PLACE_W'(tier_factor(tier) - 1) &&
          write_line[tier] == OFFSET_W'(NUM_CHANNELS - 1);
      lanes_clear[tier] = 1'b1;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (!strb[tier][lane] && data[tier][lane*8+:8] != '0) lanes_clear[tier] = 1'b0;
        if (lane < int'(write_part[tier]) * tier_samples(tier) && data[tier][lane*8+:8] != '0) begin
          lanes_clear[tier] = 1'b0;
        end
      end
      report_known[tier] = expected_empty[tier].size() != 0;
      report_empty[tier] = report_known[tier] ? expected_empty[tier][0] : 1'b0;
      tile_part_last[tier] = (beat_place & PLACE_W'(tier_factor(tier) - 1)) ==
          PLACE_W'(tier_factor(tier) - 1);
      tile_data_after[tier] = tile_has_data[tier] || !beat_empty;
    end
  end

  // Keep the ledger of bursts and tier tiles. A tier tile whose parts all come empty takes no
  // slot write, so its base leaves the ledger at its last part.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_has_data <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        expected_base[tier].delete();
        expected_empty[tier].delete();
        burst_offset[tier].delete();
        burst_first[tier].delete();
        burst_part[tier].delete();
        burst_beat[tier] <= '0;
        tile_open[tier]  <= 1'b0;
        tile_base[tier]  <= '0;
        tile_bytes[tier] <= '0;
      end
    end else begin
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        if (beat_fire && beat_channel == '0 && beat_enable[tier]) begin
          if ((beat_place & PLACE_W'(tier_factor(tier) - 1)) == '0) begin
            expected_base[tier].push_back(OFFSET_W'(beat_tier_pos[tier]) * OFFSET_W'(NUM_CHANNELS));
            tile_has_data[tier] <= !beat_empty;
          end else if (!beat_empty) begin
            tile_has_data[tier] <= 1'b1;
          end
          if (tile_part_last[tier]) begin
            expected_empty[tier].push_back(!tile_data_after[tier]);
            if (!tile_data_after[tier] && expected_base[tier].size() != 0) begin
              void'(expected_base[tier].pop_back());
            end
          end
        end

        if (done[tier] && report_known[tier]) void'(expected_empty[tier].pop_front());

        if (req_fire[tier]) begin
          burst_offset[tier].push_back(req_offset[tier]);
          burst_first[tier].push_back(req_first[tier]);
          burst_part[tier].push_back(req_part[tier]);
        end

        if (data_fire[tier] && write_known[tier]) begin
          burst_beat[tier] <= burst_beat[tier] + 1'b1;
          if (burst_beat[tier] == 3'(TIER_BURST - 1)) begin
            void'(burst_offset[tier].pop_front());
            void'(burst_first[tier].pop_front());
            void'(burst_part[tier].pop_front());
          end

          if (write_opens[tier]) begin
            if (expected_base[tier].size() != 0) void'(expected_base[tier].pop_front());
            tile_open[tier]  <= 1'b1;
            tile_base[tier]  <= write_offset[tier];
            tile_bytes[tier] <= write_bytes[tier];
            for (int line = 0; line < NUM_CHANNELS; line++) written[tier][line] <= '0;
            written[tier][0] <= strb[tier];
          end else if (write_in_tile[tier]) begin
            tile_bytes[tier] <= tile_bytes[tier] + write_bytes[tier];
            written[tier][write_line[tier][CHANNEL_W-1:0]] <=
                written[tier][write_line[tier][CHANNEL_W-1:0]] | strb[tier];
          end

          if (write_closes[tier]) tile_open[tier] <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Readout handshake and order
  beat_hold :
  assert property (beat_valid && !beat_ready |=> beat_valid && $stable(beat_fields));
  beat_channel_in_range :
  assert property (beat_valid |-> (CHAN_W + 1)'(beat_channel) < (CHAN_W + 1)'(NUM_CHANNELS));
  beat_in_order :
  assert property (beat_fire && in_tile |-> beat_channel[CHANNEL_W-1:0] == next_channel &&
      beat_place == tile_place && beat_tiers == tile_tiers && beat_positions == tile_positions);
  beat_tile_from_start :
  assert property (beat_fire && !in_tile |-> beat_channel == '0);
  beat_empty_alone :
  assert property (beat_fire && beat_empty |-> !in_tile);
  beat_empty_at_channel_0 :
  assert property (beat_valid && beat_empty |-> beat_channel == '0 && beat_data == '0);
  tracker_no_overflow :
  assert property (track_count <= 3'(TRACK_DEPTH));

  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier
    // Write handshakes
    req_hold :
    assert property (req_valid[tier] && !req_ready[tier] |=> req_valid[tier] && $stable(
        request_fields[tier]
    ));
    data_hold :
    assert property (data_valid[tier] && !data_ready[tier] |=> data_valid[tier] && $stable(
        write_fields[tier]
    ));
    data_after_request :
    assert property (data_valid[tier] |-> write_known[tier]);
    burst_aligned :
    assert property (req_valid[tier] |-> req_offset[tier][2:0] == '0);
    request_parts :
    assert property (req_valid[tier] |-> req_first[tier] <= req_part[tier] &&
        int'(req_part[tier]) < tier_factor(
        tier
    ));
    ack_answers_tile :
    assert property (ack_valid[tier] |-> ack_known[tier] && ack_beats[tier] == 4'(TIER_BURST));
    queue_no_overflow :
    assert property (credit[tier] <= 5'(QUEUE_DEPTH));

    // Every byte of a tier tile with data once, in its own slot, by a run of whole parts that
    // ends at the part being written, and no byte of another tile or of an empty tier tile
    write_strobe_of_parts :
    assert property (data_fire[tier] |-> write_strobe[tier]);
    write_zero_outside_part :
    assert property (data_fire[tier] |-> lanes_clear[tier]);
    tile_opens_at_slot :
    assert property (data_fire[tier] && write_opens[tier] |-> open_at_base[tier]);
    write_inside_tile :
    assert property (data_fire[tier] |-> write_in_tile[tier]);
    byte_written_once :
    assert property (data_fire[tier] |-> write_fresh[tier]);
    tile_closes_complete :
    assert property (data_fire[tier] && write_closes[tier] |-> close_at_end[tier]);
    tile_complete_at_end :
    assert property (data_fire[tier] && close_at_end[tier] |-> write_closes[tier]);

    // An empty tier tile is reported empty and not failed, every other one not empty
    done_after_last_part :
    assert property (done[tier] |-> report_known[tier]);
    done_empty_as_read_out :
    assert property (done[tier] && report_known[tier] |-> done_empty[tier] == report_empty[tier]);
    done_empty_not_failed :
    assert property (done[tier] && done_empty[tier] |-> !done_fault[tier]);
  end

endmodule

bind chl_tier chl_tier_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beat_in.valid),
    .beat_ready(beat_in.ready),
    .beat_channel(beat_in.channel),
    .beat_place(beat_in.place),
    .beat_tiers(beat_in.enable),
    .beat_tier_pos(beat_in.tier_pos),
    .beat_data(beat_in.data),
    .beat_empty(beat_in.empty),
    .req_valid(wr_req_valid),
    .req_ready(wr_req_ready),
    .req_offset(wr_req_offset),
    .req_first(wr_req_first),
    .req_part(wr_req_part),
    .req_tag(wr_req_tag),
    .data_valid(wr_data_valid),
    .data_ready(wr_data_ready),
    .data(wr_data),
    .strb(wr_strb),
    .ack_valid(wr_ack_valid),
    .ack_tag(wr_ack_tag),
    .ack_beats(wr_ack_beats),
    .done(done_out.done),
    .done_fault(done_out.fault),
    .done_empty(done_out.empty),
    .beat_enable(beat_enable),
    .credit(credit),
    .track_count(track_count),
    .track_valid(track_valid)
);

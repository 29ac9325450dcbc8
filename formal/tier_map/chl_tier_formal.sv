// Tier unit write map proof harness

module chl_tier_formal
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    localparam int NUM_CHANNELS = 8,
    localparam int RING_TILES = 3,
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int SLOT_W = $clog2(RING_TILES),
    localparam int BURSTS = 4,
    localparam int BURST_PTR_W = $clog2(BURSTS),
    localparam int COUNT_W = 4,
    localparam int LANE_W = $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [NUM_TIERS-1:0] in_enable,
    input logic [NUM_TIERS-1:0] req_ready,
    input logic [NUM_TIERS-1:0] data_ready,
    input logic [NUM_TIERS-1:0] ack_error,
    input logic [CHANNEL_W-1:0] watch_line,
    input logic [LANE_W-1:0] watch_lane
);

  localparam int TILE_BYTES = NUM_CHANNELS * BEAT_BYTES;
  localparam int TILE_BYTE_W = $clog2(TILE_BYTES) + 1;

  chl_tier_beat_if beat ();
  chl_tier_wr_if tier1_wr ();
  chl_tier_wr_if tier2_wr ();
  chl_tier_wr_if tier3_wr ();
  chl_tier_done_if done ();

  chl_tier #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .beat_in(beat),
      .tier1_wr(tier1_wr),
      .tier2_wr(tier2_wr),
      .tier3_wr(tier3_wr),
      .done_out(done)
  );

  logic started = 1'b0;
  logic [CHANNEL_W-1:0] first_line;
  logic [LANE_W-1:0] first_lane;

  // Readout in channel and block order, with the tier slots used in turn
  logic beat_fire;
  logic waiting;
  logic [CHANNEL_W-1:0] channel;
  logic [PLACE_W-1:0] place;
  logic [NUM_TIERS-1:0] block_tiers;
  logic [NUM_TIERS-1:0] tiers_now;
  logic [SLOT_W-1:0] next_slot[NUM_TIERS];
  logic [SLOT_W-1:0] tile_slot[NUM_TIERS];
  logic [SLOT_W-1:0] slot_now[NUM_TIERS];
  logic [NUM_TIERS-1:0] tier_tile_start;
  logic [COUNT_W-1:0] tiles_sent[NUM_TIERS];

  // Write ports gathered by tier
  logic [NUM_TIERS-1:0] req_valid;
  logic [NUM_TIERS-1:0][OFFSET_W-1:0] req_offset;
  logic [NUM_TIERS-1:0][TAG_W-1:0] req_tag;
  logic [NUM_TIERS-1:0] data_valid;
  logic [NUM_TIERS-1:0][AXI_STRB_W-1:0] strb;
  logic ack_valid[NUM_TIERS];
  logic [TAG_W-1:0] ack_tag[NUM_TIERS];

  assign beat_fire = beat.valid && beat.ready;
  assign tiers_now = (channel == '0 && place == '0) ? in_enable : block_tiers;

  assign beat.valid = in_valid;
  assign beat.channel = CHAN_W'(channel);
  assign beat.place = place;
  assign beat.enable = in_enable;
  assign beat.data = '0;

  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_source
    assign tier_tile_start[tier] = channel == '0 && tiers_now[tier] &&
        (place & PLACE_W'(tier_factor(
        tier
    ) - 1)) == '0;
    assign slot_now[tier] = tier_tile_start[tier] ? next_slot[tier] : tile_slot[tier];
    assign beat.tier_pos[tier] = RING_POS_W'(slot_now[tier]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      channel <= '0;
      place <= '0;
      block_tiers <= '0;
      for (int tier = 0; tier < NUM_TIERS; tier++) begin
        next_slot[tier]  <= '0;
        tile_slot[tier]  <= '0;
        tiles_sent[tier] <= '0;
      end
    end else begin
      waiting <= beat.valid && !beat.ready;
      if (beat_fire) begin
        channel <= channel + 1'b1;
        if (channel == CHANNEL_W'(NUM_CHANNELS - 1)) place <= place + 1'b1;
        if (channel == '0 && place == '0) block_tiers <= in_enable;
        for (int tier = 0; tier < NUM_TIERS; tier++) begin
          if (tier_tile_start[tier]) begin
            tile_slot[tier] <= next_slot[tier];
            next_slot[tier] <= (next_slot[tier] == SLOT_W'(RING_TILES - 1)) ? '0 :
                next_slot[tier] + 1'b1;
            if (tiles_sent[tier] != '1) tiles_sent[tier] <= tiles_sent[tier] + 1'b1;
          end
        end
      end
    end
  end

  // Gather the tier ports
  assign req_valid = {tier3_wr.req_valid, tier2_wr.req_valid, tier1_wr.req_valid};
  assign req_offset = {tier3_wr.req_offset, tier2_wr.req_offset, tier1_wr.req_offset};
  assign req_tag = {tier3_wr.req_tag, tier2_wr.req_tag, tier1_wr.req_tag};
  assign data_valid = {tier3_wr.data_valid, tier2_wr.data_valid, tier1_wr.data_valid};
  assign strb = {tier3_wr.strb, tier2_wr.strb, tier1_wr.strb};

  assign tier1_wr.req_ready = req_ready[0];
  assign tier2_wr.req_ready = req_ready[1];
  assign tier3_wr.req_ready = req_ready[2];
  assign tier1_wr.data_ready = data_ready[0];
  assign tier2_wr.data_ready = data_ready[1];
  assign tier3_wr.data_ready = data_ready[2];
  assign tier1_wr.ack_valid = ack_valid[0];
  assign tier2_wr.ack_valid = ack_valid[1];
  assign tier3_wr.ack_valid = ack_valid[2];
  assign tier1_wr.ack_tag = ack_tag[0];
  assign tier2_wr.ack_tag = ack_tag[1];
  assign tier3_wr.ack_tag = ack_tag[2];
  assign tier1_wr.ack_beats = ACK_BEATS_W'(TIER_BURST);
  assign tier2_wr.ack_beats = ACK_BEATS_W'(TIER_BURST);
  assign tier3_wr.ack_beats = ACK_BEATS_W'(TIER_BURST);
  assign tier1_wr.ack_error = ack_error[0];
  assign tier2_wr.ack_error = ack_error[1];
  assign tier3_wr.ack_error = ack_error[2];

  // Hold the readout beat until it is taken, and reset in the first cycle only
  always_comb begin
    reset_first : assume (rst_n == started);
    watch_in_tile : assume ((CHANNEL_W + 1)'(watch_line) < (CHANNEL_W + 1)'(NUM_CHANNELS));
    if (started) begin
      watch_held : assume (watch_line == first_line && watch_lane == first_lane);
    end
    if (waiting) begin
      beat_held : assume (in_valid);
    end
  end

  // Watch one byte of the tier tiles for the whole run
  always_ff @(posedge clk) begin
    started <= 1'b1;
    first_line <= watch_line;
    first_lane <= watch_lane;
  end

  // Memory engine and the write ledger of each tier
  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier
    localparam int FACTOR = tier_factor(tier);
    localparam int SAMPLES = tier_samples(tier);

    logic [OFFSET_W-1:0] burst_offset[BURSTS];
    logic [TAG_W-1:0] burst_tag[BURSTS];
    logic [BURST_PTR_W-1:0] burst_head;
    logic [BURST_PTR_W-1:0] burst_tail;
    logic [BURST_PTR_W:0] burst_count;
    logic [2:0] burst_beat;
    logic req_fire;
    logic data_fire;
    logic burst_done;

    logic [CHANNEL_W-1:0] write_channel;
    logic [PLACE_W-1:0] write_part;
    logic [SLOT_W-1:0] write_slot;
    logic [COUNT_W-1:0] tiles_written;
    logic [OFFSET_W-1:0] line;
    logic [OFFSET_W-1:0] tile_base;
    logic [OFFSET_W-1:0] tile_line;
    logic [AXI_STRB_W-1:0] part_strobe;
    logic [1:0] watch_writes;
    logic watch_hit;
    logic [TILE_BYTE_W-1:0] tile_bytes;
    logic [TILE_BYTE_W-1:0] bytes_after;
    logic tile_closes;
    logic tile_last_write;

    assign req_fire   = req_valid[tier] && req_ready[tier];
    assign data_fire  = data_valid[tier] && data_ready[tier];
    assign burst_done = data_fire && burst_beat == 3'(TIER_BURST - 1);

    // Take bursts and answer each one in the cycle after its last beat
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        burst_head <= '0;
        burst_tail <= '0;
        burst_count <= '0;
        burst_beat <= '0;
        ack_valid[tier] <= 1'b0;
        ack_tag[tier] <= '0;
      end else begin
        if (req_fire) begin
          burst_offset[burst_tail] <= req_offset[tier];
          burst_tag[burst_tail] <= req_tag[tier];
          burst_tail <= burst_tail + 1'b1;
        end
        if (data_fire) burst_beat <= burst_beat + 1'b1;
        if (burst_done) burst_head <= burst_head + 1'b1;
        burst_count <= burst_count + (BURST_PTR_W + 1)'(req_fire) - (BURST_PTR_W + 1)'(burst_done);
        ack_valid[tier] <= burst_done;
        ack_tag[tier] <= burst_tag[burst_head];
      end
    end

    // Where the next write of this tier must land: its tier tiles in turn, the parts of
    // each in order and the channels of each part in order
    assign line = burst_offset[burst_head] + OFFSET_W'(burst_beat);
    assign tile_base = OFFSET_W'(write_slot) * OFFSET_W'(NUM_CHANNELS);
    assign tile_line = line - tile_base;
    assign part_strobe = AXI_STRB_W'((1 << SAMPLES) - 1) << (int'(write_part) * SAMPLES);
    assign watch_hit = data_fire && tile_line == OFFSET_W'(watch_line) && strb[tier][watch_lane];
    assign bytes_after = tile_bytes + TILE_BYTE_W'($countones(strb[tier]));
    assign tile_closes = bytes_after == TILE_BYTE_W'(TILE_BYTES);
    assign tile_last_write = write_part == PLACE_W'(FACTOR - 1) &&
        write_channel == CHANNEL_W'(NUM_CHANNELS - 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_channel <= '0;
        write_part <= '0;
        write_slot <= '0;
        tiles_written <= '0;
        tile_bytes <= '0;
        watch_writes <= '0;
      end else if (data_fire) begin
        write_channel <= write_channel + 1'b1;
        if (write_channel == '0 && write_part == '0 && tiles_written != '1) begin
          tiles_written <= tiles_written + 1'b1;
        end
        if (write_channel == CHANNEL_W'(NUM_CHANNELS - 1)) write_part <= write_part + 1'b1;
        if (watch_hit && watch_writes != '1) watch_writes <= watch_writes + 1'b1;
        tile_bytes <= bytes_after;
        if (tile_closes) begin
          write_part   <= '0;
          write_slot   <= (write_slot == SLOT_W'(RING_TILES - 1)) ? '0 : write_slot + 1'b1;
          tile_bytes   <= '0;
          watch_writes <= '0;
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        bursts_tracked : assert (burst_count <= (BURST_PTR_W + 1)'(BURSTS));
        data_after_request : assert (!data_valid[tier] || burst_count != '0);

        // No tier tile is written before its base tiles are read out
        tiles_in_order : assert (tiles_written <= tiles_sent[tier] || tiles_sent[tier] == '1);

        if (data_fire) begin
          // No byte of another tile
          inside_tile : assert (line >= tile_base && tile_line < OFFSET_W'(NUM_CHANNELS));

          // Only the bytes of its own part, each once
          strobe_of_part : assert (strb[tier] == part_strobe);
          byte_once : assert (!(watch_hit && watch_writes != '0));

          // Every byte once when the tile's last part ends, and not before
          line_in_order : assert (tile_line == OFFSET_W'(write_channel));
          complete_at_end : assert (tile_closes == tile_last_write);
          if (tile_closes) begin
            every_byte : assert (watch_writes + 2'(watch_hit) == 2'd1);
          end
        end
      end
    end
  end

endmodule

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
    localparam int PASSES = 4,
    localparam int PASS_PTR_W = $clog2(PASSES),
    localparam int REPORTS = 8,
    localparam int REPORT_PTR_W = $clog2(REPORTS),
    localparam int LANE_W = $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_empty,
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
  logic held_empty;

  // Readout in channel and block order, with the tier slots used in turn. An empty beat comes at
  // channel 0 and stands for the whole tile.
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

  // Write ports gathered by tier
  logic [NUM_TIERS-1:0] req_valid;
  logic [NUM_TIERS-1:0][OFFSET_W-1:0] req_offset;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] req_first;
  logic [NUM_TIERS-1:0][PLACE_W-1:0] req_part;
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
  assign beat.empty = in_empty && channel == '0;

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
        next_slot[tier] <= '0;
        tile_slot[tier] <= '0;
      end
    end else begin
      waiting <= beat.valid && !beat.ready;
      if (beat_fire) begin
        channel <= beat.empty ? '0 : channel + 1'b1;
        if (beat.empty || channel == CHANNEL_W'(NUM_CHANNELS - 1)) place <= place + 1'b1;
        if (channel == '0 && place == '0) block_tiers <= in_enable;
        for (int tier = 0; tier < NUM_TIERS; tier++) begin
          if (tier_tile_start[tier]) begin
            tile_slot[tier] <= next_slot[tier];
            next_slot[tier] <= (next_slot[tier] == SLOT_W'(RING_TILES - 1)) ? '0 :
                next_slot[tier] + 1'b1;
          end
        end
      end
    end
  end

  // Gather the tier ports
  assign req_valid = {tier3_wr.req_valid, tier2_wr.req_valid, tier1_wr.req_valid};
  assign req_offset = {tier3_wr.req_offset, tier2_wr.req_offset, tier1_wr.req_offset};
  assign req_first = {tier3_wr.req_first, tier2_wr.req_first, tier1_wr.req_first};
  assign req_part = {tier3_wr.req_part, tier2_wr.req_part, tier1_wr.req_part};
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
      beat_held : assume (in_valid && in_empty == held_empty);
    end
  end

  // Watch one byte of the tier tiles for the whole run
  always_ff @(posedge clk) begin
    started <= 1'b1;
    first_line <= watch_line;
    first_lane <= watch_lane;
    held_empty <= in_empty;
  end

  // Memory engine and the write ledger of each tier
  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier
    localparam int FACTOR = tier_factor(tier);
    localparam int SAMPLES = tier_samples(tier);
    localparam logic [PLACE_W-1:0] LAST_PART = PLACE_W'(FACTOR - 1);

    logic [OFFSET_W-1:0] burst_offset[BURSTS];
    logic [TAG_W-1:0] burst_tag[BURSTS];
    logic [BURST_PTR_W-1:0] burst_head;
    logic [BURST_PTR_W-1:0] burst_tail;
    logic [BURST_PTR_W:0] burst_count;
    logic [2:0] burst_beat;
    logic req_fire;
    logic data_fire;
    logic burst_done;

    logic part_sent;
    logic [PLACE_W-1:0] part_now;
    logic [PLACE_W-1:0] first_now;
    logic [PLACE_W-1:0] first_unwritten;
    logic pass_push;
    logic [SLOT_W-1:0] pass_slot[PASSES];
    logic [PLACE_W-1:0] pass_first[PASSES];
    logic [PLACE_W-1:0] pass_part[PASSES];
    logic [PASS_PTR_W-1:0] pass_head;
    logic [PASS_PTR_W-1:0] pass_tail;
    logic [PASS_PTR_W:0] pass_count;
    logic [PASS_PTR_W-1:0] pass_requested;
    logic [PASS_PTR_W:0] requests_ahead;

    logic [SLOT_W-1:0] report_slot[REPORTS];
    logic report_empty[REPORTS];
    logic [REPORT_PTR_W-1:0] report_head;
    logic [REPORT_PTR_W-1:0] report_tail;
    logic [REPORT_PTR_W:0] report_count;

    logic [CHANNEL_W-1:0] write_channel;
    logic [OFFSET_W-1:0] line;
    logic [OFFSET_W-1:0] tile_base;
    logic [OFFSET_W-1:0] tile_line;
    logic [AXI_STRB_W-1:0] run_strobe;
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

    // Write passes that the beats call for, by the rules of the specification: a part with data
    // is written from the first part of its tier tile not yet written, an empty part is not
    // written, and an empty last part writes the rest of a tier tile that held data
    assign part_sent = beat_fire && channel == '0 && tiers_now[tier];
    assign part_now  = place & LAST_PART;
    assign first_now = (part_now == '0) ? '0 : first_unwritten;
    assign pass_push = part_sent && (!beat.empty || (part_now == LAST_PART && first_now != '0));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_unwritten <= '0;
        pass_tail <= '0;
        report_tail <= '0;
      end else if (part_sent) begin
        if (part_now == LAST_PART) first_unwritten <= '0;
        else if (!beat.empty) first_unwritten <= part_now + 1'b1;
        else first_unwritten <= first_now;
        if (pass_push) begin
          pass_slot[pass_tail] <= slot_now[tier];
          pass_first[pass_tail] <= first_now;
          pass_part[pass_tail] <= part_now;
          pass_tail <= pass_tail + 1'b1;
        end
        if (part_now == LAST_PART) begin
          report_slot[report_tail] <= slot_now[tier];
          report_empty[report_tail] <= beat.empty && first_now == '0;
          report_tail <= report_tail + 1'b1;
        end
      end
    end

    // The write at hand, in the pass at the head
    assign line = burst_offset[burst_head] + OFFSET_W'(burst_beat);
    assign tile_base = OFFSET_W'(pass_slot[pass_head]) * OFFSET_W'(NUM_CHANNELS);
    assign tile_line = line - tile_base;
    assign watch_hit = data_fire && tile_line == OFFSET_W'(watch_line) && strb[tier][watch_lane];
    assign bytes_after = tile_bytes + TILE_BYTE_W'($countones(strb[tier]));
    assign tile_closes = bytes_after == TILE_BYTE_W'(TILE_BYTES);
    assign tile_last_write = pass_part[pass_head] == LAST_PART &&
        write_channel == CHANNEL_W'(NUM_CHANNELS - 1);
    assign requests_ahead = (PASS_PTR_W + 1)'(pass_requested - pass_head);

    always_comb begin
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        run_strobe[lane] = lane >= int'(pass_first[pass_head]) * SAMPLES &&
            lane < (int'(pass_part[pass_head]) + 1) * SAMPLES;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pass_head <= '0;
        pass_count <= '0;
        pass_requested <= '0;
        report_head <= '0;
        report_count <= '0;
        write_channel <= '0;
        tile_bytes <= '0;
        watch_writes <= '0;
      end else begin
        pass_count <= pass_count + (PASS_PTR_W + 1)'(pass_push) -
            (PASS_PTR_W + 1)'(data_fire && write_channel == CHANNEL_W'(NUM_CHANNELS - 1));
        report_count <= report_count + (REPORT_PTR_W + 1)'(part_sent && part_now == LAST_PART) -
            (REPORT_PTR_W + 1)'(done.done[tier]);
        if (req_fire) pass_requested <= pass_requested + 1'b1;
        if (done.done[tier]) report_head <= report_head + 1'b1;
        if (data_fire) begin
          write_channel <= write_channel + 1'b1;
          if (write_channel == CHANNEL_W'(NUM_CHANNELS - 1)) pass_head <= pass_head + 1'b1;
          if (watch_hit && watch_writes != '1) watch_writes <= watch_writes + 1'b1;
          tile_bytes <= bytes_after;
          if (tile_closes) begin
            tile_bytes   <= '0;
            watch_writes <= '0;
          end
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        bursts_tracked : assert (burst_count <= (BURST_PTR_W + 1)'(BURSTS));
        passes_tracked :
        assert (pass_count <= (PASS_PTR_W + 1)'(PASSES) &&
                                 report_count <= (REPORT_PTR_W + 1)'(REPORTS));
        data_after_request : assert (!data_valid[tier] || burst_count != '0);

        // No write that the beats sent do not call for, and each request names its pass
        if (req_valid[tier]) begin
          request_of_pass :
          assert (requests_ahead < pass_count &&
                                    req_offset[tier] == OFFSET_W'(pass_slot[pass_requested]) *
                                        OFFSET_W'(NUM_CHANNELS) &&
                                    req_first[tier] == pass_first[pass_requested] &&
                                    req_part[tier] == pass_part[pass_requested]);
        end

        if (data_fire) begin
          // No byte of another tile, or of an empty one
          inside_tile : assert (line >= tile_base && tile_line < OFFSET_W'(NUM_CHANNELS));

          // The bytes of its run of parts, each once
          strobe_of_run : assert (strb[tier] == run_strobe);
          byte_once : assert (!(watch_hit && watch_writes != '0));

          // Every byte once when the tile's last part ends, and not before
          line_in_order : assert (tile_line == OFFSET_W'(write_channel));
          complete_at_end : assert (tile_closes == tile_last_write);
          if (tile_closes) begin
            every_byte : assert (watch_writes + 2'(watch_hit) == 2'd1);
          end
        end

        // Each tier tile reported once after its last part, at its slot, empty exactly when no
        // part held data, and never failed when empty
        if (done.done[tier]) begin
          done_in_order :
          assert (report_count != '0 &&
                                  done.tile_pos[tier] == RING_POS_W'(report_slot[report_head]) &&
                                  done.empty[tier] == report_empty[report_head]);
          empty_not_failed : assert (!done.empty[tier] || !done.fault[tier]);
        end
      end
    end
  end

endmodule

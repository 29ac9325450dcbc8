// Corner turn checker

module chl_ctt_chk
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int BEAT_COUNT_W = CHANNEL_W + 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Normalizer stream
    input logic norm_valid,
    input logic norm_ready,
    input norm_beat_t norm_beat,

    // Memory writes
    input logic req_valid,
    input logic req_ready,
    input mem_req_t req,
    input logic data_valid,
    input logic data_ready,
    input logic [AXI_DATA_W-1:0] data,
    input logic ack_valid,
    input logic [TAG_W-1:0] ack_tag,

    // Tile slots
    input logic space,
    input logic claim,
    input logic done,
    input logic [RING_POS_W-1:0] done_tile_pos,
    input logic done_fault,
    input logic done_empty,
    input logic [TILE_W:0] done_masked,
    input logic [NUM_TIERS-1:0] claim_tier_enable,

    // Internal state
    input logic fill_half,
    input logic read_half,
    input logic [1:0] half_full,
    input logic read_issue,
    input logic in_group,
    input logic [TILE_W-1:0] in_spectrum,
    input logic [CHANNEL_W-1:0] lane_channel[GROUP_CHANNELS],
    input logic [TILE_W-1:0] lane_bank[GROUP_CHANNELS],
    input logic [CHANNEL_W:0] read_channel,
    input logic [TILE_W-1:0] read_rotation,
    input logic [TILE_SPECTRA-1:0] wr_en,
    input logic wr_half,
    input logic [1:0] half_write,
    input logic [1:0] half_read,
    input logic valid_b,
    input logic [4:0] out_used,
    input logic [4:0] base_count,
    input logic [4:0] tier_count,
    input logic [4:0] base_ptr,
    input logic [4:0] tier_ptr,
    input logic [2:0] track_count,
    input logic [3:0] track_valid,
    input logic [RING_POS_W-1:0] track_tile_pos[4],
    input logic [BEAT_COUNT_W-1:0] track_acked[4],
    input logic [RING_POS_W-1:0] tile_pos,
    input logic claim_empty,
    input logic [NUM_TIERS-1:0] tier_held_enable,
    input logic read_empty,
    input logic half_release,

    // Tier beats
    input logic tier_valid,
    input logic tier_ready,
    input logic [CHAN_W-1:0] tier_channel,
    input logic [2:0] tier_place,
    input logic [NUM_TIERS-1:0] tier_enable,
    input logic [AXI_DATA_W-1:0] tier_data,
    input logic tier_empty
);

  localparam int OUT_DEPTH = 16;
  localparam int TRACK_DEPTH = 4;

  logic ack_matches;
  logic [RUN_W-1:0] run_left;
  logic run_open;
  logic [GROUP_CHANNELS*GROUP_CHANNELS-1:0] lane_clash;

  always_comb begin
    ack_matches = 1'b0;
    for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
      if (track_valid[entry] && track_tile_pos[entry][TAG_W-1:0] == ack_tag) ack_matches = 1'b1;
    end
  end

  always_comb begin
    lane_clash = '0;
    for (int first = 0; first < GROUP_CHANNELS; first++) begin
      for (int second = first + 1; second < GROUP_CHANNELS; second++) begin
        lane_clash[first*GROUP_CHANNELS+second] = lane_bank[first] == lane_bank[second];
      end
    end
  end

  // Beats still due on the open run
  assign run_open = run_left != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_left <= '0;
    end else if (req_valid && req_ready) begin
      run_left <= req.beats;
    end else if (data_valid && data_ready && run_open) begin
      run_left <= run_left - 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Handshakes
  norm_hold :
  assert property (norm_valid && !norm_ready |=> norm_valid && $stable(norm_beat));
  req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));
  data_hold :
  assert property (data_valid && !data_ready |=> data_valid && $stable(data));
  data_after_request :
  assert property (data_valid |-> !req_valid);

  // Tile slots
  claim_needs_space :
  assert property (claim |-> space);
  claim_is_pulse :
  assert property (claim |=> !claim);
  tile_pos_in_ring :
  assert property ($past(
      rst_n
  ) && cfg.tm_tiles != '0 && $stable(
      cfg.tm_tiles
  ) |-> tile_pos < cfg.tm_tiles);

  // Buffer halves
  fill_only_free_half :
  assert property (norm_valid && norm_ready |-> !half_full[fill_half]);
  read_only_full_half :
  assert property (read_issue |-> half_full[read_half]);
  write_free_half :
  assert property (wr_en != '0 |-> !half_full[wr_half]);

  // Every bank keeps each half in a single-port RAM, which takes a write or a read per cycle
  half_single_port :
  assert property ((half_write & half_read) == '0);
  write_lanes_distinct :
  assert property (in_group |-> lane_clash == '0);
  for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_lane
    write_bank_skew :
    assert property (in_group |->
        lane_bank[lane] == TILE_W'(lane_channel[lane][TILE_W-1:0] + in_spectrum));
  end
  read_rotation_skew :
  assert property (read_issue |-> read_rotation == read_channel[TILE_W-1:0]);

  // Output buffer
  out_no_overflow :
  assert property (out_used <= 5'(OUT_DEPTH) && base_count <= 5'(OUT_DEPTH) &&
      tier_count <= 5'(OUT_DEPTH));
  out_push_with_room :
  assert property (valid_b |-> base_count < 5'(OUT_DEPTH) && tier_count < 5'(OUT_DEPTH));
  base_no_underflow :
  assert property (data_valid |-> base_count != '0);
  tier_no_underflow :
  assert property (tier_valid && !tier_empty |-> tier_count != '0);

  // Runs with their data in hand: every beat buffered at the request, then offered without a gap
  run_one_burst :
  assert property (req_valid |-> req.beats == RUN_W'(8) && req.offset[2:0] == '0);
  run_data_in_hand :
  assert property (req_valid |-> base_count >= 5'(req.beats));
  run_not_reopened :
  assert property (req_valid |-> !run_open);
  run_data_unbroken :
  assert property (run_open |-> data_valid);
  run_data_inside_run :
  assert property (data_valid |-> run_open);

  // Acknowledgement tracking
  track_no_overflow :
  assert property (track_count <= 3'(TRACK_DEPTH));
  ack_known_tile :
  assert property (ack_valid |-> ack_matches);
  for (genvar entry = 0; entry < TRACK_DEPTH; entry++) begin : g_track
    acked_bounded :
    assert property (track_acked[entry] <= BEAT_COUNT_W'(NUM_CHANNELS));
  end
  done_is_pulse :
  assert property (done |=> !done);

  // Finished tiles in ring order, counted here from the done pulses
  logic [RING_POS_W-1:0] next_done_pos;
  logic done_wrap;

  assign done_wrap = (RING_POS_W + 1)'(done_tile_pos) + 1'b1 >= (RING_POS_W + 1)'(cfg.tm_tiles);

  always_ff @(posedge clk) begin
    if (!rst_n) next_done_pos <= '0;
    else if (done) next_done_pos <= done_wrap ? '0 : done_tile_pos + 1'b1;
  end

  done_in_ring_order :
  assert property (done && $stable(cfg.tm_tiles) |-> done_tile_pos == next_done_pos);

  // Empty tiles: no time-major run, a zero tier beat, never failed, released at once without tiers
  empty_writes_no_run :
  assert property (req_valid || data_valid |-> !read_empty);
  empty_tier_beats_zero :
  assert property (tier_valid && read_empty |-> tier_data == '0);
  empty_done_fields :
  assert property (done && done_empty |->
      done_masked == (TILE_W + 1)'(TILE_SPECTRA) && !done_fault);
  empty_done_masked :
  assert property (done && done_masked == (TILE_W + 1)'(TILE_SPECTRA) |-> done_empty);
  empty_without_tiers_released :
  assert property (claim && claim_empty && claim_tier_enable == '0 && tier_held_enable == '0 |=>
      half_release && !read_issue);

  // Tier beats: held until taken, the same beat as the time-major write at the same entry
  tier_beat_held :
  assert property (tier_valid && !tier_ready |=> tier_valid && $stable(
      {tier_channel, tier_place, tier_enable, tier_data, tier_empty}
  ));
  tier_beat_is_base_beat :
  assert property (tier_valid && data_valid && tier_ptr == base_ptr |-> tier_data == data);

  // Masked spectra and place of each half, counted here from the normalizer stream
  localparam logic [TILE_W:0] ALL_MASKED = (TILE_W + 1)'(TILE_SPECTRA);

  logic [TILE_W:0] half_masked[2];
  logic [BLOCK_W-TILE_W-1:0] half_place[2];
  logic norm_fire;
  logic norm_end;
  logic claim_masked;
  logic claim_empty_beat;
  logic [NUM_TIERS-1:0] held_model;
  logic read_masked;
  logic empty_due;
  logic empty_taken;
  logic empty_fire;

  assign norm_fire = norm_valid && norm_ready;
  assign norm_end = norm_fire && (norm_beat.kind == NORM_END || norm_beat.kind == NORM_FILL);
  assign claim_masked = half_masked[read_half] == ALL_MASKED;
  assign claim_empty_beat = claim && claim_masked && (claim_tier_enable != '0 || held_model != '0);
  assign empty_fire = tier_valid && tier_ready && tier_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_masked <= '{default: '0};
      half_place  <= '{default: '0};
    end else begin
      if (norm_fire && norm_beat.index[TILE_W-1:0] == '0) begin
        half_place[fill_half] <= norm_beat.index[BLOCK_W-1:TILE_W];
      end
      if (norm_end && (norm_beat.kind == NORM_FILL || norm_beat.spectrum_mask)) begin
        half_masked[fill_half] <= half_masked[fill_half] + 1'b1;
      end
      if (half_release) half_masked[read_half] <= '0;
    end
  end

  // Tiers held from the first tile of a block, and the one empty beat of the tile being read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_model  <= '0;
      read_masked <= 1'b0;
      empty_due   <= 1'b0;
      empty_taken <= 1'b0;
    end else begin
      if (claim && half_place[read_half] == '0) held_model <= claim_tier_enable;
      if (claim) begin
        read_masked <= claim_masked;
        empty_due   <= claim_empty_beat;
        empty_taken <= 1'b0;
      end else if (empty_fire) begin
        empty_taken <= 1'b1;
      end
    end
  end

  // Masked tiles: one empty beat at channel 0 with zero data while a tier is enabled or held,
  // no bank read and no beat from the buffer
  empty_claim_is_masked :
  assert property (claim |-> claim_empty == claim_masked);
  empty_no_bank_read :
  assert property (read_issue |-> !read_masked);
  empty_beat_fields :
  assert property (tier_valid && tier_empty |-> tier_channel == '0 && tier_data == '0);
  empty_beat_only_when_due :
  assert property (tier_valid && tier_empty |-> read_masked && empty_due);
  empty_beat_once :
  assert property (tier_valid && tier_empty |-> !empty_taken);
  masked_tile_no_data_beat :
  assert property (tier_valid && read_masked |-> tier_empty);
  empty_beat_offered :
  assert property (claim_empty_beat |=> tier_valid && tier_empty);
  empty_beat_releases :
  assert property (empty_fire |-> half_release);
  empty_beat_before_release :
  assert property (half_release && empty_due |-> empty_taken || empty_fire);
  empty_beat_no_entry :
  assert property (tier_valid && tier_empty |-> tier_count == '0 && base_count == '0);
  empty_beat_keeps_pointer :
  assert property ($past(rst_n) && $past(empty_fire) |-> tier_ptr == $past(tier_ptr));

endmodule

bind chl_ctt chl_ctt_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .norm_valid(norm_in.valid),
    .norm_ready(norm_in.ready),
    .norm_beat(norm_in.beat),
    .req_valid(tm_wr.req_valid),
    .req_ready(tm_wr.req_ready),
    .req(tm_wr.req),
    .data_valid(tm_wr.data_valid),
    .data_ready(tm_wr.data_ready),
    .data(tm_wr.data),
    .ack_valid(tm_wr.ack_valid),
    .ack_tag(tm_wr.ack_tag),
    .space(tile.space),
    .claim(tile.claim),
    .done(tile.done),
    .done_tile_pos(tile.tile_pos),
    .done_fault(tile.fault),
    .done_empty(tile.empty),
    .done_masked(tile.masked),
    .claim_tier_enable(claim_tier_enable),
    .fill_half(fill_half),
    .read_half(read_half),
    .half_full(half_full),
    .read_issue(read_issue),
    .in_group(in_group),
    .in_spectrum(in_spectrum),
    .lane_channel(lane_channel),
    .lane_bank(lane_bank),
    .read_channel(read_channel),
    .read_rotation(read_rotation),
    .wr_en(wr_en),
    .wr_half(wr_half),
    .half_write(half_write),
    .half_read(half_read),
    .valid_b(valid_b),
    .out_used(out_used),
    .base_count(base_count),
    .tier_count(tier_count),
    .base_ptr(base_ptr),
    .tier_ptr(tier_ptr),
    .track_count(track_count),
    .track_valid(track_valid),
    .track_tile_pos(track_tile_pos),
    .track_acked(track_acked),
    .tile_pos(tile_pos),
    .claim_empty(claim_empty),
    .tier_held_enable(tier_held_enable),
    .read_empty(read_empty),
    .half_release(half_release),
    .tier_valid(tier_beat.valid),
    .tier_ready(tier_beat.ready),
    .tier_channel(tier_beat.channel),
    .tier_place(tier_beat.place),
    .tier_enable(tier_beat.enable),
    .tier_data(tier_beat.data),
    .tier_empty(tier_beat.empty)
);

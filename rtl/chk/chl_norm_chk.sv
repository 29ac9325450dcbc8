// Normalizer checker

module chl_norm_chk
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS,
    localparam int STATE_ADDR_W = $clog2(NUM_CHANNELS / 2),
    localparam int OUT_COUNT_W = 4,
    localparam int PENDING_W = 12,
    localparam int NUM_COUNTED = 5,
    localparam int LANES = 2,
    localparam int WARM_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Streams
    input logic spec_valid,
    input logic spec_ready,
    input spec_beat_t spec_beat,
    input logic norm_valid,
    input logic norm_ready,
    input norm_beat_t norm_beat,

    // State RAM and output buffer
    input logic state_read,
    input logic [STATE_ADDR_W-1:0] state_read_addr,
    input logic state_write,
    input logic [OUT_COUNT_W-1:0] alloc_count,
    input logic [OUT_COUNT_W-1:0] ready_count,
    input logic out_pop,
    input logic out_commit,
    input logic [PENDING_W-1:0] pending[NUM_COUNTED],

    // Issue of a tile-end fill
    input logic issue_fire,
    input logic issue_fill,
    input logic issue_pass,
    input logic issue_tile_last,
    input logic held_fill,
    input logic fill_tile,

    // Lane updates
    input logic [LANES-1:0] variance_update,
    input logic [LANES-1:0] variance_overflow,
    input logic [LANES-1:0] seeded_out,
    input logic [WARM_W-1:0] warm_out[LANES]
);

  localparam int OUT_DEPTH = 8;
  localparam int PIPELINE = 13;

  longint unsigned cycle;
  longint unsigned last_read[NUM_CHANNELS/2];
  logic read_seen[NUM_CHANNELS/2];
  logic read_too_soon;
  logic [PIPELINE-1:0] read_history;
  logic norm_fire;
  logic [GROUP_W-1:0] next_group;
  logic spec_fire;
  logic tile_data;
  logic empty_tile_end;

  assign norm_fire = norm_valid && norm_ready;
  assign spec_fire = spec_valid && spec_ready;

  // Note whether a group beat of the current tile was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_data <= 1'b0;
    end else if (spec_fire && spec_beat.index[TILE_W-1:0] == '0) begin
      tile_data <= spec_beat.kind == SPEC_GROUP;
    end else if (spec_fire && spec_beat.kind == SPEC_GROUP) begin
      tile_data <= 1'b1;
    end
  end

  assign empty_tile_end = held_fill && issue_tile_last && !tile_data;

  // Follow the group order on the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_group   <= '0;
      read_history <= '0;
    end else begin
      read_history <= {read_history[PIPELINE-2:0], state_read};
      if (norm_fire && norm_beat.kind == NORM_GROUP) begin
        next_group <= (norm_beat.group == GROUP_W'(NUM_GROUPS - 1)) ? '0 : norm_beat.group + 1'b1;
      end
    end
  end

  // Record when each state word was last read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      for (int word = 0; word < NUM_CHANNELS / 2; word++) read_seen[word] <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      if (state_read) begin
        last_read[state_read_addr] <= cycle;
        read_seen[state_read_addr] <= 1'b1;
      end
    end
  end

  // A word must not be read again before the write of its previous read has landed
  assign read_too_soon = state_read && read_seen[state_read_addr] &&
      cycle - last_read[state_read_addr] <= longint'(PIPELINE);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Handshakes
  spec_hold :
  assume property (spec_valid && !spec_ready |=> spec_valid && $stable(spec_beat));
  norm_hold :
  assert property (norm_valid && !norm_ready |=> norm_valid && $stable(norm_beat));
  groups_in_order :
  assert property (norm_fire && norm_beat.kind == NORM_GROUP |-> norm_beat.group == next_group);
  end_after_last_group :
  assert property (norm_fire && norm_beat.kind != NORM_GROUP |-> next_group == '0);
  tile_mask_on_tile_end :
  assert property (norm_valid && norm_beat.tile_mask != '0 |->
                   norm_beat.kind == NORM_GROUP && norm_beat.index[TILE_W-1:0] == '1);

  // Tile-end fills. A tile of fills makes no pass and flags its last fill, and a tile with a
  // group beat keeps its pass.
  empty_tile_plain_fill :
  assert property (issue_fire && empty_tile_end |-> issue_fill);
  empty_tile_no_pass :
  assert property (issue_fire && issue_pass |-> tile_data);
  data_tile_keeps_pass :
  assert property (issue_fire && held_fill && issue_tile_last && tile_data |-> !issue_fill);
  fill_tile_on_empty_tile :
  assert property (issue_fire && issue_fill && empty_tile_end |=> fill_tile);
  fill_tile_only_on_empty_tile :
  assert property ($past(rst_n) && fill_tile |-> $past(issue_fire && issue_fill && empty_tile_end));

  // State RAM
  no_read_after_write_hazard :
  assert property (!read_too_soon);
  write_follows_read :
  assert property (state_write |-> read_history[PIPELINE-1]);

  // Output buffer
  alloc_no_overflow :
  assert property (alloc_count <= OUT_COUNT_W'(OUT_DEPTH));
  commit_within_alloc :
  assert property (ready_count <= alloc_count);
  commit_needs_entry :
  assert property (out_commit |-> ready_count < alloc_count || out_pop);
  pop_needs_entry :
  assert property (out_pop |-> ready_count != '0);

  // Event pacing
  for (genvar kind = 0; kind < NUM_COUNTED; kind++) begin : g_pending
    pending_no_overflow :
    assert property (pending[kind] < PENDING_W'(2048));
  end

  // Lane updates. Both variance terms lie below 2^36, and their sum stays below it for every
  // step shift, so the upper clamp must never act.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    variance_within_range :
    assert property (variance_update[lane] |-> !variance_overflow[lane]);
    warm_count_in_range :
    assert property (state_write && seeded_out[lane] |-> warm_out[lane] >= WARM_W'(1) && warm_out[lane] <= WARM_W'(64));
  end

endmodule

bind chl_norm chl_norm_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .spec_valid(spec_in.valid),
    .spec_ready(spec_in.ready),
    .spec_beat(spec_in.beat),
    .norm_valid(norm_out.valid),
    .norm_ready(norm_out.ready),
    .norm_beat(norm_out.beat),
    .state_read(issue_fire && issue.kind == TOKEN_PAIR),
    .state_read_addr({issue.group, issue.pair}),
    .state_write(out_valid[0]),
    .alloc_count(alloc_count),
    .ready_count(ready_count),
    .out_pop(out_pop),
    .out_commit(out_commit),
    .pending(pending),
    .issue_fire(issue_fire),
    .issue_fill(issue.kind == TOKEN_FILL),
    .issue_pass(issue.fill_pass),
    .issue_tile_last(issue.tile_last),
    .held_fill(held.kind == SPEC_FILL),
    .fill_tile(fill_tile),
    .variance_update({
      g_lane[1].u_lane.carry[6].valid && g_lane[1].u_lane.carry[6].counted && !g_lane[1].u_lane.clipped6,
      g_lane[0].u_lane.carry[6].valid && g_lane[0].u_lane.carry[6].counted && !g_lane[0].u_lane.clipped6
    }),
    .variance_overflow({g_lane[1].u_lane.var_overflow6, g_lane[0].u_lane.var_overflow6}),
    .seeded_out({out_seeded[1], out_seeded[0]}),
    .warm_out('{g_lane[0].u_lane.out_warm, g_lane[1].u_lane.out_warm})
);

// Ingest checker

module chl_ingest_chk
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS,
    localparam int GROUP_BITS = $clog2(NUM_GROUPS),
    localparam int OUT_DEPTH = 4,
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH) + 1,
    localparam int INDEX_SEGMENTS = 8,
    localparam int SEGMENT_W = INDEX_W / INDEX_SEGMENTS
) (
    input logic clk,
    input logic rst_n,

    // Packet port
    input logic s_axis_tready,

    // Spectrum stream
    input logic spec_valid,
    input logic spec_ready,
    input spec_beat_t spec_beat,
    input logic block_start,
    input logic [INDEX_W-1:0] block_index,

    // Internal state
    input logic running,
    input logic completing,
    input logic [INDEX_W-1:0] head,
    input logic [INDEX_W-1:0] head_plus,
    input logic [INDEX_SEGMENTS-1:0] head_plus_full,
    input logic [INDEX_W-1:0] newest,
    input logic [INDEX_W-1:0] newest_plus,
    input logic [INDEX_SEGMENTS-1:0] newest_plus_full,
    input logic drain_active,
    input logic [SLOT_W-1:0] drain_slot,
    input logic [GROUP_BITS-1:0] drain_group,
    input logic [NUM_GROUPS-1:0] present_drain,
    input logic [REORDER_SLOTS-1:0] slot_used,
    input logic release_fire,
    input logic ram_wr_en,
    input logic [SLOT_W-1:0] ram_wr_slot,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic out_push,
    input logic out_pop
);

  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  logic seen_spectrum;
  logic [INDEX_W-1:0] last_index;
  logic in_spectrum;
  logic [GROUP_W-1:0] next_group;
  logic [INDEX_W-1:0] spectrum_index;
  logic spec_fire;
  logic spectrum_first;
  logic [INDEX_SEGMENTS-1:0] head_ones;
  logic [INDEX_SEGMENTS-1:0] newest_ones;

  assign spec_fire = spec_valid && spec_ready;
  assign spectrum_first = spec_beat.kind == SPEC_FILL || spec_beat.group == '0;

  // Find the all-ones segments of the stepped index copies
  always_comb begin
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      head_ones[s]   = &head_plus[s*SEGMENT_W+:SEGMENT_W];
      newest_ones[s] = &newest_plus[s*SEGMENT_W+:SEGMENT_W];
    end
  end

  // Track the order of spectra on the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_spectrum <= 1'b0;
      last_index <= '0;
      in_spectrum <= 1'b0;
      next_group <= '0;
      spectrum_index <= '0;
    end else if (spec_fire) begin
      if (spectrum_first) begin
        seen_spectrum <= 1'b1;
        last_index <= spec_beat.index;
        spectrum_index <= spec_beat.index;
      end
      if (spec_beat.kind == SPEC_GROUP) begin
        in_spectrum <= !spec_beat.last;
        next_group  <= spec_beat.last ? '0 : spec_beat.group + 1'b1;
      end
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

  // Packet port
  ready_outside_reset :
  assert property (s_axis_tready);

  // Spectrum stream handshake
  spec_hold :
  assert property (spec_valid && !spec_ready |=> spec_valid && $stable(spec_beat));

  // Spectra leave in index order, a jump only to a restarted block start
  spec_in_order :
  assert property (spec_fire && spectrum_first && seen_spectrum && !in_spectrum |->
                   spec_beat.index == last_index + 1'b1 ||
                   (spec_beat.restart && spec_beat.index[BLOCK_W-1:0] == '0));
  restart_at_block_start :
  assert property (spec_fire && spec_beat.restart |-> spec_beat.index[BLOCK_W-1:0] == '0);
  fill_not_inside_spectrum :
  assert property (spec_fire && spec_beat.kind == SPEC_FILL |-> !in_spectrum && spec_beat.last);
  groups_in_order :
  assert property (spec_fire && spec_beat.kind == SPEC_GROUP |->
                   spec_beat.group == next_group &&
                   (!in_spectrum || spec_beat.index == spectrum_index) &&
                   spec_beat.last == (spec_beat.group == LAST_GROUP));
  data_not_fill :
  assert property (spec_fire && spec_beat.kind == SPEC_FILL |-> !spec_beat.present);

  // Block starts
  block_start_aligned :
  assert property (block_start |-> block_index[BLOCK_W-1:0] == '0 && release_fire);
  no_release_when_stopped :
  assert property (release_fire |-> running);
  completion_ends_at_block :
  assert property (completing && release_fire && head[BLOCK_W-1:0] == '1 |=> !completing);

  // Stepped copies of the index counters and their segment flags
  head_plus_matches :
  assert property (head_plus == head + 1'b1 && head_plus_full == head_ones);
  newest_plus_matches :
  assert property (newest_plus == newest + 1'b1 && newest_plus_full == newest_ones);

  // Window slots
  no_present_on_drained_slot :
  assert property ($past(
      rst_n
  ) && drain_active && $past(
      drain_active
  ) && drain_slot == $past(
      drain_slot
  ) |-> (present_drain & ~$past(
      present_drain
  )) == '0);
  no_write_to_drained_slot :
  assert property (drain_active && ram_wr_en |-> ram_wr_slot != drain_slot);
  drain_slot_held :
  assert property (drain_active |-> slot_used[drain_slot]);

  // Output FIFO
  out_no_overflow :
  assert property (out_count <= OUT_COUNT_W'(OUT_DEPTH));
  out_push_with_room :
  assert property (out_push |-> out_count < OUT_COUNT_W'(OUT_DEPTH) || out_pop);
  out_no_underflow :
  assert property (out_pop |-> out_count != '0);

endmodule

bind chl_ingest chl_ingest_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .spec_valid(spec_out.valid),
    .spec_ready(spec_out.ready),
    .spec_beat(spec_out.beat),
    .block_start(block_start),
    .block_index(block_index),
    .running(running),
    .completing(completing),
    .head(head),
    .head_plus(head_plus),
    .head_plus_full(head_plus_full),
    .newest(newest),
    .newest_plus(newest_plus),
    .newest_plus_full(newest_plus_full),
    .drain_active(drain_active),
    .drain_slot(drain_slot),
    .drain_group(drain_group),
    .present_drain(present[drain_slot]),
    .slot_used(slot_used),
    .release_fire(release_fire),
    .ram_wr_en(ram_wr_en),
    .ram_wr_slot(ram_wr_addr[RAM_ADDR_W-1-:SLOT_W]),
    .out_count(u_out.out_count),
    .out_pop(u_out.out_pop),
    .out_push(u_out.out_push)
);

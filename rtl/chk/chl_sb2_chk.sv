// Stage-2 dedispersion checker

module chl_sb2_chk
  import chl_pkg::*;
#(
    parameter int NUM_DMS = 1024,
    parameter int OUT_SLOTS = 4,
    parameter int SUBBAND_BIT = 5,
    localparam int SLOT_CNT_W = $clog2(OUT_SLOTS) + 1,
    localparam int LOAD_PENDING_W = $clog2(S2_WINDOW_BEATS * MAX_SUBBANDS) + 1,
    localparam int RAMS = 8,
    localparam int NUM_COARSE = NUM_DMS / FINE_PER_COARSE,
    localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1),
    localparam int SUMS_PER_BEAT = AXI_DATA_W / S1_SUM_W
) (
    input logic clk,
    input logic rst_n,

    // Block hand-off
    input logic avail,
    input logic [TIER_W-1:0] pass_tier,
    input logic start,
    input logic done,

    // Window reads
    input logic rd_req_valid,
    input logic rd_req_ready,
    input mem_req_t rd_req,
    input logic [DELAY_BITS-1:0] rd_req_top,
    input logic rsp_valid,
    input logic [TAG_W-1:0] rsp_tag,
    input logic [RUN_W-1:0] rsp_beat,
    input logic [DELAY_BITS-1:0] rsp_top,

    // Dedispersed samples
    input logic out_valid,
    input logic out_ready,
    input dd_sample_t out_sample,
    input logic sweep_read,

    // Internal state
    input logic [1:0] buffer_full,
    input logic load_busy,
    input logic load_buffer,
    input logic [LOAD_PENDING_W-1:0] load_pending,
    input logic ram_write,
    input logic ram_write_buffer,
    input logic ram_read,
    input logic ram_read_buffer,
    input logic [RAMS-1:0] buffer_ram_write,
    input logic [RAMS-1:0] buffer_ram_read,
    input logic slot_push,
    input logic slot_pop,
    input logic [SLOT_CNT_W-1:0] slot_count,
    input logic [SLOT_CNT_W-1:0] slot_reserved,

    // Masked-spectra fraction
    input logic trial_start,
    input logic [4:1] setup_valid,
    input logic next_valid,
    input logic mask_sample,
    input logic [BLOCK_W-1:0] mask_time,
    input logic mask_counting,
    input logic block_write,
    input logic [5:0] ring_pos,
    input logic [5:0] cumulative_pos,
    input logic [5:0] first_pos,
    input logic [5:0] second_pos,

    // Masked-spectra fraction of the tier passes
    input logic tier_pass_start,
    input logic [2:1] tier_pass_valid,
    input logic tier_trial_start,
    input logic [4:1] tier_setup_valid,
    input logic tier_next_valid,
    input logic tier_mask_sample,

    // Poison map
    input logic poison_valid,
    input logic [TIER_W-1:0] poison_tier,
    input logic [TIER_PART_W-1:0] poison_part,
    input logic [RECENT_W-1:0] poison_block,
    input logic [RECENT_W-1:0] current_block,
    input logic stage2_started,
    input logic [RECENT_W-1:0] current_use[NUM_PASSES],
    input logic [NUM_PASSES-1:0] uses_started,
    input logic signed [14:0] reach_first,
    input logic signed [14:0] reach_last,
    input logic scan_read,
    input logic scan_busy,
    input logic [5:0] scan_back,
    input logic [5:0] first_back,
    input logic [12:0] scan_top,
    input logic [2:0] load_state,
    input logic [4:0] update_count,
    input logic update_read,
    input logic update_write
);

  // Ring of block masks
  localparam int MASK_RING = 33;
  localparam int LOAD_TAGS = 2 * MAX_SUBBANDS;
  localparam int LOAD_TAG_W = $clog2(LOAD_TAGS);

  logic busy;
  logic [DM_W-1:0] next_dm;
  logic [BLOCK_W-1:0] next_time;
  logic transfer;
  logic [SWEEP_W-1:0] trial_sweep;
  logic [COARSE_W:0] sweep_reads;
  logic [BLOCK_W-1:0] last_time;
  logic [DM_W-1:0] last_dm;
  logic [COARSE_W:0] pass_groups;
  int window_sums;
  int request_first;
  int response_first;
  logic request_taken;
  logic [LOAD_TAG_W-1:0] request_tag;
  logic [LOAD_TAG_W-1:0] response_tag;
  logic [RUN_W-1:0] tag_pending[LOAD_TAGS];
  logic [RECENT_W-1:0] use_ahead;
  int scan_old;
  int scan_new;

  // Pass shape from the tier: 64 + 256 / D outputs per trial and half the groups in a tier pass
  assign last_time = pass_tier == '0 ? '1 : BLOCK_W'(63 + (BLOCK_SPECTRA >> pass_tier));
  assign last_dm = pass_tier == '0 ? DM_W'(NUM_DMS - 1) : DM_W'(NUM_DMS / 2 - 1);
  assign pass_groups = pass_tier == '0 ? (COARSE_W + 1)'(NUM_COARSE) :
      (COARSE_W + 1)'(NUM_COARSE / 2);

  // Window of a request: 384 sums in the base and 192 + L in a tier pass, from the sum that lies
  // (-top) mod 16 into its first beat
  assign window_sums = pass_tier == '0 ? S2_WINDOW_SAMPLES : 192 + (BLOCK_SPECTRA >> pass_tier);
  assign request_first = (SUMS_PER_BEAT - int'(rd_req_top) % SUMS_PER_BEAT) % SUMS_PER_BEAT;
  assign response_first = (SUMS_PER_BEAT - int'(rsp_top) % SUMS_PER_BEAT) % SUMS_PER_BEAT;

  // Count the beats still to come for every tag
  assign request_taken = rd_req_valid && rd_req_ready;
  assign request_tag = rd_req.tag[LOAD_TAG_W-1:0];
  assign response_tag = rsp_tag[LOAD_TAG_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_pending <= '{default: '0};
    end else begin
      for (int tag = 0; tag < LOAD_TAGS; tag++) begin
        tag_pending[tag] <= tag_pending[tag] +
            (request_taken && request_tag == LOAD_TAG_W'(tag) ? rd_req.beats : '0) -
            RUN_W'(rsp_valid && response_tag == LOAD_TAG_W'(tag));
      end
    end
  end

  assign use_ahead = poison_tier == '0 ? poison_block - current_block :
      poison_block - current_use[poison_tier];

  assign transfer = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (start) busy <= 1'b1;
    else if (done) busy <= 1'b0;
  end

  // Track the expected position in the output stream
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_dm   <= '0;
      next_time <= '0;
    end else if (transfer) begin
      next_time <= next_time == last_time ? '0 : next_time + 1'b1;
      if (next_time == last_time) next_dm <= next_dm + 1'b1;
    end
  end

  // Keep the sweep of the trial and count the coarse DM reads for it
  always_ff @(posedge clk) begin
    if (transfer) trial_sweep <= out_sample.sweep;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) sweep_reads <= '0;
    else if (sweep_read) sweep_reads <= sweep_reads + 1'b1;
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

  // Block hand-off
  start_after_avail :
  assert property ($past(rst_n) && start |-> $past(avail));
  start_when_idle :
  assert property (start |-> !busy);
  done_when_busy :
  assert property (done |-> busy && !start);
  start_is_pulse :
  assert property (start |=> !start);
  done_is_pulse :
  assert property (done |=> !done);
  done_after_last_sample :
  assert property (done |-> slot_count == '0 && !out_valid);

  // Memory client handshakes
  rd_req_hold :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req));
  rd_req_fields :
  assert property (rd_req_valid |-> rd_req.ring == RING_S1 && rd_req.tier == pass_tier);
  rd_req_window_beats :
  assert property (rd_req_valid |->
      int'(rd_req.beats) == (request_first + window_sums + SUMS_PER_BEAT - 1) / SUMS_PER_BEAT);
  rsp_expected :
  assert property (rsp_valid |-> load_pending != '0);
  // Every beat returned holds window sums, so an error on it rightly fails the group
  rsp_in_window :
  assert property (rsp_valid |-> SUMS_PER_BEAT * int'(rsp_beat) < response_first + window_sums);

  // A tag is reused only after every beat of its last load has returned
  request_tag_free :
  assert property (request_taken |-> tag_pending[request_tag] == '0);
  rsp_tag_pending :
  assert property (rsp_valid |-> tag_pending[response_tag] != '0);

  // Window buffer ownership
  request_for_loading_buffer :
  assert property (rd_req_valid |-> load_busy && rd_req.tag[SUBBAND_BIT] == load_buffer);
  response_for_loading_buffer :
  assert property (rsp_valid |-> rsp_tag[SUBBAND_BIT] == load_buffer);
  write_free_buffer :
  assert property (ram_write |-> !buffer_full[ram_write_buffer]);
  read_full_buffer :
  assert property (ram_read |-> buffer_full[ram_read_buffer]);
  load_into_free_buffer :
  assert property (load_busy |-> !buffer_full[load_buffer]);

  // One-port window buffer RAMs
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    load_and_compute_apart :
    assert property (!(buffer_ram_write[ram] && buffer_ram_read[ram]));
  end

  // Output slots
  slot_no_overflow :
  assert property (slot_push |-> slot_count < SLOT_CNT_W'(OUT_SLOTS) || slot_pop);
  slot_no_underflow :
  assert property (slot_pop |-> slot_count != '0);
  slot_within_reservation :
  assert property (slot_count <= slot_reserved && slot_reserved <= SLOT_CNT_W'(OUT_SLOTS));

  // Output stream
  out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_sample));
  out_only_when_busy :
  assert property (out_valid |-> busy);
  out_in_order :
  assert property (transfer |-> out_sample.dm == next_dm && out_sample.time_offset == next_time);
  out_markers :
  assert property (transfer |-> out_sample.dm_first == (next_time == '0) &&
                   out_sample.dm_last == (next_time == last_time) &&
                   out_sample.block_last == (next_time == last_time && next_dm == last_dm) &&
                   out_sample.tier == pass_tier);
  flagged_is_zero :
  assert property (out_valid && out_sample.flag |-> out_sample.value == '0);
  sweep_in_range :
  assert property (out_valid |-> out_sample.sweep <= SWEEP_W'(SWEEP_MAX));
  sweep_constant_in_trial :
  assert property (transfer && !out_sample.dm_first |-> out_sample.sweep == trial_sweep);
  sweep_read_once_per_group :
  assert property (done |-> sweep_reads == pass_groups);

  // Masked-spectra fraction
  trial_setup_apart :
  assert property (trial_start |-> setup_valid == '0);
  trial_ready_before_use :
  assert property (mask_sample && mask_time == '0 |-> next_valid && !setup_valid[4]);
  trial_not_overwritten :
  assert property (setup_valid[4] |-> !next_valid);
  block_count_finished :
  assert property (block_write |-> !mask_counting);
  ring_write_alone :
  assert property (block_write |-> setup_valid[2:1] == '0);
  ring_in_range :
  assert property (ring_pos < 6'(MASK_RING));

  // Masked-spectra fraction of the tier passes
  tier_pass_setup_alone :
  assert property (tier_pass_start |-> tier_pass_valid == '0 && tier_setup_valid == '0);
  tier_trial_after_pass_setup :
  assert property (tier_trial_start |-> tier_pass_valid == '0 && !tier_pass_start &&
                   tier_setup_valid == '0);
  tier_trial_ready_before_use :
  assert property (tier_mask_sample && mask_time == '0 |-> tier_next_valid && !tier_setup_valid[4]);
  tier_trial_not_overwritten :
  assert property (tier_setup_valid[4] |-> !tier_next_valid);
  // Poison map
  // A tier report of a later part can be for the slot use that stage 2 reads now
  poison_block_ahead :
  assert property (poison_valid && poison_tier == '0 && stage2_started |->
                   use_ahead != '0 && use_ahead < RECENT_W'(S1_RECENT_BLOCKS - S2_REACH_BLOCKS));
  poison_use_ahead :
  assert property (poison_valid && poison_tier != '0 && uses_started[poison_tier] |->
                   (use_ahead != '0 || poison_part != '0) &&
                   use_ahead < RECENT_W'(S1_RECENT_BLOCKS - S2_REACH_BLOCKS));
  update_no_overflow :
  assert property (poison_valid |-> update_count < 5'd16 || update_write);
  update_read_then_write :
  assert property (update_read |=> update_write);
  update_write_after_read :
  assert property ($past(rst_n) && update_write |-> $past(update_read));
  // The used sums of a window, relative to the pass's slot, from scan_old to scan_new
  assign scan_old = int'(reach_first) - int'(scan_top);
  assign scan_new = int'(reach_last) + 128 - int'(scan_top) < int'(reach_last) ?
      int'(reach_last) + 128 - int'(scan_top) : int'(reach_last);

  scan_within_window :
  assert property (scan_read |-> scan_back <= first_back &&
                   scan_back <= 6'(pass_tier == '0 ? S2_REACH_BLOCKS - 1 : S2_REACH_BLOCKS));
  scan_slot_overlaps_window :
  assert property (scan_read |-> -BLOCK_SPECTRA * int'(scan_back) <= scan_new &&
                   -BLOCK_SPECTRA * int'(scan_back) + BLOCK_SPECTRA - 1 >= scan_old);
  scan_while_loading :
  assert property (scan_busy |-> load_state >= 3'd4);
  scan_before_hand_off :
  assert property (scan_busy |-> !buffer_full[load_buffer]);

  ring_read_in_range :
  assert property (setup_valid[1] |-> cumulative_pos < 6'(MASK_RING) &&
                   first_pos < 6'(MASK_RING) && second_pos < 6'(MASK_RING));

endmodule

bind chl_sb2 chl_sb2_chk #(
    .NUM_DMS(NUM_DMS),
    .OUT_SLOTS(OUT_SLOTS),
    .SUBBAND_BIT(SUBBAND_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .avail(stage.avail),
    .pass_tier(desc.tier),
    .start(stage.start),
    .done(stage.done),
    .rd_req_valid(s1_rd.req_valid),
    .rd_req_ready(s1_rd.req_ready),
    .rd_req(s1_rd.req),
    .rd_req_top(DELAY_BITS'(top[s1_rd.req.tag[SUBBAND_W]][s1_rd.req.tag[SUBBAND_IDX_W-1:0]])),
    .rsp_valid(s1_rd.rsp_valid),
    .rsp_tag(s1_rd.rsp_tag),
    .rsp_beat(s1_rd.rsp_beat),
    .rsp_top(DELAY_BITS'(top[s1_rd.rsp_tag[SUBBAND_W]][s1_rd.rsp_tag[SUBBAND_IDX_W-1:0]])),
    .out_valid(dd_out.valid),
    .out_ready(dd_out.ready),
    .out_sample(dd_out.sample),
    .sweep_read(dmc_sweep_rd.en),
    .buffer_full(buffer_full),
    .load_busy(u_load.busy),
    .load_buffer(u_load.load_buffer),
    .load_pending(u_load.load_pending),
    .ram_write(write_valid),
    .ram_write_buffer(write_buffer),
    .ram_read(ctrl[READ_STAGE].valid),
    .ram_read_buffer(ctrl[READ_STAGE].buffer),
    .buffer_ram_write(u_buffer.ram_write),
    .buffer_ram_read(u_buffer.ram_read),
    .slot_push(slot_push),
    .slot_pop(drain_slot_end),
    .slot_count(slot_count),
    .slot_reserved(slot_reserved),
    .trial_start(trial_start),
    .setup_valid(u_mask.setup_valid),
    .next_valid(u_mask.u_window.next_valid),
    .mask_sample(u_mask.sample_valid && advance),
    .mask_time(drained.time_offset),
    .mask_counting(u_mask.counting),
    .block_write(u_mask.block_write),
    .ring_pos(u_mask.ring_pos),
    .cumulative_pos(u_mask.cumulative_pos),
    .first_pos(u_mask.first_pos),
    .second_pos(u_mask.second_pos),
    .tier_pass_start(u_tier_mask.pass_start),
    .tier_pass_valid(u_tier_mask.pass_valid),
    .tier_trial_start(u_tier_mask.trial_start),
    .tier_setup_valid(u_tier_mask.setup_valid),
    .tier_next_valid(u_tier_mask.u_window.next_valid),
    .tier_mask_sample(u_tier_mask.sample_valid && advance),
    .poison_valid(poison_valid),
    .poison_tier(poison_tier),
    .poison_part(poison_part),
    .poison_block(poison_block),
    .current_block(u_load.current_block),
    .stage2_started(u_load.recent_full || u_load.next_block != '0),
    .current_use(u_load.current_use),
    .uses_started(u_load.uses_full | {u_load.next_use[3] != '0, u_load.next_use[2] != '0,
                                      u_load.next_use[1] != '0, 1'b0}),
    .reach_first(u_load.reach_first),
    .reach_last(u_load.reach_last),
    .scan_read(u_load.scan_read),
    .scan_busy(u_load.scan_busy),
    .scan_back(6'(u_load.scan_back)),
    .first_back(6'(u_load.first_back)),
    .scan_top(13'(u_load.scan_top)),
    .load_state(u_load.load_state),
    .update_count(5'(u_load.update_count)),
    .update_read(u_load.update_read),
    .update_write(u_load.update_write)
);

// Stage-1 dedispersion checker

module chl_sb1_chk
  import chl_pkg::*;
#(
    parameter int OUT_DEPTH = 16,
    parameter int REQ_DEPTH = 4,
    parameter int LOAD_PENDING_W = 11,
    parameter int ACK_CNT_W = 20,
    parameter int RUN_SLOTS = 16,
    parameter int SERIES_BEATS = 16,
    parameter int TILES = 24,
    parameter int NUM_SUBBANDS = 32,
    parameter int NUM_COARSE = 64,
    localparam int SUBBAND_IDX_W = $clog2(NUM_SUBBANDS),
    localparam int REPORT_CNT_W = $clog2(NUM_COARSE) + 1,
    localparam int RUN_SLOT_W = $clog2(RUN_SLOTS),
    localparam int PASS_RUN_CNT_W = $clog2(NUM_COARSE * NUM_SUBBANDS) + 1,
    localparam int RUN_BEAT_W = $clog2(SERIES_BEATS) + 1,
    localparam int OUT_CNT_W = $clog2(OUT_DEPTH) + 1,
    localparam int REQ_CNT_W = $clog2(REQ_DEPTH) + 1,
    localparam int RAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // Block hand-off
    input logic avail,
    input logic start,
    input logic done,

    // Pass shape
    input logic [TIER_W-1:0] tier,
    input logic [REPORT_CNT_W-1:0] pass_coarse,
    input logic [RUN_BEAT_W-1:0] series_beats,

    // Tile reads
    input logic rd_req_valid,
    input logic rd_req_ready,
    input mem_req_t rd_req,
    input logic rsp_valid,
    input logic [TAG_W-1:0] rsp_tag,
    input logic rsp_error,

    // Sum writes
    input logic wr_req_valid,
    input logic wr_req_ready,
    input mem_req_t wr_req,
    input logic data_valid,
    input logic data_ready,
    input logic [AXI_DATA_W-1:0] data,
    input logic ack_valid,
    input logic [TAG_W-1:0] ack_tag,
    input logic [3:0] ack_beats,

    // Internal state
    input logic [1:0] buffer_full,
    input logic load_active,
    input logic load_buffer,
    input logic [SUBBAND_W:0] load_subband,
    input logic [LOAD_PENDING_W-1:0] load_pending,
    input logic ram_write,
    input logic ram_write_buffer,
    input logic ram_read,
    input logic ram_read_buffer,
    input logic [RAMS-1:0] buffer_ram_write,
    input logic [RAMS-1:0] buffer_ram_read,
    input logic push_active,
    input logic out_pop,
    input logic [OUT_CNT_W-1:0] out_count,
    input logic [OUT_CNT_W-1:0] out_reserved,
    input logic [REQ_CNT_W-1:0] req_count,
    input logic [ACK_CNT_W-1:0] ack_pending,

    // Run results and failed tiles
    input logic [RUN_SLOTS-1:0] run_busy,
    input logic run_pick_valid,
    input logic [RUN_SLOT_W-1:0] run_pick,
    input logic run_close,
    input logic [RUN_BEAT_W-1:0] ack_run_acked,
    input logic ack_error,
    input logic ack_run_failed,
    input logic ack_run_read_failed,
    input logic poison_valid,
    input logic [SUBBAND_IDX_W-1:0] poison_subband,
    input logic poison_failed,
    input logic mask_step,
    input logic [TILES-1:0] failed_tiles,
    input logic [TILES-1:0] zero_tiles
);

  logic busy;
  logic [NUM_SUBBANDS-1:0] subband_read_failed;
  logic [REPORT_CNT_W-1:0] failed_reports[NUM_SUBBANDS];
  logic reports_complete;
  logic [PASS_RUN_CNT_W-1:0] runs_requested;
  logic [PASS_RUN_CNT_W-1:0] runs_reported;
  logic [RUN_SLOTS-1:0] run_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (start) busy <= 1'b1;
    else if (done) busy <= 1'b0;
  end

  // Note the subbands whose tile loads failed and count their failed run reports
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      subband_read_failed <= '0;
      for (int s = 0; s < NUM_SUBBANDS; s++) failed_reports[s] <= '0;
    end else begin
      if (rsp_valid && rsp_error) subband_read_failed[load_subband[SUBBAND_IDX_W-1:0]] <= 1'b1;
      if (poison_valid && poison_failed)
        failed_reports[poison_subband] <= failed_reports[poison_subband] + 1'b1;
    end
  end

  // Count the runs of the pass and note each slot's report since its allocation
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      runs_requested <= '0;
      runs_reported  <= '0;
    end else begin
      runs_requested <= runs_requested + PASS_RUN_CNT_W'(wr_req_valid && wr_req_ready);
      runs_reported  <= runs_reported + PASS_RUN_CNT_W'(poison_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_reported <= '0;
    end else begin
      if (wr_req_valid && wr_req_ready) run_reported[wr_req.tag[RUN_SLOT_W-1:0]] <= 1'b0;
      if (run_close) run_reported[ack_tag[RUN_SLOT_W-1:0]] <= 1'b1;
    end
  end

  always_comb begin
    reports_complete = 1'b1;
    for (int s = 0; s < NUM_SUBBANDS; s++) begin
      if (subband_read_failed[s] && failed_reports[s] != pass_coarse) reports_complete = 1'b0;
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
  done_with_queues_empty :
  assert property (done |-> out_count == '0 && req_count == '0 && ack_pending == '0);

  // Memory client handshakes
  rd_req_hold :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req));
  wr_req_hold :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req));
  data_hold :
  assert property (data_valid && !data_ready |=> data_valid && $stable(data));
  rd_req_ring :
  assert property (rd_req_valid |-> rd_req.ring == RING_TM && rd_req.tier == tier);
  wr_req_ring :
  assert property (wr_req_valid |-> wr_req.ring == RING_S1 && wr_req.tier == tier &&
                   wr_req.beats == RUN_W'(series_beats));

  // Pass shape held for the whole pass
  tier_stable_in_pass :
  assert property (busy && !done |=> $stable(tier));
  coarse_stable_in_pass :
  assert property (busy && !done |=> $stable(pass_coarse));
  series_beats_of_tier :
  assert property (busy |-> series_beats == RUN_BEAT_W'(SERIES_BEATS >> tier));
  rsp_expected :
  assert property (rsp_valid |-> load_pending != '0);
  ack_expected :
  assert property (ack_valid |-> ack_pending >= ACK_CNT_W'(ack_beats));

  // Tile buffer ownership
  request_for_loading_buffer :
  assert property (rd_req_valid |-> load_active && rd_req.tag[5] == load_buffer);
  response_for_loading_buffer :
  assert property (rsp_valid |-> load_active && rsp_tag[5] == load_buffer);
  write_free_buffer :
  assert property (ram_write |-> !buffer_full[ram_write_buffer]);
  read_full_buffer :
  assert property (ram_read |-> buffer_full[ram_read_buffer]);
  load_into_free_buffer :
  assert property (load_active |-> !buffer_full[load_buffer]);

  // One-port tile buffer RAMs
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    load_and_compute_apart :
    assert property (!(buffer_ram_write[ram] && buffer_ram_read[ram]));
  end

  // Write queues
  out_no_overflow :
  assert property (push_active |-> out_count < OUT_CNT_W'(OUT_DEPTH) || out_pop);
  out_no_underflow :
  assert property (out_pop |-> out_count != '0);
  out_within_reservation :
  assert property (out_count <= out_reserved && out_reserved <= OUT_CNT_W'(OUT_DEPTH));
  req_no_overflow :
  assert property (req_count <= REQ_CNT_W'(REQ_DEPTH));

  // Run table
  run_tag_in_table :
  assert property (wr_req_valid |-> wr_req.tag < TAG_W'(RUN_SLOTS));
  run_request_names_pick :
  assert property (wr_req_valid |-> run_pick_valid && wr_req.tag == TAG_W'(run_pick));
  run_pick_free :
  assert property (run_pick_valid |-> !run_busy[run_pick]);
  run_allocated_free :
  assert property (wr_req_valid && wr_req_ready |-> !run_busy[wr_req.tag[RUN_SLOT_W-1:0]]);
  run_pick_when_free :
  assert property (!run_pick_valid && run_busy != '1 |=> run_pick_valid);
  run_ack_names_open_run :
  assert property (ack_valid |-> ack_tag < TAG_W'(RUN_SLOTS) && run_busy[ack_tag[RUN_SLOT_W-1:0]]);
  run_ack_within_run :
  assert property (ack_valid |-> ack_run_acked + RUN_BEAT_W'(ack_beats) <= series_beats);
  run_reported_once :
  assert property (run_close |-> !run_reported[ack_tag[RUN_SLOT_W-1:0]]);
  run_free_after_close :
  assert property (run_close |=> !run_busy[$past(ack_tag[RUN_SLOT_W-1:0])]);
  run_close_reported :
  assert property (run_close |=> poison_valid && poison_failed == $past(
      ack_error || ack_run_failed || ack_run_read_failed
  ));
  read_failure_poisons_every_coarse_dm :
  assert property (done |-> reports_complete);
  poison_only_on_close :
  assert property ($past(rst_n) && poison_valid |-> $past(run_close));
  done_with_runs_closed :
  assert property (done |-> run_busy == '0 && !poison_valid);
  done_with_every_run_reported :
  assert property (done |-> runs_reported == runs_requested &&
                   runs_requested == PASS_RUN_CNT_W'(pass_coarse * NUM_SUBBANDS));

  // Failed tiles are never read
  failed_tiles_zeroed :
  assert property (mask_step |=> (zero_tiles & $past(failed_tiles)) == $past(failed_tiles));
  failed_tile_not_read :
  assert property (rd_req_valid |-> !zero_tiles[rd_req.tag[4:0]]);

endmodule

bind chl_sb1 chl_sb1_chk #(
    .OUT_DEPTH(OUT_DEPTH),
    .REQ_DEPTH(REQ_DEPTH),
    .LOAD_PENDING_W(LOAD_PENDING_W),
    .ACK_CNT_W(ACK_CNT_W),
    .RUN_SLOTS(RUN_SLOTS),
    .SERIES_BEATS(SERIES_BEATS),
    .TILES(TILES),
    .NUM_SUBBANDS(NUM_SUBBANDS),
    .NUM_COARSE(NUM_COARSE)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .avail(stage.avail),
    .start(stage.start),
    .done(stage.done),
    .tier(desc.tier),
    .pass_coarse({1'b0, last_coarse} + 1'b1),
    .series_beats(series_beats),
    .rd_req_valid(tm_rd.req_valid),
    .rd_req_ready(tm_rd.req_ready),
    .rd_req(tm_rd.req),
    .rsp_valid(tm_rd.rsp_valid),
    .rsp_tag(tm_rd.rsp_tag),
    .rsp_error(tm_rd.rsp_error),
    .wr_req_valid(s1_wr.req_valid),
    .wr_req_ready(s1_wr.req_ready),
    .wr_req(s1_wr.req),
    .data_valid(s1_wr.data_valid),
    .data_ready(s1_wr.data_ready),
    .data(s1_wr.data),
    .ack_valid(s1_wr.ack_valid),
    .ack_tag(s1_wr.ack_tag),
    .ack_beats(s1_wr.ack_beats),
    .buffer_full(buffer_full),
    .load_active(load_active),
    .load_buffer(load_buffer),
    .load_subband(load_subband),
    .load_pending(load_pending),
    .ram_write(rsp_valid_q),
    .ram_write_buffer(rsp_buffer_q),
    .ram_read(ctrl[READ_STAGE].valid),
    .ram_read_buffer(ctrl[READ_STAGE].buffer),
    .buffer_ram_write(u_buffer.ram_write),
    .buffer_ram_read(u_buffer.ram_read),
    .push_active(push_active),
    .out_pop(out_pop),
    .out_count(out_count),
    .out_reserved(out_reserved),
    .req_count(req_count),
    .ack_pending(ack_pending),
    .run_busy(run_busy),
    .run_pick_valid(run_pick_valid),
    .run_pick(run_pick),
    .run_close(run_close),
    .ack_run_acked(run_acked[s1_wr.ack_tag[RUN_SLOT_W-1:0]]),
    .ack_error(s1_wr.ack_error),
    .ack_run_failed(run_failed[s1_wr.ack_tag[RUN_SLOT_W-1:0]]),
    .ack_run_read_failed(run_series[s1_wr.ack_tag[RUN_SLOT_W-1:0]].read_failed),
    .poison_valid(poison_valid),
    .poison_subband(poison_subband),
    .poison_failed(poison_failed),
    .mask_step(state == ST_MASK),
    .failed_tiles(u_pass.pass_failed),
    .zero_tiles(zero_tiles)
);

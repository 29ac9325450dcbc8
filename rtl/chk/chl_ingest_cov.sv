// Ingest cover points

module chl_ingest_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [23:0] spectrum_period,
    input logic s_axis_tvalid,
    input logic spec_valid,
    input logic spec_ready,
    input spec_beat_t spec_beat,
    input logic next_bank,
    input logic block_start,
    input logic [NUM_EVENTS-1:0] events,
    input logic running,
    input logic completing,
    input logic stop_after,
    input logic [INDEX_W-1:0] head,
    input logic commit_pending,
    input logic abandon_pending,
    input logic [1:0] class_kind,
    input logic [INDEX_W-1:0] class_index,
    input logic class_empties,
    input logic class_write_ok,
    input logic [REORDER_SLOTS-1:0] slot_used
);

  localparam int IDLE_W = 32;
  localparam logic [BLOCK_W-1:0] BLOCK_LAST = '1;
  localparam logic [1:0] CLASS_RESTART = 2'd3;

  logic [IDLE_W-1:0] idle_cycles;
  logic [IDLE_W-1:0] window_cycles;
  logic spec_fire;
  logic head_first;
  logic head_last;
  logic restart_into_slot;

  // Count cycles since the last input beat
  always_ff @(posedge clk) begin
    if (!rst_n || s_axis_tvalid) begin
      idle_cycles <= '0;
    end else if (idle_cycles != '1) begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

  assign window_cycles = IDLE_W'(spectrum_period) * IDLE_W'(REORDER_DEPTH + 1);
  assign spec_fire = spec_valid && spec_ready;
  assign head_first = head[BLOCK_W-1:0] == '0;
  assign head_last = head[BLOCK_W-1:0] == BLOCK_LAST;
  assign restart_into_slot = class_kind == CLASS_RESTART && class_empties && class_write_ok &&
      slot_used[class_index[SLOT_W-1:0]];

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Restart by distance or by a run of stale packets
  restart_by_distance :
  cover property (events[int'(EV_RESYNC)] && !events[int'(EV_STALE)]);
  restart_by_stale_run :
  cover property (events[int'(EV_RESYNC)] && events[int'(EV_STALE)]);
  restart_completes_block :
  cover property (events[int'(EV_RESYNC)] && completing);
  restart_at_once :
  cover property (events[int'(EV_RESYNC)] && !completing);

  // Restart packet written into the slot that its restart empties
  restart_into_emptied_slot :
  cover property (commit_pending && restart_into_slot);
  restart_abandoned_in_emptied_slot :
  cover property (abandon_pending && restart_into_slot);

  // Start of a stream
  start_with_fills :
  cover property (spec_fire && spec_beat.restart && spec_beat.kind == SPEC_FILL);
  start_with_data :
  cover property (spec_fire && spec_beat.restart && spec_beat.kind == SPEC_GROUP);

  // Disable
  disable_completes_block :
  cover property ($past(rst_n) && $rose(stop_after));
  disable_at_boundary :
  cover property ($past(rst_n) && !enable && $fell(running) && !$past(stop_after));

  // Pacing clock during an input outage
  outage_paced_release :
  cover property (spectrum_period != '0 && spec_fire && spec_beat.kind == SPEC_FILL &&
                  idle_cycles > window_cycles);
  outage_unpaced_hold :
  cover property (running && spectrum_period == '0 && !s_axis_tvalid && idle_cycles == IDLE_W'(65536));

  // Swap point within the block ingest is releasing
  swap_before_enable :
  cover property ($changed(next_bank) && !running);
  swap_at_first_spectrum :
  cover property ($changed(next_bank) && running && head_first);
  swap_mid_block :
  cover property ($changed(next_bank) && running && !head_first && !head_last);
  swap_at_last_spectrum :
  cover property ($changed(next_bank) && running && head_last);
  swap_with_block_start :
  cover property ($changed(next_bank) && block_start);

endmodule

bind chl_ingest chl_ingest_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .enable(cfg.enable),
    .spectrum_period(cfg.spectrum_period),
    .s_axis_tvalid(s_axis_tvalid),
    .spec_valid(spec_out.valid),
    .spec_ready(spec_out.ready),
    .spec_beat(spec_out.beat),
    .next_bank(next_bank),
    .block_start(block_start),
    .events(events),
    .running(running),
    .completing(completing),
    .stop_after(stop_after),
    .head(head),
    .commit_pending(pkt.commit_pending),
    .abandon_pending(pkt.abandon_pending),
    .class_kind(cls.kind),
    .class_index(cls.index),
    .class_empties(cls.empties),
    .class_write_ok(cls.write_ok),
    .slot_used(slot_used)
);

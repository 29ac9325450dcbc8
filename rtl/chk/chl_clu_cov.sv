// Clustering cover points

module chl_clu_cov
  import chl_pkg::*;
#(
    localparam int QUEUE_W = $clog2(CAND_QUEUE_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EVENTS-1:0] events,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit,
    input logic cand_valid,
    input logic cand_ready,
    input cand_t cand,
    input logic [MAX_CLUSTERS-1:0] open_mask,
    input logic [MAX_CLUSTERS-1:0] parked_mask,
    input logic [MAX_CLUSTERS-1:0] free_mask,
    input logic [MAX_CLUSTERS-1:0] match,
    input logic [MAX_CLUSTERS-1:0] short_match,
    input logic take_hit,
    input logic close_step,
    input logic park,
    input logic push,
    input logic closing_carried,
    input logic closing_carried_flag,
    input logic [QUEUE_W:0] block_queued,
    input logic [2:0] state,
    input logic [MAX_CLUSTERS-1:0] keep_mask,
    input logic [QUEUE_W:0] keep_slot,
    input logic keep_write,
    input logic drop_write,
    input logic opens,
    input logic continues,
    input logic run_split,
    input logic narrow_break,
    input logic [MAX_CLUSTERS-1:0] changed_hot,
    input logic changed_opened,
    input logic changed_peak
);

  localparam logic [2:0] ST_KEEP = 3'd4;

  localparam logic [QUEUE_W:0] QUEUE_FULL = (QUEUE_W + 1)'(CAND_QUEUE_DEPTH);

  logic cand_fire;
  logic veto;

  assign cand_fire = cand_valid && cand_ready;
  assign veto = cand_fire && cand.flags[CAND_FLAG_VETO];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Carry across a block boundary
  cluster_carried :
  cover property (close_step && park);
  carried_cluster_reopened :
  cover property ($past(rst_n) && $fell(|parked_mask) && |open_mask);
  carried_cluster_closed :
  cover property (push && closing_carried);
  carried_queued_at_stream_start :
  cover property (push && closing_carried_flag && !closing_carried);
  carry_into_flushed_block :
  cover property (hit_valid && hit_ready && hit.flush && |parked_mask);
  carried_again :
  cover property (close_step && park && closing_carried);
  carried_record :
  cover property (cand_fire && !cand.flags[CAND_FLAG_VETO] && cand.flags[CAND_FLAG_CARRIED]);

  // Short list
  short_list_absorption :
  cover property (events[int'(EV_ABSORBED)]);
  short_list_entry_kept :
  cover property (keep_write);
  vetoed_cluster_listed :
  cover property (drop_write);
  short_list_entry_dropped :
  cover property (state == ST_KEEP && keep_mask != '0 && keep_slot == (QUEUE_W + 1)'(MAX_CLUSTERS));

  // Storm events besides opened clusters
  storm_event_run_split :
  cover property (take_hit && run_split && !narrow_break && !continues && !opens);
  storm_event_narrow_hit :
  cover property (take_hit && narrow_break && !run_split && !continues && !opens);
  storm_event_continued :
  cover property (take_hit && (run_split || narrow_break) && continues);

  // Hit after a hit that changed a cluster
  joins_cluster_just_joined :
  cover property (take_hit && (changed_hot & match) != '0 && !changed_opened && !changed_peak);
  joins_cluster_with_new_peak :
  cover property (take_hit && (changed_hot & match) != '0 && !changed_opened && changed_peak);
  joins_cluster_just_opened :
  cover property (take_hit && (changed_hot & match) != '0 && changed_opened);
  misses_cluster_just_changed :
  cover property (take_hit && changed_hot != '0 && (changed_hot & match) == '0);

  // Overflow causes
  all_slots_open :
  cover property (free_mask == '0);
  overflow_no_free_slot :
  cover property (take_hit && match == '0 && short_match == '0 && free_mask == '0);
  overflow_queue_full :
  cover property (close_step && !park && block_queued == QUEUE_FULL);

  // Veto records
  veto_storm :
  cover property (veto && cand.flags[CAND_FLAG_STORM] && !cand.flags[CAND_FLAG_OVERFLOW]);
  veto_overflow :
  cover property (veto && cand.flags[CAND_FLAG_OVERFLOW] && !cand.flags[CAND_FLAG_STORM]);
  veto_storm_and_overflow :
  cover property (veto && cand.flags[CAND_FLAG_STORM] && cand.flags[CAND_FLAG_OVERFLOW]);
  veto_with_fault :
  cover property (veto && cand.flags[CAND_FLAG_FAULT]);

  // Candidates with a memory fault
  record_with_fault :
  cover property (cand_fire && !cand.flags[CAND_FLAG_VETO] && cand.flags[CAND_FLAG_FAULT]);

endmodule

bind chl_clu chl_clu_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .events(events),
    .hit_valid(hit_in.valid),
    .hit_ready(hit_in.ready),
    .hit(hit_in.hit),
    .cand_valid(cand_out.valid),
    .cand_ready(cand_out.ready),
    .cand(cand_out.cand),
    .open_mask(clusters.open_mask),
    .parked_mask(clusters.parked_mask),
    .free_mask(u_slots.free_mask),
    .match(scan.match),
    .short_match(scan.short_match),
    .take_hit(take_hit),
    .close_step(close_step),
    .park(park),
    .push(u_close.push),
    .closing_carried(picked.carried),
    .closing_carried_flag(u_close.closing_cand.flags[chl_pkg::CAND_FLAG_CARRIED]),
    .block_queued(u_close.block_queued),
    .state(state),
    .keep_mask(u_close.keep_mask),
    .keep_slot(u_close.keep_slot),
    .keep_write(u_close.keep_write),
    .drop_write(u_close.drop_write),
    .opens(opens),
    .continues(continues),
    .run_split(u_storm.run_split),
    .narrow_break(u_storm.narrow_break),
    .changed_hot(u_match.changed_hot),
    .changed_opened(u_match.changed_opened),
    .changed_peak(u_match.changed_peak)
);

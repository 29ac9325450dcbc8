// Event and fault cover points

module chl_csr_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_EVENTS-1:0] events,
    input logic fill_tile,
    input logic [FAULT_W-1:0] faults,
    input logic swap_req,
    input logic swap_history,
    input logic swap_flush,
    input logic swap_busy,
    input logic swap_busy_status,
    input logic ctrl_action,
    input logic swap_bit,
    input logic clear_counters,
    input logic decode,
    input logic tbl_range_error,
    input logic tbl_busy_error,
    input logic ring_refused,
    input logic [NUM_TIERS-1:0] swap_tier_history,
    input logic [NUM_TIERS-1:0] swap_tier_flush,
    input logic tier_table_access,
    input logic [NUM_TIERS-1:0] tier_enable
);

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  default disable iff (!$sampled(
      rst_n
  ));

  // Header errors
  event_crc_error :
  cover property (events[int'(EV_CRC_ERROR)]);
  event_beam_error :
  cover property (events[int'(EV_BEAM_ERROR)]);
  event_range_error :
  cover property (events[int'(EV_RANGE_ERROR)]);
  event_length_error :
  cover property (events[int'(EV_LENGTH_ERROR)]);

  // Drop reasons and window outcomes
  event_duplicate :
  cover property (events[int'(EV_DUPLICATE)]);
  event_stale :
  cover property (events[int'(EV_STALE)]);
  event_overflow :
  cover property (events[int'(EV_OVERFLOW)]);
  event_incomplete :
  cover property (events[int'(EV_INCOMPLETE)]);
  event_missing :
  cover property (events[int'(EV_MISSING)]);
  event_resync :
  cover property (events[int'(EV_RESYNC)]);
  event_packets :
  cover property (events[int'(EV_PACKETS)]);

  // Normalizer
  event_saturated :
  cover property (events[int'(EV_SATURATED)]);
  event_clipped :
  cover property (events[int'(EV_CLIPPED)]);
  event_reseed :
  cover property (events[int'(EV_RESEED)]);
  event_kurtosis :
  cover property (events[int'(EV_KURTOSIS)]);
  event_kurtosis_tile :
  cover property (fill_tile);
  event_zero_dm :
  cover property (events[int'(EV_ZERO_DM)]);

  // Memory port
  event_rresp_error :
  cover property (events[int'(EV_RRESP_ERROR)]);
  event_bresp_error :
  cover property (events[int'(EV_BRESP_ERROR)]);
  event_timeout :
  cover property (events[int'(EV_TIMEOUT)]);
  event_stray :
  cover property (events[int'(EV_STRAY)]);

  // Search, clustering and output
  event_hits :
  cover property (events[int'(EV_HITS)]);
  event_absorbed :
  cover property (events[int'(EV_ABSORBED)]);
  event_veto :
  cover property (events[int'(EV_VETO)]);
  event_candidates :
  cover property (events[int'(EV_CANDIDATES)]);
  event_ring_full :
  cover property (events[int'(EV_RING_FULL)]);
  event_trigger_drop :
  cover property (events[int'(EV_TRIGGER_DROP)]);
  event_blocks :
  cover property (events[int'(EV_BLOCKS)]);
  event_table_clamp :
  cover property (events[int'(EV_TABLE_CLAMP)]);

  // Sticky faults
  fault_rresp :
  cover property (faults[FAULT_RRESP]);
  fault_bresp :
  cover property (faults[FAULT_BRESP]);
  fault_timeout :
  cover property (faults[FAULT_TIMEOUT]);
  fault_stray :
  cover property (faults[FAULT_STRAY]);
  fault_table :
  cover property (faults[FAULT_TABLE]);
  fault_quarantine :
  cover property (faults[FAULT_QUARANTINE]);

  // Swap requests by the tables written since the last swap
  swap_tables_only :
  cover property (swap_req && !swap_busy && !swap_history && !swap_flush);
  swap_with_flush :
  cover property (swap_req && !swap_busy && swap_flush);
  swap_with_history :
  cover property (swap_req && !swap_busy && swap_history);
  swap_while_busy :
  cover property (ctrl_action && swap_bit && swap_busy_status);

  // Register accesses refused or with side effects
  counters_cleared :
  cover property (clear_counters);
  table_out_of_range :
  cover property (decode && tbl_range_error);
  table_while_swapping :
  cover property (decode && tbl_busy_error);
  ring_register_while_running :
  cover property (decode && ring_refused);

  // Tier tables and notes
  tier_table_refused :
  cover property (decode && tier_table_access && tbl_range_error);
  swap_with_one_tier_history :
  cover property (swap_req && !swap_history && $onehot(swap_tier_history));
  swap_with_one_tier_flush :
  cover property (swap_req && !swap_flush && $onehot(swap_tier_flush));
  every_tier_enabled :
  cover property (tier_enable == '1);

endmodule

bind chl_csr chl_csr_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .events(events),
    .fill_tile(fill_tile),
    .faults(faults),
    .swap_req(swap_req),
    .swap_history(swap_history),
    .swap_flush(swap_flush),
    .swap_busy(swap_busy),
    .swap_busy_status(swap_busy_status),
    .ctrl_action(ctrl_write_q),
    .swap_bit(wdata_q[CTRL_SWAP]),
    .clear_counters(clear_counters),
    .decode(u_access.start),
    .tbl_range_error(u_access.tbl_range_error),
    .tbl_busy_error(u_access.tbl_busy_error),
    .ring_refused(u_access.ring_refused),
    .swap_tier_history(swap_tier_history),
    .swap_tier_flush(swap_tier_flush),
    .tier_table_access(u_access.tbl_data_hit && tbl_tier != '0),
    .tier_enable(cfg.tier_enable)
);

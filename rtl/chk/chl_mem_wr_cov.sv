// Write tracker cover points

module chl_mem_wr_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WR_SLOTS-1:0] late_slots,
    input logic timeout_event,
    input logic quarantine_event,
    input logic stray_event
);

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Timeout, refusal and stray response
  write_timeout :
  cover property (timeout_event);
  write_refused_all_quarantined :
  cover property (quarantine_event);
  write_stray :
  cover property (stray_event);

  // Quarantine of each ID, written out because covers in a generate loop share one count
  write_id_0_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[0]));
  write_id_1_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[1]));
  write_id_2_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[2]));
  write_id_3_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[3]));
  write_id_4_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[4]));
  write_id_5_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[5]));
  write_id_6_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[6]));
  write_id_7_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[7]));

endmodule

bind chl_mem_wr chl_mem_wr_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .late_slots(late_slots),
    .timeout_event(timeout_event),
    .quarantine_event(quarantine_event),
    .stray_event(stray_event)
);

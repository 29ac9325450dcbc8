// Read tracker cover points

module chl_mem_rd_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RD_SLOTS-1:0] late_slots,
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
  read_timeout :
  cover property (timeout_event);
  read_refused_all_quarantined :
  cover property (quarantine_event);
  read_stray :
  cover property (stray_event);

  // Quarantine of each ID, written out because covers in a generate loop share one count
  read_id_0_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[0]));
  read_id_1_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[1]));
  read_id_2_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[2]));
  read_id_3_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[3]));
  read_id_4_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[4]));
  read_id_5_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[5]));
  read_id_6_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[6]));
  read_id_7_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[7]));
  read_id_8_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[8]));
  read_id_9_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[9]));
  read_id_10_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[10]));
  read_id_11_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[11]));
  read_id_12_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[12]));
  read_id_13_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[13]));
  read_id_14_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[14]));
  read_id_15_quarantined :
  cover property ($past(rst_n) && $rose(late_slots[15]));

endmodule

bind chl_mem_rd chl_mem_rd_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .late_slots(late_slots),
    .timeout_event(timeout_event),
    .quarantine_event(quarantine_event),
    .stray_event(stray_event)
);

// Output cover points

module chl_out_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] irq_count,
    input logic [NUM_EVENTS-1:0] events,
    input logic cand_valid,
    input logic cand_ready,
    input logic ack_valid,
    input logic ack_error,
    input logic [RING_POS_W-1:0] write_index,
    input logic count_reached,
    input logic time_reached,
    input logic trig_full,
    input logic m_axis_trig_tvalid,
    input logic m_axis_trig_tready
);

  localparam int LONG_STALL = 16;

  logic trigger_stall;

  assign trigger_stall = m_axis_trig_tvalid && !m_axis_trig_tready;

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Candidate ring
  candidate_ring_wrap :
  cover property ($past(rst_n) && write_index == '0 && $past(write_index) != '0);
  candidate_ring_full :
  cover property (events[int'(EV_RING_FULL)]);
  candidate_write_failed :
  cover property (ack_valid && ack_error);
  candidate_input_stalled :
  cover property (cand_valid && !cand_ready);

  // Interrupt coalescing
  irq_each_record :
  cover property (count_reached && irq_count <= 8'd1);
  irq_by_count :
  cover property (count_reached && !time_reached && irq_count > 8'd1);
  irq_by_time :
  cover property (time_reached && !count_reached);

  // Trigger back-pressure
  trigger_stall_cycle :
  cover property (trigger_stall);
  trigger_stall_long :
  cover property (trigger_stall [* LONG_STALL]);
  trigger_fifo_full :
  cover property (trig_full);
  trigger_drop :
  cover property (events[int'(EV_TRIGGER_DROP)]);

endmodule

bind chl_out chl_out_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .irq_count(cfg.irq_count),
    .events(events),
    .cand_valid(cand_in.valid),
    .cand_ready(cand_in.ready),
    .ack_valid(cand_wr.ack_valid),
    .ack_error(cand_wr.ack_error),
    .write_index(write_index),
    .count_reached(count_reached),
    .time_reached(time_reached),
    .trig_full(trig_full),
    .m_axis_trig_tvalid(m_axis_trig_tvalid),
    .m_axis_trig_tready(m_axis_trig_tready)
);

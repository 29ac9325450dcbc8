// Candidate output checker

module chl_out_chk
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cand_valid,
    input logic cand_ready,
    input cand_t cand,
    input logic req_valid,
    input logic req_ready,
    input mem_req_t req,
    input logic data_valid,
    input logic data_ready,
    input logic [AXI_DATA_W-1:0] data,
    input logic ack_valid,
    input logic [TAG_W-1:0] ack_tag,
    input logic trig_valid,
    input logic trig_ready,
    input logic [AXIS_W-1:0] trig_data,
    input logic trig_last,
    input logic [31:0] sequence_number,
    input logic [RING_POS_W-1:0] write_index,
    input logic [WR_SLOTS-1:0] acked,
    input logic [$clog2(WR_SLOTS)-1:0] commit_ptr,
    input logic [$clog2(WR_SLOTS):0] flight_count,
    input logic [4:0] trig_count,
    input logic trig_push,
    input logic trig_pop,
    input logic commit
);

  localparam int FLIGHT_W = $clog2(WR_SLOTS);
  localparam int TRIG_DEPTH = 16;

  default clocking cb @(posedge clk);
  endclocking
  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  default disable iff (!$sampled(
      rst_n
  ));

  // Candidate stream from clustering
  cand_held :
  assert property (cand_valid && !cand_ready |=> cand_valid && $stable(cand));

  // Ring write request and data
  req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));

  data_held :
  assert property (data_valid && !data_ready |=> data_valid && $stable(data));

  req_shape :
  assert property (req_valid |-> req.ring == RING_CAND && req.stream == '0 && req.beats == 1);

  // Acknowledgements only for records in flight
  logic [FLIGHT_W-1:0] ack_distance;
  assign ack_distance = ack_tag[FLIGHT_W-1:0] - commit_ptr;

  ack_in_flight :
  assert property (ack_valid |-> (FLIGHT_W + 1)'(ack_distance) < flight_count &&
      !acked[ack_tag[FLIGHT_W-1:0]]);

  flight_bound :
  assert property (flight_count <= (FLIGHT_W + 1)'(WR_SLOTS));

  index_on_commit :
  assert property (!commit |=> $stable(write_index));

  // Sequence numbers
  sequence_step :
  assert property ((cand_valid && cand_ready) |=> sequence_number == $past(sequence_number) + 1);

  sequence_hold :
  assert property (!(cand_valid && cand_ready) |=> $stable(sequence_number));

  // Trigger stream
  trig_held :
  assert property (trig_valid && !trig_ready |=> trig_valid && $stable(
      trig_data
  ) && $stable(
      trig_last
  ));

  trig_no_overflow :
  assert property (trig_push |-> trig_count < 5'(TRIG_DEPTH));

  trig_no_underflow :
  assert property (trig_pop |-> trig_count != '0);

  trig_bound :
  assert property (trig_count <= 5'(TRIG_DEPTH));

  // Quiet outputs in reset
  trig_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !trig_valid);

endmodule

bind chl_out chl_out_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cand_valid(cand_in.valid),
    .cand_ready(cand_in.ready),
    .cand(cand_in.cand),
    .req_valid(cand_wr.req_valid),
    .req_ready(cand_wr.req_ready),
    .req(cand_wr.req),
    .data_valid(cand_wr.data_valid),
    .data_ready(cand_wr.data_ready),
    .data(cand_wr.data),
    .ack_valid(cand_wr.ack_valid),
    .ack_tag(cand_wr.ack_tag),
    .trig_valid(m_axis_trig_tvalid),
    .trig_ready(m_axis_trig_tready),
    .trig_data(m_axis_trig_tdata),
    .trig_last(m_axis_trig_tlast),
    .sequence_number(sequence_number),
    .write_index(write_index),
    .acked(acked),
    .commit_ptr(commit_ptr),
    .flight_count(flight_count),
    .trig_count(trig_count),
    .trig_push(trig_push),
    .trig_pop(trig_pop),
    .commit(commit)
);

// Boxcar search cover points

module chl_bxs_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dd_valid,
    input logic dd_ready,
    input dd_sample_t dd_sample,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit
);

  logic dd_fire;
  logic hit_fire;

  assign dd_fire  = dd_valid && dd_ready;
  assign hit_fire = hit_valid && hit_ready && hit.kind == HIT_HIT;

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  default disable iff (!$sampled(
      rst_n
  ));

  // Samples of a flushed or faulty block
  flushed_block_sample :
  cover property (dd_fire && dd_sample.flush && dd_sample.block_last);
  faulty_sample :
  cover property (dd_fire && dd_sample.fault);
  flagged_sample :
  cover property (dd_fire && dd_sample.flag);

  // Hits of every width

  hit_width_1 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(0));
  hit_width_2 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(1));
  hit_width_4 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(2));
  hit_width_8 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(3));
  hit_width_16 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(4));
  hit_width_32 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(5));
  hit_width_64 :
  cover property (hit_fire && hit.width_code == WIDTH_CODE_W'(6));

  // Hits in a flushed or faulty block
  hit_in_flushed_block :
  cover property (hit_fire && hit.flush);
  hit_with_fault :
  cover property (hit_fire && hit.fault);

endmodule

bind chl_bxs chl_bxs_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .dd_valid(dd_in.valid),
    .dd_ready(dd_in.ready),
    .dd_sample(dd_in.sample),
    .hit_valid(hit_out.valid),
    .hit_ready(hit_out.ready),
    .hit(hit_out.hit)
);

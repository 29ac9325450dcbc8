// Boxcar search cover points

module chl_bxs_cov
  import chl_pkg::*;
#(
    localparam int MU_W   = 27,
    localparam int STEP_W = MU_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic dd_valid,
    input logic dd_ready,
    input dd_sample_t dd_sample,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit,
    input logic state_write,
    input logic use_valid,
    input logic signed [MU_W-1:0] block_mu,
    input logic signed [STEP_W-1:0] mu_upper,
    input logic signed [STEP_W-1:0] mu_lower,
    input logic tier_start,
    input logic tier_fresh,
    input logic tier_resume,
    input logic tier_close,
    input logic tier_span_all,
    input logic acc_write,
    input logic marker_beside_lead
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

  // Block means held to their range, or on its edge
  mean_held_high :
  cover property (state_write && use_valid && STEP_W'(block_mu) > mu_upper);
  mean_held_low :
  cover property (state_write && use_valid && STEP_W'(block_mu) < mu_lower);
  mean_on_upper_edge :
  cover property (state_write && use_valid && STEP_W'(block_mu) == mu_upper);
  mean_on_lower_edge :
  cover property (state_write && use_valid && STEP_W'(block_mu) == mu_lower);

  // Hits in a flushed or faulty block
  hit_in_flushed_block :
  cover property (hit_fire && hit.flush);
  hit_with_fault :
  cover property (hit_fire && hit.fault);

  // Hits of every tier
  hit_tier_1 :
  cover property (hit_fire && hit.tier == TIER_W'(1));
  hit_tier_2 :
  cover property (hit_fire && hit.tier == TIER_W'(2));
  hit_tier_3 :
  cover property (hit_fire && hit.tier == TIER_W'(3));

  // Tier passes that start, resume and close super-blocks
  tier_pass_fresh_open :
  cover property (tier_start ##1 tier_fresh && !tier_resume && !tier_close);
  tier_pass_resumed :
  cover property (tier_start ##1 tier_resume);
  tier_pass_closing_after_resume :
  cover property (tier_start ##1 tier_resume && tier_close);
  tier_span_whole_pass :
  cover property (tier_start ##1 tier_span_all);
  tier_sums_written :
  cover property (acc_write);

  // A marker leaves beside a lead-in sample
  marker_beside_lead_in :
  cover property (marker_beside_lead);

endmodule

bind chl_bxs chl_bxs_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .dd_valid(dd_in.valid),
    .dd_ready(dd_in.ready),
    .dd_sample(dd_in.sample),
    .hit_valid(hit_out.valid),
    .hit_ready(hit_out.ready),
    .hit(hit_out.hit),
    .state_write(u_fin.pop),
    .use_valid(u_fin.head.use_valid),
    .block_mu(u_fin.block_mu),
    .mu_upper(u_fin.mu_upper),
    .mu_lower(u_fin.mu_lower),
    .tier_start(u_prep.pass_start && dd_in.sample.tier != '0),
    .tier_fresh(u_tier.pass_fresh),
    .tier_resume(u_tier.pass_resume),
    .tier_close(u_tier.pass_close),
    .tier_span_all(u_tier.pass_span_all && u_tier.pass_span_valid),
    .acc_write(acc_wr_en),
    .marker_beside_lead(lead_out && advance && (u_queue.marker_dm_end || u_queue.marker_block_end))
);

// Clustering tier cover points

module chl_clu_tier_cov
  import chl_pkg::*;
  import chl_clu_pkg::*;
#(
    localparam int CONTEXT_ADDR_W = $clog2(CONTEXT_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic cand_valid,
    input logic cand_ready,
    input cand_t cand,
    input logic block_start,
    input logic [TIER_W-1:0] pass_tier,
    input logic contiguous,
    input logic scan_hit,
    input logic take_hit,
    input logic close_step,
    input logic park,
    input close_e close_mode,
    input logic reopen_start,
    input logic [MAX_CLUSTERS-1:0] parked_mask,
    input logic load,
    input logic load_parked,
    input logic load_listed,
    input logic context_write,
    input logic [CONTEXT_ADDR_W-1:0] context_write_addr,
    input context_t context_write_data,
    input context_t context_read_data
);

  logic cand_fire;
  logic [TIER_W-1:0] cand_tier;
  logic veto;
  logic record;
  logic span_hit;
  logic [TIER_W-1:0] saved_tier;
  logic saved_content;
  logic dropped;
  logic enable_seen;
  logic [NUM_PASSES-1:0] since_reset;
  logic [NUM_PASSES-1:0] since_enable;

  assign cand_fire = cand_valid && cand_ready;
  assign cand_tier = cand.flags[CAND_FLAG_TIER+:TIER_W];
  assign veto = cand_fire && cand.flags[CAND_FLAG_VETO];
  assign record = cand_fire && !cand.flags[CAND_FLAG_VETO];
  assign span_hit = scan_hit && !take_hit;

  // Take the tier of a saved slot from its address
  assign saved_tier = context_write_addr[CONTEXT_ADDR_W-1-:TIER_W];
  assign saved_content = context_write && (context_write_data.parked || context_write_data.listed);

  // Note per tier whether reset or an enable rise came after its last pass started. The
  // context RAM has no reset, so a slot dropped before the tier's first pass after reset holds
  // whatever was there before, and is not counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen  <= 1'b0;
      since_reset  <= '1;
      since_enable <= '0;
    end else begin
      enable_seen <= enable;
      if (enable && !enable_seen) since_enable <= '1;
      if (block_start) begin
        since_reset[pass_tier]  <= 1'b0;
        since_enable[pass_tier] <= 1'b0;
      end
    end
  end

  // Find a slot that held a carried cluster or a short-list entry and is restored empty
  assign dropped = load && !since_reset[pass_tier] &&
      (context_read_data.parked || context_read_data.listed) && !load_parked && !load_listed;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Contexts saved with a carried cluster or a short-list entry
  context_saved_tier_1 :
  cover property (saved_content && saved_tier == TIER_W'(1));
  context_saved_tier_2 :
  cover property (saved_content && saved_tier == TIER_W'(2));
  context_saved_tier_3 :
  cover property (saved_content && saved_tier == TIER_W'(3));

  // Tier streams that continue from their saved context
  context_resumed_tier_1 :
  cover property (block_start && pass_tier == TIER_W'(1) && contiguous);
  context_resumed_tier_2 :
  cover property (block_start && pass_tier == TIER_W'(2) && contiguous);
  context_resumed_tier_3 :
  cover property (block_start && pass_tier == TIER_W'(3) && contiguous);

  // Contexts dropped as invalid or stale
  context_dropped_tier_1 :
  cover property (dropped && pass_tier == TIER_W'(1));
  context_dropped_tier_2 :
  cover property (dropped && pass_tier == TIER_W'(2));
  context_dropped_tier_3 :
  cover property (dropped && pass_tier == TIER_W'(3));
  context_dropped_after_enable_rise :
  cover property (dropped && since_enable[pass_tier]);
  context_dropped_stale_stamp :
  cover property (dropped && !since_enable[pass_tier]);

  // Carried clusters of tier passes
  cluster_carried_tier_1 :
  cover property (close_step && park && pass_tier == TIER_W'(1));
  cluster_carried_tier_2 :
  cover property (close_step && park && pass_tier == TIER_W'(2));
  cluster_carried_tier_3 :
  cover property (close_step && park && pass_tier == TIER_W'(3));
  tier_carried_reopened :
  cover property (reopen_start && pass_tier != '0 && parked_mask != '0);
  tier_carried_queued_at_start :
  cover property (close_step && close_mode == CLOSE_RESTART && pass_tier != '0);

  // Span hits of tier passes
  span_hit_tier_1 :
  cover property (span_hit && pass_tier == TIER_W'(1));
  span_hit_tier_2 :
  cover property (span_hit && pass_tier == TIER_W'(2));
  span_hit_tier_3 :
  cover property (span_hit && pass_tier == TIER_W'(3));

  // Tier records and vetoes
  record_tier_1 :
  cover property (record && cand_tier == TIER_W'(1));
  record_tier_2 :
  cover property (record && cand_tier == TIER_W'(2));
  record_tier_3 :
  cover property (record && cand_tier == TIER_W'(3));
  tier_veto_storm :
  cover property (veto && cand_tier != '0 && cand.flags[CAND_FLAG_STORM] &&
                  !cand.flags[CAND_FLAG_OVERFLOW]);
  tier_veto_overflow :
  cover property (veto && cand_tier != '0 && cand.flags[CAND_FLAG_OVERFLOW] &&
                  !cand.flags[CAND_FLAG_STORM]);

endmodule

bind chl_clu chl_clu_tier_cov u_tier_cov (
    .clk(clk),
    .rst_n(rst_n),
    .enable(cfg.enable),
    .cand_valid(cand_out.valid),
    .cand_ready(cand_out.ready),
    .cand(cand_out.cand),
    .block_start(u_storm.block_start),
    .pass_tier(u_storm.pass_tier),
    .contiguous(u_storm.contiguous),
    .scan_hit(u_storm.scan_hit),
    .take_hit(u_storm.take_hit),
    .close_step(u_close.close_step),
    .park(u_close.park),
    .close_mode(u_close.close_mode),
    .reopen_start(u_slots.reopen_start),
    .parked_mask(u_close.parked_mask),
    .load(u_slots.load),
    .load_parked(u_slots.load_parked),
    .load_listed(u_close.load_listed),
    .context_write(u_contexts.wr_en),
    .context_write_addr(u_contexts.wr_addr),
    .context_write_data(u_contexts.wr_data),
    .context_read_data(u_contexts.rd_data)
);

// Veto span checker of clustering

module chl_clu_span_chk
  import chl_pkg::*;
  import chl_clu_pkg::*;
#(
    localparam int WIDE_INDEX_W = INDEX_W + 2
) (
    input logic clk,
    input logic rst_n,
    input state_e state,
    input logic block_done,
    input logic storm,
    input logic [INDEX_W-1:0] current_index,
    input logic contiguous,
    input hit_t scanned,
    input logic scan_hit,
    input logic span_hit,
    input logic [BLOCK_HITS_W-1:0] block_events,
    input logic [NUM_EVENTS-1:0] events,
    input cluster_t clusters[MAX_CLUSTERS],
    input logic [MAX_CLUSTERS-1:0] open_mask,
    input logic [MAX_CLUSTERS-1:0] parked_mask,
    input entry_t short_list[MAX_CLUSTERS],
    input logic [MAX_CLUSTERS-1:0] short_valid,
    input logic release_block,
    input logic release_storm,
    input logic [INDEX_W-1:0] release_index
);

  logic signed [WIDE_INDEX_W-1:0] model_end[NUM_PASSES];
  logic [1:0] model_left[NUM_PASSES];
  logic [NUM_PASSES-1:0] model_absorbing;
  logic [NUM_PASSES-1:0] model_valid;
  logic [NUM_PASSES-1:0] model_from_base;
  logic model_previous_valid;
  logic [INDEX_W-1:0] model_previous;
  logic model_continues;
  logic [TIER_W-1:0] tier;
  logic signed [WIDE_INDEX_W-1:0] hit_first;
  logic rule_short;
  logic rule_span;
  logic [MAX_CLUSTERS*$bits(cluster_t)-1:0] cluster_bits;
  logic [MAX_CLUSTERS*$bits(entry_t)-1:0] short_bits;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Follow the span of each pass in absolute tier samples: a storm veto ends at the pass's last
  // sample, the next two passes of the same stream absorb, and trials with a short sweep absorb in
  // every later pass of it. A base storm veto sets every tier's span, which its own stream start
  // keeps in the same block. The base follows its stream by the block index, and a tier by the
  // design's own decision, which the testbench checks on the records.
  assign tier = scanned.tier;
  assign model_continues = tier == '0 ? model_previous_valid &&
      scanned.block_index == model_previous + INDEX_W'(BLOCK_SPECTRA) : contiguous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_left <= '{default: '0};
      model_absorbing <= '0;
      model_valid <= '0;
      model_from_base <= '0;
      model_previous_valid <= 1'b0;
    end else if (block_done) begin
      if (tier == '0) begin
        model_previous_valid <= 1'b1;
        model_previous <= current_index;
      end
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (storm && (TIER_W'(pass) == tier || tier == '0)) begin
          model_end[pass] <= WIDE_INDEX_W'(current_index >> pass) +
              WIDE_INDEX_W'((BLOCK_SPECTRA >> pass) - 1);
          model_left[pass] <= 2'd2;
          model_valid[pass] <= 1'b1;
          model_from_base[pass] <= TIER_W'(pass) != tier;
        end
      end
    end else if (state == ST_START) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (tier == '0 && !model_continues ||
            TIER_W'(pass) == tier && !model_continues && !model_from_base[pass]) begin
          model_valid[pass] <= 1'b0;
          model_left[pass] <= '0;
          model_absorbing[pass] <= 1'b0;
          model_from_base[pass] <= 1'b0;
        end else if (TIER_W'(pass) == tier) begin
          model_absorbing[pass] <= model_left[pass] != '0;
          if (model_left[pass] != '0) model_left[pass] <= model_left[pass] - 1'b1;
          model_from_base[pass] <= 1'b0;
        end else if (tier == '0) begin
          model_from_base[pass] <= 1'b0;
        end
      end
    end
  end

  // Find the first sample of the hit's boxcar, j - S(d) - w + 1
  assign hit_first = WIDE_INDEX_W'(current_index >> tier) + WIDE_INDEX_W'(scanned.time_offset) -
      WIDE_INDEX_W'(scanned.sweep) - (WIDE_INDEX_W'(1) << scanned.width_code) + WIDE_INDEX_W'(1);
  assign rule_short = scanned.sweep < SWEEP_W'(SPAN_SWEEP);
  assign rule_span = (model_absorbing[tier] || (model_valid[tier] && rule_short)) &&
      hit_first <= model_end[tier];

  span_follows_rule :
  assert property (scan_hit |-> span_hit == rule_span);

  span_only_absorbing :
  assert property (span_hit |-> model_absorbing[tier] || rule_short);

  // A span hit changes no cluster, no short-list entry and no event count
  for (genvar k = 0; k < MAX_CLUSTERS; k++) begin : g_bits
    assign cluster_bits[k*$bits(cluster_t)+:$bits(cluster_t)] = clusters[k];
    assign short_bits[k*$bits(entry_t)+:$bits(entry_t)] = short_list[k];
  end

  span_changes_no_cluster :
  assert property (span_hit |=> $stable(
      cluster_bits
  ) && $stable(
      open_mask
  ) && $stable(
      parked_mask
  ));

  span_changes_no_entry :
  assert property (span_hit |=> $stable(short_bits) && $stable(short_valid));

  span_counts_no_event :
  assert property (span_hit |=> $stable(
      block_events
  ) && !events[int'(EV_ABSORBED)] && !events[int'(EV_TIER1_ABSORBED)] &&
      !events[int'(EV_TIER2_ABSORBED)] && !events[int'(EV_TIER3_ABSORBED)]);

  span_counted :
  assert property (events[int'(EV_SPAN)] == $past(span_hit));

  // Every release names its block and its storm veto, in block order
  logic [INDEX_W-1:0] done_index[2];
  logic done_storm[2];
  logic done_write;
  logic done_read;
  logic [1:0] done_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_write <= 1'b0;
      done_read  <= 1'b0;
      done_level <= '0;
    end else begin
      if (block_done) begin
        done_index[done_write] <= current_index;
        done_storm[done_write] <= storm;
        done_write <= !done_write;
      end
      if (release_block) done_read <= !done_read;
      done_level <= done_level + 2'(block_done) - 2'(release_block);
    end
  end

  release_in_order :
  assert property (release_block |-> done_level != '0 && release_index == done_index[done_read] &&
                   release_storm == done_storm[done_read]);

  release_storm_with_release :
  assert property (release_storm |-> release_block);

endmodule

bind chl_clu chl_clu_span_chk u_span_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .block_done(block_done),
    .storm(storm),
    .current_index(current_index),
    .contiguous(contiguous),
    .scanned(scan.hit),
    .scan_hit(scan_hit),
    .span_hit(span_hit),
    .block_events(u_storm.block_events),
    .events(events),
    .clusters(clusters.cluster),
    .open_mask(clusters.open_mask),
    .parked_mask(clusters.parked_mask),
    .short_list(short_list.entry),
    .short_valid(short_list.valid),
    .release_block(release_block),
    .release_storm(release_storm),
    .release_index(release_index)
);

// Boxcar search tier periods and spans

module chl_bxs_tier
  import chl_pkg::*;
#(
    localparam int PART_W  = NUM_TIERS,
    localparam int LIMIT_W = SWEEP_W + 3
) (
    input logic clk,
    input logic rst_n,

    // Pass start, from the threshold read of the pass
    input logic pass_start,
    input logic [TIER_W-1:0] pass_tier,
    input logic [PART_W-1:0] pass_part,
    input logic base_restart,

    // Storm veto released by clustering
    input logic span_set,
    input logic [TIER_W-1:0] span_tier,

    // Rules of the tier pass that started last
    output logic pass_fresh,
    output logic pass_resume,
    output logic pass_close,
    output logic pass_span_valid,
    output logic pass_span_all,
    output logic [LIMIT_W-1:0] pass_span_limit
);

  localparam int GAP_W = 10;
  localparam int REACH_W = GAP_W + 1;
  localparam int BLOCK_SHIFT = BLOCK_W;

  logic base_start;
  logic tier_start;
  logic [NUM_TIERS-1:0] tier_sel;
  logic [NUM_TIERS-1:0] in_block;
  logic [NUM_TIERS-1:0] in_previous;
  logic [NUM_TIERS-1:0] fresh;
  logic [NUM_TIERS-1:0] span_valid;
  logic [GAP_W-1:0] span_gap[NUM_TIERS];
  logic [NUM_TIERS-1:0] span_hit;
  logic [PART_W-1:0] part_mask;
  logic [PART_W-1:0] part;
  logic stream_start;
  logic first_pass;
  logic last_pass;
  logic now_valid;
  logic [GAP_W-1:0] now_gap;
  logic signed [REACH_W:0] gap_wide;
  logic signed [REACH_W:0] part_wide;
  logic signed [REACH_W:0] reach;

  assign base_start = pass_start && pass_tier == '0;
  assign tier_start = pass_start && pass_tier != '0;

  // Select the tier of the pass, one bit per tier
  always_comb begin
    for (int k = 0; k < NUM_TIERS; k++) tier_sel[k] = pass_tier == TIER_W'(k + 1);
  end

  // A base storm veto sets every tier's span, a tier veto its own
  always_comb begin
    for (int k = 0; k < NUM_TIERS; k++) begin
      span_hit[k] = span_set && (span_tier == '0 || span_tier == TIER_W'(k + 1));
    end
  end

  // Place the pass within its super-block of 2^k blocks
  always_comb begin
    part_mask = '0;
    for (int k = 0; k < NUM_TIERS; k++) begin
      if (tier_sel[k]) part_mask = PART_W'((1 << (k + 1)) - 1);
    end
    part = pass_part & part_mask;
  end

  assign first_pass = part == '0;
  assign last_pass  = part == part_mask;

  // Note the tiers of each block. A tier continues its stream when it had a pass in the block
  // before and the base stream went on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_block <= '0;
      in_previous <= '0;
    end else if (base_start) begin
      in_block <= '0;
      in_previous <= base_restart ? '0 : in_block;
    end else if (tier_start) begin
      in_block <= in_block | tier_sel;
    end
  end

  assign stream_start = (in_previous & tier_sel) == '0;

  // Statistics in use stay invalid from a stream start to the end of its super-block
  always_ff @(posedge clk) begin
    if (!rst_n) fresh <= '0;
    else if (tier_start) begin
      for (int k = 0; k < NUM_TIERS; k++) begin
        if (tier_sel[k] && stream_start) fresh[k] <= 1'b1;
        else if (tier_sel[k] && first_pass) fresh[k] <= 1'b0;
      end
    end
  end

  // Count the base blocks since each tier's span was set, saturating. A release in the cycle of
  // a base start belongs to the block before it. A base stream start clears every span, and a
  // tier's own stream start clears a span set before its block.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_valid <= '0;
      for (int k = 0; k < NUM_TIERS; k++) span_gap[k] <= '0;
    end else begin
      for (int k = 0; k < NUM_TIERS; k++) begin
        if (base_start && base_restart) begin
          span_valid[k] <= 1'b0;
        end else if (span_hit[k]) begin
          span_valid[k] <= 1'b1;
          span_gap[k]   <= GAP_W'(base_start);
        end else if (tier_start && tier_sel[k] && stream_start && span_gap[k] != '0) begin
          span_valid[k] <= 1'b0;
        end else if (base_start && span_valid[k] && span_gap[k] != '1) begin
          span_gap[k] <= span_gap[k] + 1'b1;
        end
      end
    end
  end

  // Take the span of the pass, a release in its start cycle included
  always_comb begin
    now_valid = 1'b0;
    now_gap   = '0;
    for (int k = 0; k < NUM_TIERS; k++) begin
      if (tier_sel[k]) begin
        now_valid = span_hit[k] || (span_valid[k] && !(stream_start && span_gap[k] != '0));
        now_gap   = span_hit[k] ? '0 : span_gap[k];
      end
    end
  end

  // A super-block that starts gap - part blocks after the vetoed block reaches its last tier
  // sample when S(d) > L (gap - part - 1), with L = 256 / D tier samples per block
  assign gap_wide = (REACH_W + 1)'(now_gap);
  assign part_wide = (REACH_W + 1)'(part);
  assign reach = gap_wide - part_wide - (REACH_W + 1)'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_fresh <= 1'b0;
      pass_resume <= 1'b0;
      pass_close <= 1'b1;
      pass_span_valid <= 1'b0;
      pass_span_all <= 1'b0;
      pass_span_limit <= '0;
    end else if (tier_start) begin
      pass_fresh <= stream_start || (|(fresh & tier_sel) && !first_pass);
      pass_resume <= !stream_start && !first_pass;
      pass_close <= last_pass;
      pass_span_valid <= now_valid;
      pass_span_all <= reach < 0;
      pass_span_limit <= '0;
      for (int k = 0; k < NUM_TIERS; k++) begin
        if (tier_sel[k]) begin
          pass_span_limit <= LIMIT_W'(reach[REACH_W-1:0]) << (BLOCK_SHIFT - k - 1);
        end
      end
    end
  end

endmodule

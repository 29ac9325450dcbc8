// Normalizer cover points

module chl_norm_cov
  import chl_pkg::*;
#(
    parameter int LANES  = 2,
    parameter int WARM_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alpha_shift,
    input logic [LANES-1:0] counted,
    input logic [WARM_W-1:0] warm[LANES],
    input logic fill_tile
);

  localparam logic [WARM_W-1:0] WARM_FULL = WARM_W'(64);
  localparam int STEP_LIMIT = 12;

  int step_limit;
  logic [LANES-1:0] step_follows_count;
  logic [LANES-1:0] step_at_alpha;
  logic [LANES-1:0] warm_up_ending;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Take the bit length of each warm-up count against the settled step shift
  assign step_limit = (int'(alpha_shift) > STEP_LIMIT) ? STEP_LIMIT : int'(alpha_shift);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int   warm_length;
      logic warming;
      warm_length = $clog2(int'(warm[lane]) + 1);
      warming = counted[lane] && warm[lane] < WARM_FULL;
      step_follows_count[lane] = warming && warm_length < step_limit;
      step_at_alpha[lane] = warming && warm_length >= step_limit;
      warm_up_ending[lane] = counted[lane] && warm[lane] == WARM_FULL - 1'b1;
    end
  end

  // Warm-up in either lane
  warm_up_step_follows_count :
  cover property (step_follows_count != '0);
  warm_up_step_at_alpha :
  cover property (step_at_alpha != '0);
  warm_up_done :
  cover property (warm_up_ending != '0);

  // Tile of fills without a pass
  fill_tile_without_pass :
  cover property (fill_tile);

endmodule

bind chl_norm chl_norm_cov #(
    .LANES (LANES),
    .WARM_W(WARM_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .alpha_shift(cfg.norm_alpha_shift),
    .counted({g_lane[1].u_lane.carry[4].counted, g_lane[0].u_lane.carry[4].counted}),
    .warm('{g_lane[0].u_lane.carry[4].warm, g_lane[1].u_lane.carry[4].warm}),
    .fill_tile(fill_tile)
);

// Normalizer cover points

module chl_norm_cov
  import chl_pkg::*;
#(
    parameter int WARM_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alpha_shift,
    input logic counted,
    input logic [WARM_W-1:0] warm
);

  localparam logic [WARM_W-1:0] WARM_FULL = WARM_W'(64);
  localparam int STEP_LIMIT = 12;

  int   warm_length;
  int   step_limit;
  logic warming;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  // Take the bit length of the warm-up count and the settled step shift
  assign warm_length = $clog2(int'(warm) + 1);
  assign step_limit = (int'(alpha_shift) > STEP_LIMIT) ? STEP_LIMIT : int'(alpha_shift);
  assign warming = counted && warm < WARM_FULL;

  // Warm-up
  warm_up_step_follows_count :
  cover property (warming && warm_length < step_limit);
  warm_up_step_at_alpha :
  cover property (warming && warm_length >= step_limit);
  warm_up_done :
  cover property (counted && warm == WARM_FULL - 1'b1);

endmodule

bind chl_norm_lane chl_norm_cov #(
    .WARM_W(WARM_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .alpha_shift(alpha_shift),
    .counted(carry[4].counted),
    .warm(carry[4].warm)
);

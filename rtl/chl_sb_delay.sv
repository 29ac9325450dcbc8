// Subband delay multiplier

module chl_sb_delay
  import chl_pkg::*;
(
    input logic clk,
    input logic [FACTOR_W-1:0] factor,
    input logic [FACTOR_W-1:0] dm,
    output logic [FACTOR_W-1:0] delay
);

  localparam int HALF_W = FACTOR_W / 2;
  localparam int PARTIAL_W = FACTOR_W + HALF_W;
  localparam int PRODUCT_W = 2 * FACTOR_W;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (DELAY_FRAC - 1);

  logic [PARTIAL_W-1:0] partial_high;
  logic [PARTIAL_W-1:0] partial_low;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits of the rounded product are dropped.
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the product into two partials
  always_ff @(posedge clk) begin
    partial_high <= factor * dm[FACTOR_W-1:HALF_W];
    partial_low  <= factor * dm[HALF_W-1:0];
  end

  // Round half up and drop the fraction
  assign product = (PRODUCT_W'(partial_high) << HALF_W) + PRODUCT_W'(partial_low) + ROUND_HALF;

  always_ff @(posedge clk) begin
    delay <= product[PRODUCT_W-1:DELAY_FRAC];
  end

endmodule

// Two-stage multiplier

module chl_bxs_mul #(
    parameter  int A_W = 16,
    parameter  int B_W = 16,
    localparam int P_W = A_W + B_W
) (
    input logic clk,
    input logic enable,
    input logic [A_W-1:0] a,
    input logic [B_W-1:0] b,
    output logic [P_W-1:0] product
);

  localparam int LOW_W = B_W / 2;
  localparam int HIGH_W = B_W - LOW_W;

  logic [ A_W+LOW_W-1:0] low_part;
  logic [A_W+HIGH_W-1:0] high_part;

  // Form the two half products
  always_ff @(posedge clk) begin
    if (enable) begin
      low_part  <= (A_W + LOW_W)'(a) * (A_W + LOW_W)'(b[LOW_W-1:0]);
      high_part <= (A_W + HIGH_W)'(a) * (A_W + HIGH_W)'(b[B_W-1:LOW_W]);
    end
  end

  // Add them
  always_ff @(posedge clk) begin
    if (enable) product <= {high_part, LOW_W'(0)} + P_W'(low_part);
  end

endmodule

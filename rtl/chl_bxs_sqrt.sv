// Pipelined integer square root

module chl_bxs_sqrt #(
    parameter  int ROOT_W = 26,
    localparam int RAD_W  = 2 * ROOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [RAD_W-1:0] radicand,
    output logic out_valid,
    output logic [ROOT_W-1:0] root
);

  localparam int REM_W = ROOT_W + 2;

  logic [ROOT_W:0] valid;
  logic [REM_W-1:0] remainder[ROOT_W+1];
  logic [ROOT_W-1:0] partial_root[ROOT_W+1];
  logic [RAD_W-1:0] pending[ROOT_W+1];

  // Register the input
  always_ff @(posedge clk) begin
    if (!rst_n) valid[0] <= 1'b0;
    else valid[0] <= in_valid;
  end

  always_ff @(posedge clk) begin
    remainder[0] <= '0;
    partial_root[0] <= '0;
    pending[0] <= radicand;
  end

  // Retire one root bit per stage from two radicand bits
  for (genvar stage = 0; stage < ROOT_W; stage++) begin : g_stage
    logic [REM_W:0] widened;
    logic [REM_W:0] subtrahend;
    logic fits;

    assign widened = {remainder[stage][REM_W-2:0], pending[stage][RAD_W-1-:2]};
    assign subtrahend = (REM_W + 1)'({partial_root[stage], 2'b01});
    assign fits = widened >= subtrahend;

    always_ff @(posedge clk) begin
      if (!rst_n) valid[stage+1] <= 1'b0;
      else valid[stage+1] <= valid[stage];
    end

    always_ff @(posedge clk) begin
      remainder[stage+1] <= fits ? REM_W'(widened - subtrahend) : REM_W'(widened);
      partial_root[stage+1] <= {partial_root[stage][ROOT_W-2:0], fits};
      pending[stage+1] <= {pending[stage][RAD_W-3:0], 2'b00};
    end
  end

  assign out_valid = valid[ROOT_W];
  assign root = partial_root[ROOT_W];

endmodule

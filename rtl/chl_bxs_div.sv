// Pipelined restoring divider

module chl_bxs_div #(
    parameter int NUM_W = 55,
    parameter int DEN_W = 29,
    parameter int QUO_W = 39,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic in_valid,
    input logic [NUM_W-1:0] numerator,
    input logic [DEN_W-1:0] denominator,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    output logic [QUO_W-1:0] quotient,
    output logic [TAG_W-1:0] out_tag
);

  localparam int HEAD_W = NUM_W - QUO_W;

  logic [QUO_W:0] valid;
  logic [DEN_W-1:0] remainder[QUO_W+1];
  logic [QUO_W-1:0] bits[QUO_W+1];
  logic [DEN_W-1:0] divisor[QUO_W+1];
  logic [TAG_W-1:0] tag[QUO_W+1];

  // Load the head of the numerator as the first remainder
  always_ff @(posedge clk) begin
    if (!rst_n) valid[0] <= 1'b0;
    else if (enable) valid[0] <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      remainder[0] <= DEN_W'(numerator[NUM_W-1:QUO_W]);
      bits[0] <= numerator[QUO_W-1:0];
      divisor[0] <= denominator;
      tag[0] <= in_tag;
    end
  end

  // Retire one quotient bit per stage
  for (genvar stage = 0; stage < QUO_W; stage++) begin : g_stage
    logic [DEN_W:0] partial;
    logic [DEN_W:0] trial;
    logic fits;

    assign partial = {remainder[stage], bits[stage][QUO_W-1]};
    // The partial remainder stays below twice the divisor, so the top bit of the trial is its sign
    assign trial = partial - {1'b0, divisor[stage]};
    assign fits = !trial[DEN_W];

    always_ff @(posedge clk) begin
      if (!rst_n) valid[stage+1] <= 1'b0;
      else if (enable) valid[stage+1] <= valid[stage];
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        remainder[stage+1] <= fits ? trial[DEN_W-1:0] : partial[DEN_W-1:0];
        bits[stage+1] <= {bits[stage][QUO_W-2:0], fits};
        divisor[stage+1] <= divisor[stage];
        tag[stage+1] <= tag[stage];
      end
    end
  end

  assign out_valid = valid[QUO_W];
  assign quotient  = bits[QUO_W];
  assign out_tag   = tag[QUO_W];

  // The numerator head must already be below the divisor
  if (HEAD_W > DEN_W) begin : g_bad_width
    $error("chl_bxs_div: numerator head wider than the divisor");
  end

endmodule

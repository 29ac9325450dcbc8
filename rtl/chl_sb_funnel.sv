// Two-stage funnel shifter

module chl_sb_funnel #(
    parameter int LANES = 64,
    parameter int SAMPLE_W = 8,
    localparam int SHIFT_W = $clog2(LANES)
) (
    input logic clk,
    input logic [2*LANES*SAMPLE_W-1:0] words,
    input logic [SHIFT_W-1:0] shift,
    output logic [LANES*SAMPLE_W-1:0] window
);

  localparam int FINE_W = 3;
  localparam int FINE_STEPS = 1 << FINE_W;
  localparam int WIDE_SAMPLES = LANES + FINE_STEPS;
  localparam int WIDE_W = WIDE_SAMPLES * SAMPLE_W;

  logic [WIDE_W-1:0] coarse;
  logic [FINE_W-1:0] fine_shift;

  // Select whole groups of eight samples
  always_ff @(posedge clk) begin
    coarse <= words[shift[SHIFT_W-1:FINE_W]*FINE_STEPS*SAMPLE_W+:WIDE_W];
    fine_shift <= shift[FINE_W-1:0];
  end

  // Select the remaining samples
  always_ff @(posedge clk) begin
    window <= coarse[fine_shift*SAMPLE_W+:LANES*SAMPLE_W];
  end

endmodule

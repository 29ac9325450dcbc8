// Stage-2 top-delay clamp, as written and with its compare widened

module sb2_clamp_props
  import chl_pkg::*;
(
    input logic [FACTOR_W-1:0] top_raw
);

  localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1);

  logic [DELAY_BITS-1:0] written;
  logic [DELAY_BITS-1:0] widened;

  // The loader's clamp of the raw top delay, and the same with >= (mutant m043)
  assign written = top_raw > FACTOR_W'(DELAY2_MAX) ? DELAY_BITS'(DELAY2_MAX) :
      top_raw[DELAY_BITS-1:0];
  assign widened = top_raw >= FACTOR_W'(DELAY2_MAX) ? DELAY_BITS'(DELAY2_MAX) :
      top_raw[DELAY_BITS-1:0];

  always_comb begin
    same_clamp : assert (written == widened);
  end

endmodule

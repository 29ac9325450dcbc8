// Stage-2 masked-spectra window

module chl_sb2_window
  import chl_pkg::*;
#(
    // Count the first word below the window start and take it off the base count, rather than
    // count it above the start and add it
    parameter bit COUNT_BELOW = 1'b0,
    // Zero the words of blocks that lie outside the run of consecutive blocks
    parameter bit CHECK_LIVE = 1'b1,
    parameter int LEAVING_W = BLOCK_SPECTRA,
    localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1),
    localparam int COUNT_W = DELAY_BITS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0] mask_frac,
    input logic trial_start,
    input logic [DELAY_BITS-1:0] trial_delay,
    input logic [BLOCK_W-1:0] trial_offset,
    /* verilator lint_off UNUSEDSIGNAL */
    // Not read without the live check
    input logic trial_first_live,
    input logic trial_second_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [4:1] setup_valid,
    input logic [BLOCK_SPECTRA-1:0] ring_rdata,
    input logic [COUNT_W-1:0] setup_base,
    input logic [BLOCK_SPECTRA-1:0] entering,
    input logic sample_valid,
    input logic sample_advance,
    input logic [BLOCK_W-1:0] sample_time,
    output logic sample_masked
);

  localparam int SPAN_W = DELAY_BITS + 1;
  localparam int FRAC_W = 8;
  localparam int NIBBLE_W = FRAC_W / 2;
  localparam int THRESHOLD_W = SPAN_W + FRAC_W;
  localparam int PIECE_BITS = 16;
  localparam int PIECES = BLOCK_SPECTRA / PIECE_BITS;
  localparam int PIECE_COUNT_W = $clog2(PIECE_BITS + 1);
  localparam int PIECE_SUM_W = $clog2(BLOCK_SPECTRA + 1);

  // Trial set-up, indexed by cycles after the trial start
  logic [FRAC_W-1:0] frac_1;
  logic [SPAN_W-1:0] span_1;
  logic [BLOCK_W-1:0] offset[1:4];
  /* verilator lint_off UNUSEDSIGNAL */
  // The early stages are not read without the live check.
  logic [4:1] first_live;
  logic [4:1] second_live;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [THRESHOLD_W-1:0] partial_high;
  logic [THRESHOLD_W-1:0] partial_low;
  logic [THRESHOLD_W-1:0] setup_threshold;
  logic [BLOCK_SPECTRA-1:0] first_q;
  logic [BLOCK_SPECTRA-1:0] second_q;
  logic [PIECE_COUNT_W-1:0] piece_count[PIECES];
  logic [PIECE_SUM_W-1:0] piece_sum;

  // Next trial, and the trial being counted
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only.
  logic next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] next_count;
  logic [THRESHOLD_W-1:0] next_threshold;
  logic [LEAVING_W-1:0] next_leaving;
  logic [COUNT_W-1:0] window_count;
  logic [THRESHOLD_W-1:0] window_threshold;
  logic [BLOCK_SPECTRA-1:0] leaving;

  // Take the trial and carry its offset along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_valid <= '0;
    end else begin
      setup_valid <= {setup_valid[3:1], trial_start};
    end

    if (trial_start) begin
      span_1 <= SPAN_W'(trial_delay) + 1'b1;
      frac_1 <= mask_frac;
      offset[1] <= trial_offset;
    end
    for (int k = 2; k <= 4; k++) offset[k] <= offset[k-1];
  end

  // Carry the live blocks of the trial along
  if (CHECK_LIVE) begin : g_live
    always_ff @(posedge clk) begin
      if (trial_start) begin
        first_live[1]  <= trial_first_live;
        second_live[1] <= trial_second_live;
      end
      first_live[4:2]  <= first_live[3:1];
      second_live[4:2] <= second_live[3:1];
    end
  end else begin : g_all_live
    assign first_live  = '1;
    assign second_live = '1;
  end

  // Scale the span by the fraction in two steps
  always_ff @(posedge clk) begin
    partial_high <= THRESHOLD_W'(span_1 * frac_1[FRAC_W-1:NIBBLE_W]);
    partial_low <= THRESHOLD_W'(span_1 * frac_1[NIBBLE_W-1:0]);
    setup_threshold <= (partial_high << NIBBLE_W) + partial_low;
  end

  // Register the two words as they return
  always_ff @(posedge clk) begin
    if (setup_valid[2]) first_q <= ring_rdata;
    if (setup_valid[3]) second_q <= ring_rdata;
  end

  // Count the first word on one side of the window start
  always_ff @(posedge clk) begin
    logic [BLOCK_SPECTRA-1:0] below;
    logic [BLOCK_SPECTRA-1:0] counted;
    below   = {BLOCK_SPECTRA{1'b1}} >> (BLOCK_W'(BLOCK_SPECTRA - 1) - offset[3]);
    counted = first_q & (COUNT_BELOW ? below : ~below);
    if (!first_live[3]) counted = '0;
    for (int piece = 0; piece < PIECES; piece++) begin
      piece_count[piece] <= PIECE_COUNT_W'($countones(counted[piece*PIECE_BITS+:PIECE_BITS]));
    end
  end

  always_comb begin
    piece_sum = '0;
    for (int piece = 0; piece < PIECES; piece++) piece_sum += PIECE_SUM_W'(piece_count[piece]);
  end

  // Hand the first window count to the next trial
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (setup_valid[4]) begin
      next_valid <= 1'b1;
    end else if (sample_valid && sample_advance && sample_time == '0) begin
      next_valid <= 1'b0;
    end
  end

  // Align the leaving spectra to the trial
  always_ff @(posedge clk) begin
    logic [BLOCK_SPECTRA-1:0] first;
    logic [BLOCK_SPECTRA-1:0] second;
    first  = first_live[4] ? first_q : '0;
    second = second_live[4] ? second_q : '0;
    if (setup_valid[4]) begin
      if (COUNT_BELOW) next_count <= setup_base - COUNT_W'(piece_sum);
      else next_count <= setup_base + COUNT_W'(piece_sum);
      next_threshold <= setup_threshold;
      next_leaving   <= LEAVING_W'({second, first} >> offset[4]);
    end
  end

  // Slide the window by one spectrum per sample
  always_ff @(posedge clk) begin
    if (sample_valid && sample_advance) begin
      if (sample_time == '0) begin
        window_count <= next_count;
        window_threshold <= next_threshold;
        leaving <= BLOCK_SPECTRA'(next_leaving);
      end else begin
        window_count <= window_count + COUNT_W'(entering[sample_time]) -
            COUNT_W'(leaving[sample_time]);
      end
    end
  end

  assign sample_masked = {window_count, BLOCK_W'(0)} > (COUNT_W + BLOCK_W)'(window_threshold);

endmodule

// Stage-2 masked-spectra fraction

module chl_sb2_mask
  import chl_pkg::*;
#(
    localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1),
    localparam int DEPTH_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic block_start,
    input logic [INDEX_W-1:0] block_index,
    input logic [DEPTH_W-1:0] history_blocks,
    input logic [BLOCK_SPECTRA-1:0] spectrum_mask,
    input logic [7:0] mask_frac,
    input logic trial_start,
    input logic [DELAY_BITS-1:0] trial_delay,
    input logic sample_valid,
    input logic sample_advance,
    input logic [BLOCK_W-1:0] sample_time,
    output logic sample_masked
);

  // Blocks reached by the longest window, and the ring that holds them
  localparam int REACH_BLOCKS = (DELAY2_MAX + BLOCK_SPECTRA) / BLOCK_SPECTRA;
  localparam int RING_BLOCKS = REACH_BLOCKS + 1;
  localparam int POS_W = DEPTH_W;
  localparam int SPAN_W = DELAY_BITS + 1;
  localparam int COUNT_W = SPAN_W;
  // Cumulative counts wrap. Only differences across at most REACH_BLOCKS blocks are used.
  localparam int CUMULATIVE_W = 16;
  localparam int FRAC_W = 8;
  localparam int NIBBLE_W = FRAC_W / 2;
  localparam int THRESHOLD_W = SPAN_W + FRAC_W;
  localparam int PIECE_BITS = 16;
  localparam int PIECES = BLOCK_SPECTRA / PIECE_BITS;
  localparam int PIECE_W = $clog2(PIECES);
  localparam int PIECE_COUNT_W = $clog2(PIECE_BITS + 1);
  localparam int ABOVE_W = $clog2(BLOCK_SPECTRA + 1);
  localparam logic [DEPTH_W-1:0] REACH = DEPTH_W'(REACH_BLOCKS);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(RING_BLOCKS - 1);
  localparam logic [SPAN_W-1:0] BACK_ROUND = SPAN_W'(BLOCK_SPECTRA);

  // Stream continuity
  logic [INDEX_W-1:0] last_index;
  logic last_seen;
  logic [DEPTH_W-1:0] run_blocks;
  logic [DEPTH_W-1:0] depth;
  logic block_write;

  // Ring of block masks and cumulative counts
  logic [POS_W-1:0] ring_pos;
  logic [CUMULATIVE_W-1:0] cumulative[RING_BLOCKS];
  logic [CUMULATIVE_W-1:0] cumulative_padded[2**POS_W];
  logic [CUMULATIVE_W-1:0] count_before;
  logic [CUMULATIVE_W-1:0] count_after;
  logic counting;
  logic [PIECE_W-1:0] count_piece;
  logic ring_read;
  logic [POS_W-1:0] ring_addr;
  logic [BLOCK_SPECTRA-1:0] ring_rdata;

  // Trial setup pipeline, indexed by cycles after the trial start
  logic [4:1] setup_valid;
  logic [FRAC_W-1:0] frac_1;
  logic [SPAN_W-1:0] span_1;
  logic [BLOCK_W-1:0] offset[1:4];
  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] second_pos;
  logic [POS_W-1:0] cumulative_pos;
  logic first_live[1:4];
  logic second_live[1:4];
  logic [THRESHOLD_W-1:0] partial_high;
  logic [THRESHOLD_W-1:0] partial_low;
  logic [THRESHOLD_W-1:0] setup_threshold;
  logic [CUMULATIVE_W-1:0] setup_cumulative;
  logic [COUNT_W-1:0] setup_base[3:4];
  logic [BLOCK_SPECTRA-1:0] first_q;
  logic [BLOCK_SPECTRA-1:0] second_q;
  logic [PIECE_COUNT_W-1:0] piece_count[PIECES];
  logic [ABOVE_W-1:0] above_count;

  // Next trial, and the trial being counted
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only.
  logic next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] next_count;
  logic [THRESHOLD_W-1:0] next_threshold;
  logic [BLOCK_SPECTRA-1:0] next_leaving;
  logic [COUNT_W-1:0] window_count;
  logic [THRESHOLD_W-1:0] window_threshold;
  logic [BLOCK_SPECTRA-1:0] leaving;

  function automatic logic [POS_W-1:0] ring_back(logic [POS_W-1:0] pos, logic [DEPTH_W-1:0] back);
    logic signed [POS_W+1:0] diff;
    diff = $signed({2'b0, pos}) - $signed({2'b0, back});
    if (diff < 0) diff = diff + (POS_W + 2)'(RING_BLOCKS);
    return POS_W'(diff);
  endfunction

  // Test total == left + right without a carry chain. The carry out of each bit follows from
  // that bit alone once the sum is assumed, and must match the carry that the next bit needs.
  function automatic logic is_sum(input logic [INDEX_W-1:0] total, input logic [INDEX_W-1:0] left,
                                  input logic [INDEX_W-1:0] right);
    logic [INDEX_W-2:0] carry_out;
    carry_out = (left[INDEX_W-2:0] & right[INDEX_W-2:0]) |
        ((left[INDEX_W-2:0] | right[INDEX_W-2:0]) & ~total[INDEX_W-2:0]);
    return (total ^ left ^ right) == {carry_out, 1'b0};
  endfunction

  // Follow the run of consecutive blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_index <= '0;
      last_seen <= 1'b0;
      run_blocks <= '0;
      ring_pos <= '0;
      block_write <= 1'b0;
      depth <= '0;
    end else begin
      block_write <= block_start;
      if (block_start) begin
        last_index <= block_index;
        last_seen  <= 1'b1;
        ring_pos   <= ring_pos == LAST_POS ? '0 : ring_pos + 1'b1;
        if (last_seen && is_sum(block_index, last_index, INDEX_W'(BLOCK_SPECTRA))) begin
          if (run_blocks != REACH) run_blocks <= run_blocks + 1'b1;
        end else begin
          run_blocks <= '0;
        end
      end
      if (block_write) depth <= history_blocks < run_blocks ? history_blocks : run_blocks;
    end
  end

  // Store the block mask at its ring position, and read the two blocks of a trial in turn
  assign ring_read = setup_valid[1] || setup_valid[2];
  assign ring_addr = block_write ? ring_pos : setup_valid[1] ? first_pos : second_pos;

  chl_ram_1p #(
      .DEPTH(RING_BLOCKS),
      .WIDTH(BLOCK_SPECTRA)
  ) u_ring (
      .clk(clk),
      .en(block_write || ring_read),
      .we(block_write),
      .addr(ring_addr),
      .wdata(spectrum_mask),
      .rdata(ring_rdata)
  );

  // Count the masked spectra before each block, sixteen at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_before <= '0;
      count_after <= '0;
      counting <= 1'b0;
      count_piece <= '0;
    end else begin
      if (block_write) begin
        count_before <= count_after;
        counting <= 1'b1;
        count_piece <= '0;
      end else if (counting) begin
        count_after <= count_after + CUMULATIVE_W'($countones(
            spectrum_mask[count_piece*PIECE_BITS+:PIECE_BITS]
        ));
        count_piece <= count_piece + 1'b1;
        if (count_piece == PIECE_W'(PIECES - 1)) counting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_write) cumulative[ring_pos] <= count_after;
  end

  // Pad the counts to every position value, so no read passes the end
  always_comb begin
    cumulative_padded = '{default: '0};
    for (int pos = 0; pos < RING_BLOCKS; pos++) cumulative_padded[pos] = cumulative[pos];
  end

  // Locate the first leaving spectrum and the window span
  always_ff @(posedge clk) begin
    logic [ SPAN_W-1:0] rounded;
    logic [DEPTH_W-1:0] back;
    logic [DEPTH_W-1:0] kept;
    if (!rst_n) begin
      setup_valid <= '0;
    end else begin
      setup_valid <= {setup_valid[3:1], trial_start};
    end

    // A delay under 256 makes the current block the second one read. It was written to the
    // ring at the block start, before any trial of the block is set up.
    rounded = SPAN_W'(trial_delay) + BACK_ROUND;
    back = DEPTH_W'(rounded >> BLOCK_W);
    kept = back - 1'b1 < depth ? back - 1'b1 : depth;
    if (trial_start) begin
      span_1 <= SPAN_W'(trial_delay) + 1'b1;
      frac_1 <= mask_frac;
      offset[1] <= ~BLOCK_W'(trial_delay);
      first_live[1] <= back <= depth;
      second_live[1] <= back - 1'b1 <= depth;
      first_pos <= ring_back(ring_pos, back);
      second_pos <= ring_back(ring_pos, back - 1'b1);
      cumulative_pos <= ring_back(ring_pos, kept);
    end
    for (int k = 2; k <= 4; k++) begin
      offset[k] <= offset[k-1];
      first_live[k] <= first_live[k-1];
      second_live[k] <= second_live[k-1];
    end
  end

  // Scale the span by the fraction in two steps
  always_ff @(posedge clk) begin
    partial_high <= THRESHOLD_W'(span_1 * frac_1[FRAC_W-1:NIBBLE_W]);
    partial_low <= THRESHOLD_W'(span_1 * frac_1[NIBBLE_W-1:0]);
    setup_threshold <= (partial_high << NIBBLE_W) + partial_low;
  end

  // Take the cumulative count where the window starts
  always_ff @(posedge clk) begin
    setup_cumulative <= cumulative_padded[cumulative_pos];
    setup_base[3] <= COUNT_W'(count_before - setup_cumulative) + COUNT_W'(spectrum_mask[0]);
    setup_base[4] <= setup_base[3];
  end

  // Register the two blocks as they return
  always_ff @(posedge clk) begin
    if (setup_valid[2]) first_q <= ring_rdata;
    if (setup_valid[3]) second_q <= ring_rdata;
  end

  // Count the first block past the window start
  always_ff @(posedge clk) begin
    logic [BLOCK_SPECTRA-1:0] above;
    above = first_q & ~({BLOCK_SPECTRA{1'b1}} >> (BLOCK_W'(BLOCK_SPECTRA - 1) - offset[3]));
    if (!first_live[3]) above = '0;
    for (int piece = 0; piece < PIECES; piece++) begin
      piece_count[piece] <= PIECE_COUNT_W'($countones(above[piece*PIECE_BITS+:PIECE_BITS]));
    end
  end

  always_comb begin
    above_count = '0;
    for (int piece = 0; piece < PIECES; piece++) above_count += ABOVE_W'(piece_count[piece]);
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
      next_count <= setup_base[4] + COUNT_W'(above_count);
      next_threshold <= setup_threshold;
      next_leaving <= BLOCK_SPECTRA'({second, first} >> offset[4]);
    end
  end

  // Slide the window by one spectrum per sample
  always_ff @(posedge clk) begin
    if (sample_valid && sample_advance) begin
      if (sample_time == '0) begin
        window_count <= next_count;
        window_threshold <= next_threshold;
        leaving <= next_leaving;
      end else begin
        window_count <= window_count + COUNT_W'(spectrum_mask[sample_time]) -
            COUNT_W'(leaving[sample_time]);
      end
    end
  end

  assign sample_masked = {window_count, BLOCK_W'(0)} > (COUNT_W + BLOCK_W)'(window_threshold);

endmodule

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
  localparam int PIECE_BITS = 16;
  localparam int PIECES = BLOCK_SPECTRA / PIECE_BITS;
  localparam int PIECE_W = $clog2(PIECES);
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
  /* verilator lint_off UNUSEDSIGNAL */
  // The last two stages are observed by the bound checker only.
  logic [4:1] setup_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPAN_W-1:0] rounded;
  logic [DEPTH_W-1:0] blocks_back;
  logic [DEPTH_W-1:0] kept;
  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] second_pos;
  logic [POS_W-1:0] cumulative_pos;
  logic [CUMULATIVE_W-1:0] setup_cumulative;
  logic [COUNT_W-1:0] setup_base[3:4];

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

  // Locate the two blocks of the window. A delay under 256 makes the current block the second
  // one read. It was written to the ring at the block start, before any trial of the block is
  // set up.
  assign rounded = SPAN_W'(trial_delay) + BACK_ROUND;
  assign blocks_back = DEPTH_W'(rounded >> BLOCK_W);
  assign kept = blocks_back - 1'b1 < depth ? blocks_back - 1'b1 : depth;

  always_ff @(posedge clk) begin
    if (trial_start) begin
      first_pos <= ring_back(ring_pos, blocks_back);
      second_pos <= ring_back(ring_pos, blocks_back - 1'b1);
      cumulative_pos <= ring_back(ring_pos, kept);
    end
  end

  // Take the cumulative count where the window starts
  always_ff @(posedge clk) begin
    setup_cumulative <= cumulative_padded[cumulative_pos];
    setup_base[3] <= COUNT_W'(count_before - setup_cumulative) + COUNT_W'(spectrum_mask[0]);
    setup_base[4] <= setup_base[3];
  end

  // Count the window from the first leaving spectrum on
  chl_sb2_window #(
      .COUNT_BELOW(1'b0),
      .CHECK_LIVE (1'b1),
      .LEAVING_W  (BLOCK_SPECTRA)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .mask_frac(mask_frac),
      .trial_start(trial_start),
      .trial_delay(trial_delay),
      .trial_offset(~BLOCK_W'(trial_delay)),
      .trial_first_live(blocks_back <= depth),
      .trial_second_live(blocks_back - 1'b1 <= depth),
      .setup_valid(setup_valid),
      .ring_rdata(ring_rdata),
      .setup_base(setup_base[4]),
      .entering(spectrum_mask),
      .sample_valid(sample_valid),
      .sample_advance(sample_advance),
      .sample_time(sample_time),
      .sample_masked(sample_masked)
  );

endmodule

// Storm measure and veto span of clustering

module chl_clu_storm
  import chl_pkg::*;
  import chl_clu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] delta_t,
    input logic [15:0] storm_limit,
    input logic block_start,
    input logic contiguous,
    input logic marker,
    input logic [BLOCK_W-1:0] time_offset,
    input logic [WIDTH_CODE_W-1:0] width_code,
    input logic scan_hit,
    input logic take_hit,
    input logic opens,
    input logic continues,
    input logic block_done,
    output logic storm,
    output logic [BLOCK_HITS_W-1:0] block_hits,
    output offset_t span_end,
    output logic span_absorbing
);

  logic [BLOCK_HITS_W-1:0] block_events;
  logic run_split;
  logic narrow_break;
  logic trial_seen;
  logic [BLOCK_W-1:0] run_last;
  logic [BLOCK_W-1:0] run_first;
  logic [BLOCK_W-1:0] run_gap;
  logic [BLOCK_W-1:0] run_length;
  logic run_break;
  logic narrow;
  logic narrow_seen;
  logic [BLOCK_W-1:0] narrow_last;
  logic [BLOCK_W-1:0] narrow_gap;
  logic new_event;
  logic [SPAN_COUNT_W-1:0] span_left;

  // Find the storm events of a DM trial besides opened clusters: a run of hits split at RUN_SPAN
  // samples, and a narrow hit more than DELTA_T after the previous narrow hit. Hits that continue
  // a carried cluster or the short list began in an earlier block and are not counted. A span hit
  // starts or extends the run of its trial but never splits it or counts, so a storm that goes on
  // past the span is still measured from its start. Narrow tracking follows taken hits only.
  assign run_gap = time_offset - run_last;
  assign run_length = time_offset - run_first;
  assign run_break = !trial_seen || run_gap > BLOCK_W'(delta_t);
  assign run_split = !run_break && run_length >= BLOCK_W'(RUN_SPAN);
  assign narrow = width_code <= WIDTH_CODE_W'(NARROW_CODE);
  assign narrow_gap = time_offset - narrow_last;
  assign narrow_break = narrow && narrow_seen && narrow_gap > BLOCK_W'(delta_t);
  assign new_event = run_split || narrow_break;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_seen  <= 1'b0;
      narrow_seen <= 1'b0;
    end else if (block_start || marker) begin
      trial_seen  <= 1'b0;
      narrow_seen <= 1'b0;
    end else if (scan_hit) begin
      trial_seen <= 1'b1;
      if (take_hit && narrow) narrow_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit) begin
      run_last <= time_offset;
      if (run_break || (take_hit && run_split)) run_first <= time_offset;
    end
    if (take_hit && narrow) narrow_last <= time_offset;
  end

  // Count the block's hits, span hits included, and its events
  assign storm = block_events > BLOCK_HITS_W'(storm_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_hits   <= '0;
      block_events <= '0;
    end else if (block_start) begin
      block_hits   <= '0;
      block_events <= '0;
    end else begin
      if (scan_hit && block_hits != '1) block_hits <= block_hits + 1'b1;
      if ((opens || (take_hit && new_event && !continues)) && block_events != '1) begin
        block_events <= block_events + 1'b1;
      end
    end
  end

  // Keep the span of the last storm veto. Its end E is held from the block being scanned and
  // moves one block back at each start, and the next two blocks of the stream absorb.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_end <= SPAN_FLOOR;
      span_left <= '0;
      span_absorbing <= 1'b0;
    end else if (block_done && storm) begin
      span_end  <= offset_t'(BLOCK_SPECTRA - 1);
      span_left <= SPAN_COUNT_W'(SPAN_BLOCKS);
    end else if (block_start && !contiguous) begin
      span_end <= SPAN_FLOOR;
      span_left <= '0;
      span_absorbing <= 1'b0;
    end else if (block_start) begin
      if (span_end < SPAN_FLOOR + offset_t'(BLOCK_SPECTRA)) span_end <= SPAN_FLOOR;
      else span_end <= span_end - offset_t'(BLOCK_SPECTRA);
      if (span_left != '0) span_left <= span_left - 1'b1;
      span_absorbing <= span_left != '0;
    end
  end

endmodule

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
    input logic [TIER_W-1:0] pass_tier,
    input logic [BLOCK_W:0] pass_length,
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
  logic [BLOCK_W-1:0] run_span;
  offset_t pass_end[NUM_PASSES];
  logic [SPAN_COUNT_W-1:0] span_left[NUM_PASSES];
  offset_t pass_span_end[NUM_PASSES];
  logic [NUM_PASSES-1:0] pass_absorbing;
  logic [NUM_PASSES-1:0] set_by_base;

  // Find the storm events of a DM trial besides opened clusters: a run of hits split at RUN_SPAN
  // samples, and a narrow hit more than DELTA_T after the previous narrow hit. Hits that continue
  // a carried cluster or the short list began in an earlier block and are not counted. A span hit
  // starts or extends the run of its trial but never splits it or counts, so a storm that goes on
  // past the span is still measured from its start. Narrow tracking follows taken hits only.
  assign run_gap = time_offset - run_last;
  assign run_length = time_offset - run_first;
  assign run_break = !trial_seen || run_gap > BLOCK_W'(delta_t);
  assign run_span = BLOCK_W'(RUN_SPAN >> pass_tier);
  assign run_split = !run_break && run_length >= run_span;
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

  // Keep the span of the last storm veto for each pass, the base and every tier. Its end E is held
  // from the pass being scanned and moves one pass back at each start of that pass, and the next
  // two passes of the stream absorb. A base storm veto sets every tier's span as well, with E at
  // the tier's last sample of the block. It is held one pass further out, because the tier's pass
  // of the same block is the first to absorb.
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_span
    logic selected;

    assign selected = pass_tier == TIER_W'(pass);
    assign pass_end[pass] = offset_t'((BLOCK_SPECTRA >> pass) - 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pass_span_end[pass] <= SPAN_FLOOR;
        span_left[pass] <= '0;
        pass_absorbing[pass] <= 1'b0;
        set_by_base[pass] <= 1'b0;
      end else if (block_done && storm && selected) begin
        pass_span_end[pass] <= pass_end[pass];
        span_left[pass] <= SPAN_COUNT_W'(SPAN_BLOCKS);
        set_by_base[pass] <= 1'b0;
      end else if (block_done && storm && pass_tier == '0) begin
        pass_span_end[pass] <= pass_end[pass] + offset_t'(BLOCK_SPECTRA >> pass);
        span_left[pass] <= SPAN_COUNT_W'(SPAN_BLOCKS);
        set_by_base[pass] <= 1'b1;
      end else if (block_start && !contiguous && (pass_tier == '0 || selected && !set_by_base[pass])) begin
        // A base stream start clears every span, and a tier's own stream start its own unless
        // the base pass of the same block set it
        pass_span_end[pass] <= SPAN_FLOOR;
        span_left[pass] <= '0;
        pass_absorbing[pass] <= 1'b0;
        set_by_base[pass] <= 1'b0;
      end else if (block_start && selected) begin
        if (pass_span_end[pass] < SPAN_FLOOR + offset_t'(pass_length)) begin
          pass_span_end[pass] <= SPAN_FLOOR;
        end else begin
          pass_span_end[pass] <= pass_span_end[pass] - offset_t'(pass_length);
        end
        if (span_left[pass] != '0) span_left[pass] <= span_left[pass] - 1'b1;
        pass_absorbing[pass] <= span_left[pass] != '0;
        set_by_base[pass] <= 1'b0;
      end else if (block_start && pass_tier == '0) begin
        set_by_base[pass] <= 1'b0;
      end
    end
  end

  // Give the span of the pass being scanned
  assign span_end = pass_span_end[pass_tier];
  assign span_absorbing = pass_absorbing[pass_tier];

endmodule

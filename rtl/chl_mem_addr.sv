// Memory engine run splitter

module chl_mem_addr
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int CLIENT_W = 1,
    localparam int BURST_LEN_W = $clog2(AXI_MAX_BURST)
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring fields of the configuration are used.
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Runs from the arbiter
    input logic run_valid,
    output logic run_ready,
    input mem_req_t run,
    input logic [CLIENT_W-1:0] run_client,

    // Bursts, AXI length encoding
    output logic burst_valid,
    input logic burst_ready,
    output logic [AXI_ADDR_W-1:0] burst_addr,
    output logic [BURST_LEN_W-1:0] burst_len,
    output logic [RUN_W-1:0] burst_beat,
    output logic [TAG_W-1:0] burst_tag,
    output logic [CLIENT_W-1:0] burst_client,
    output logic burst_last,

    output logic busy
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int PAGE_SHIFT = BEAT_SHIFT + PAGE_W;
  localparam int PAGE_NUMBER_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int S1_SLOT_BEATS = 16;
  localparam int S1_SLOT_SHIFT = $clog2(S1_SLOT_BEATS * BEAT_BYTES);
  localparam int POS_W = RING_POS_W + CHAN_W + 1;
  localparam int PROD_SPLIT = 6;
  localparam int PROD_LO_W = PROD_SPLIT + RING_POS_W;
  localparam int PROD_HI_W = STREAM_W - PROD_SPLIT + RING_POS_W;
  localparam int PROD_W = STREAM_W + RING_POS_W;
  localparam int STEP_W = BURST_LEN_W + 1;
  localparam logic [STEP_W-1:0] MAX_STEP = STEP_W'(AXI_MAX_BURST);

  // Stage 0: the accepted run with the slot counts of its tier
  logic s0_valid;
  mem_req_t s0_run;
  logic [CLIENT_W-1:0] s0_client;
  logic [RING_POS_W-1:0] s0_s1_blocks;
  logic [RING_POS_W-1:0] s0_tm_tiles;
  logic s0_advance;

  // Stage 1: partial products and stream size
  logic s1_valid;
  ring_e s1_ring;
  logic [TIER_W-1:0] s1_tier;
  logic [OFFSET_W-1:0] s1_offset;
  logic [RUN_W-1:0] s1_beats;
  logic [TAG_W-1:0] s1_tag;
  logic [CLIENT_W-1:0] s1_client;
  logic [PROD_LO_W-1:0] s1_prod_lo;
  logic [PROD_HI_W-1:0] s1_prod_hi;
  logic [POS_W-1:0] s1_size;
  logic s1_advance;

  // Stage 2: stream offset and distance to the stream end
  logic s2_valid;
  logic [OFFSET_W-1:0] s2_offset;
  logic [RUN_W-1:0] s2_beats;
  logic [TAG_W-1:0] s2_tag;
  logic [CLIENT_W-1:0] s2_client;
  logic [PROD_W-1:0] s2_stream_slots;
  logic [AXI_ADDR_W-1:0] s2_ring_base;
  logic [POS_W-1:0] s2_size;
  logic [POS_W-1:0] s2_to_end;
  logic s2_advance;

  // Stage 3: stream base address
  logic s3_valid;
  logic [OFFSET_W-1:0] s3_offset;
  logic [RUN_W-1:0] s3_beats;
  logic [TAG_W-1:0] s3_tag;
  logic [CLIENT_W-1:0] s3_client;
  logic [AXI_ADDR_W-1:0] s3_stream_base;
  logic [POS_W-1:0] s3_size;
  logic [POS_W-1:0] s3_to_end;
  logic s3_advance;
  logic [PAGE_W-1:0] s3_page_beat;

  // Burst generator, with each limit kept as a small saturated count
  logic gen_active;
  logic [AXI_ADDR_W-1:0] gen_addr;
  logic [AXI_ADDR_W-1:0] gen_stream_base;
  logic [POS_W-1:0] gen_size;
  logic [POS_W-1:0] gen_to_end;
  logic [RUN_W-1:0] gen_left;
  logic [RUN_W-1:0] gen_beat;
  logic [TAG_W-1:0] gen_tag;
  logic [CLIENT_W-1:0] gen_client;
  logic [STEP_W-1:0] gen_left_limit;
  logic [STEP_W-1:0] gen_end_limit;
  logic [STEP_W-1:0] gen_page_limit;
  logic gen_left_near;
  logic gen_end_near;
  logic gen_step;

  logic [STEP_W-1:0] step_beats;
  logic step_wrap;
  logic step_last;
  logic [RUN_W-1:0] next_left;
  logic [POS_W-1:0] next_to_end;
  logic [PAGE_W-1:0] next_page_beat;
  logic [PAGE_SHIFT:0] next_page_offset;
  logic [PAGE_NUMBER_W-1:0] following_page;
  logic [AXI_ADDR_W-1:0] next_addr;

  // Ring registers of a request's tier, tier 0 for the base rings
  function automatic logic [RING_POS_W-1:0] tier_count(
      input logic [TIER_W-1:0] tier, input logic [RING_POS_W-1:0] base_count,
      input logic [NUM_TIERS-1:0][RING_POS_W-1:0] tier_counts);
    case (tier)
      TIER_W'(1): return tier_counts[0];
      TIER_W'(2): return tier_counts[1];
      TIER_W'(3): return tier_counts[2];
      default: return base_count;
    endcase
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] tier_base(
      input logic [TIER_W-1:0] tier, input logic [AXI_ADDR_W-1:0] base_address,
      input logic [NUM_TIERS-1:0][AXI_ADDR_W-1:0] tier_addresses);
    case (tier)
      TIER_W'(1): return tier_addresses[0];
      TIER_W'(2): return tier_addresses[1];
      TIER_W'(3): return tier_addresses[2];
      default: return base_address;
    endcase
  endfunction

  function automatic logic [STEP_W-1:0] limit_of(input logic [POS_W-1:0] count);
    return (count >= POS_W'(AXI_MAX_BURST)) ? MAX_STEP : STEP_W'(count);
  endfunction

  function automatic logic [STEP_W-1:0] page_limit_of(input logic [PAGE_W-1:0] page_beat);
    logic [PAGE_W:0] page_left;
    page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(page_beat);
    return (page_left >= (PAGE_W + 1)'(AXI_MAX_BURST)) ? MAX_STEP : STEP_W'(page_left);
  endfunction

  assign s0_advance = s0_valid && (!s1_valid || s1_advance);
  assign s1_advance = s1_valid && (!s2_valid || s2_advance);
  assign s2_advance = s2_valid && (!s3_valid || s3_advance);
  assign s3_advance = s3_valid && !gen_active;
  assign run_ready = !s0_valid || s0_advance;
  assign gen_step = gen_active && (!burst_valid || burst_ready);
  assign busy = s0_valid || s1_valid || s2_valid || s3_valid || gen_active || burst_valid;

  // Capture the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else if (run_ready) begin
      s0_valid <= run_valid;
    end
  end

  // Select the tier's slot counts here, so that no multiplexer sits in front of the multiply
  always_ff @(posedge clk) begin
    if (run_ready && run_valid) begin
      s0_run <= run;
      s0_client <= run_client;
      s0_s1_blocks <= tier_count(run.tier, cfg.s1_blocks, cfg.tier_s1_blocks);
      s0_tm_tiles <= tier_count(run.tier, cfg.tm_tiles, cfg.tier_tm_tiles);
    end
  end

  // Start the stream multiply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (!s1_valid || s1_advance) begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_advance) begin
      s1_ring <= s0_run.ring;
      s1_tier <= s0_run.tier;
      s1_offset <= s0_run.offset;
      s1_beats <= s0_run.beats;
      s1_tag <= s0_run.tag;
      s1_client <= s0_client;
      s1_prod_lo <= '0;
      s1_prod_hi <= '0;
      case (s0_run.ring)
        RING_S1: begin
          s1_prod_lo <= PROD_LO_W'(s0_run.stream[PROD_SPLIT-1:0]) * PROD_LO_W'(s0_s1_blocks);
          s1_prod_hi <= PROD_HI_W'(s0_run.stream[STREAM_W-1:PROD_SPLIT]) * PROD_HI_W'(s0_s1_blocks);
          s1_size <= POS_W'(s0_s1_blocks) * POS_W'(S1_SLOT_BEATS);
        end
        RING_CAND: s1_size <= POS_W'(cfg.cand_records);
        default:   s1_size <= POS_W'(s0_tm_tiles) * POS_W'(NUM_CHANNELS);
      endcase
    end
  end

  // Finish the multiply and find the distance to the stream end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (!s2_valid || s2_advance) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_offset <= s1_offset;
      s2_beats <= s1_beats;
      s2_tag <= s1_tag;
      s2_client <= s1_client;
      s2_stream_slots <= PROD_W'(s1_prod_lo) + (PROD_W'(s1_prod_hi) << PROD_SPLIT);
      s2_size <= s1_size;
      s2_to_end <= s1_size - POS_W'(s1_offset);
      case (s1_ring)
        RING_S1:   s2_ring_base <= tier_base(s1_tier, cfg.s1_base, cfg.tier_s1_base);
        RING_CAND: s2_ring_base <= cfg.cand_base;
        default:   s2_ring_base <= tier_base(s1_tier, cfg.tm_base, cfg.tier_tm_base);
      endcase
    end
  end

  // Add the stream offset to the ring base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (!s3_valid || s3_advance) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_offset <= s2_offset;
      s3_beats <= s2_beats;
      s3_tag <= s2_tag;
      s3_client <= s2_client;
      s3_stream_base <= s2_ring_base + (AXI_ADDR_W'(s2_stream_slots) << S1_SLOT_SHIFT);
      s3_size <= s2_size;
      s3_to_end <= s2_to_end;
    end
  end

  assign s3_page_beat = s3_stream_base[BEAT_SHIFT+:PAGE_W] + s3_offset[PAGE_W-1:0];

  // Limit a burst by the run, the stream end and the 4 KB page
  always_comb begin
    step_beats = gen_left_limit;
    if (gen_end_limit < step_beats) step_beats = gen_end_limit;
    if (gen_page_limit < step_beats) step_beats = gen_page_limit;
  end

  assign step_wrap = gen_end_near && gen_end_limit == step_beats;
  assign step_last = gen_left_near && gen_left_limit == step_beats;
  assign next_left = gen_left - RUN_W'(step_beats);
  assign next_to_end = step_wrap ? gen_size : gen_to_end - POS_W'(step_beats);

  // Step the address within its page and select the page number by the carry, with the page
  // increment formed beside the burst limits
  assign next_page_offset = {1'b0, gen_addr[PAGE_SHIFT-1:0]} +
      ((PAGE_SHIFT + 1)'(step_beats) << BEAT_SHIFT);
  assign following_page = gen_addr[AXI_ADDR_W-1:PAGE_SHIFT] + PAGE_NUMBER_W'(1);
  assign next_addr = {
    next_page_offset[PAGE_SHIFT] ? following_page : gen_addr[AXI_ADDR_W-1:PAGE_SHIFT],
    next_page_offset[PAGE_SHIFT-1:0]
  };

  assign next_page_beat = step_wrap ? gen_stream_base[BEAT_SHIFT+:PAGE_W] :
      gen_addr[BEAT_SHIFT+:PAGE_W] + PAGE_W'(step_beats);

  // Walk the run one burst per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active <= 1'b0;
    end else if (s3_advance) begin
      gen_active <= 1'b1;
    end else if (gen_step && step_last) begin
      gen_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_advance) begin
      gen_addr <= s3_stream_base + (AXI_ADDR_W'(s3_offset) << BEAT_SHIFT);
      gen_stream_base <= s3_stream_base;
      gen_size <= s3_size;
      gen_to_end <= s3_to_end;
      gen_left <= s3_beats;
      gen_beat <= '0;
      gen_tag <= s3_tag;
      gen_client <= s3_client;
      gen_left_limit <= limit_of(POS_W'(s3_beats));
      gen_left_near <= s3_beats <= RUN_W'(AXI_MAX_BURST);
      gen_end_limit <= limit_of(s3_to_end);
      gen_end_near <= s3_to_end <= POS_W'(AXI_MAX_BURST);
      gen_page_limit <= page_limit_of(s3_page_beat);
    end else if (gen_step) begin
      gen_addr <= step_wrap ? gen_stream_base : next_addr;
      gen_to_end <= next_to_end;
      gen_left <= next_left;
      gen_beat <= gen_beat + RUN_W'(step_beats);
      gen_left_limit <= limit_of(POS_W'(next_left));
      gen_left_near <= next_left <= RUN_W'(AXI_MAX_BURST);
      gen_end_limit <= limit_of(next_to_end);
      gen_end_near <= next_to_end <= POS_W'(AXI_MAX_BURST);
      gen_page_limit <= page_limit_of(next_page_beat);
    end
  end

  // Hold the burst for the tracker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= 1'b0;
    end else if (gen_step) begin
      burst_valid <= 1'b1;
    end else if (burst_ready) begin
      burst_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_step) begin
      burst_addr <= gen_addr;
      burst_len <= BURST_LEN_W'(step_beats - 1'b1);
      burst_beat <= gen_beat;
      burst_tag <= gen_tag;
      burst_client <= gen_client;
      burst_last <= step_last;
    end
  end

endmodule

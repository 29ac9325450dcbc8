// Chilwa-SPS shared definitions

package chl_pkg;

  // Fixed organization
  localparam int MAX_CHANNELS = 1024;
  localparam int CHAN_W = 10;
  localparam int GROUP_CHANNELS = 8;
  localparam int MAX_GROUPS = MAX_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_W = 7;
  localparam int SUBBAND_CHANNELS = 32;
  localparam int MAX_SUBBANDS = MAX_CHANNELS / SUBBAND_CHANNELS;
  localparam int SUBBAND_W = 5;
  localparam int MAX_COARSE = 64;
  localparam int COARSE_W = 6;
  localparam int FINE_PER_COARSE = 16;
  localparam int FINE_W = 4;
  localparam int MAX_DMS = MAX_COARSE * FINE_PER_COARSE;
  localparam int DM_W = 10;

  // Time base
  localparam int INDEX_W = 64;
  localparam int HDR_INDEX_W = 48;
  localparam int TILE_SPECTRA = 32;
  localparam int TILE_W = 5;
  localparam int BLOCK_SPECTRA = 256;
  localparam int BLOCK_W = 8;
  localparam int TILES_PER_BLOCK = BLOCK_SPECTRA / TILE_SPECTRA;
  localparam int REORDER_DEPTH = 8;
  localparam int REORDER_SLOTS = 16;
  localparam int SLOT_W = 4;

  // Sample formats
  localparam int RAW_W = 8;
  localparam int NORM_W = 8;
  localparam int MEAN_W = 16;
  localparam int VAR_W = 24;
  localparam int GAIN_W = 20;
  localparam int GAIN_FRAC = 20;

  // Dedispersion
  localparam int S1_LANES = 64;
  localparam int S2_LANES = 32;
  localparam int S1_SUM_W = 16;
  localparam int S2_SUM_W = 18;
  localparam int S1_TILE_SAMPLES = 768;
  localparam int S1_HISTORY_BLOCKS = 2;
  localparam int S2_WINDOW_SAMPLES = 384;
  localparam int S2_WINDOW_BEATS = 25;
  localparam int FACTOR_W = 16;
  localparam int DELAY_FRAC = 16;
  localparam int DELAY_W = 13;
  localparam int DELAY1_MAX = 511;
  localparam int DELAY2_MAX = 7936;
  localparam int SPREAD_MAX = 128;
  localparam int S2_REACH_BLOCKS = 32;
  localparam int S1_MIN_RING_BLOCKS = 36;
  localparam int S1_RECENT_BLOCKS = 64;
  localparam int SWEEP_MAX = DELAY1_MAX + DELAY2_MAX;
  localparam int SWEEP_W = 14;
  localparam int RECENT_W = $clog2(S1_RECENT_BLOCKS);
  localparam int HISTORY_SEGMENT_W = 16;

  // Downsampling tiers: pass tier 0 is the base, tier k of 1 to 3 has the factor 2^k
  localparam int NUM_TIERS = 3;
  localparam int TIER_W = 2;
  localparam int NUM_PASSES = NUM_TIERS + 1;
  localparam int TIER_PART_W = 3;
  localparam int GLOBAL_DM_W = 12;
  localparam int HISTORY_SEGMENTS = INDEX_W / HISTORY_SEGMENT_W;

  // Subtract the history start from the block index in segments of 16 bits, each with and
  // without a borrow in, so the borrow crosses each segment through one multiplexer. The top bit
  // of the result is the borrow out.
  function automatic logic signed [INDEX_W:0] history_distance(
      input logic [INDEX_W-1:0] index, input logic [INDEX_W-1:0] history_start);
    logic [INDEX_W:0] distance;
    logic [HISTORY_SEGMENT_W:0] plain;
    logic [HISTORY_SEGMENT_W:0] borrowed;
    logic borrow;
    borrow = 1'b0;
    for (int s = 0; s < HISTORY_SEGMENTS; s++) begin
      plain = {1'b0, index[s*HISTORY_SEGMENT_W+:HISTORY_SEGMENT_W]} -
          {1'b0, history_start[s*HISTORY_SEGMENT_W+:HISTORY_SEGMENT_W]};
      borrowed = {1'b0, index[s*HISTORY_SEGMENT_W+:HISTORY_SEGMENT_W]} -
          {1'b0, history_start[s*HISTORY_SEGMENT_W+:HISTORY_SEGMENT_W]} -
          (HISTORY_SEGMENT_W + 1)'(1);
      distance[s*HISTORY_SEGMENT_W+:HISTORY_SEGMENT_W] =
          borrow ? borrowed[HISTORY_SEGMENT_W-1:0] : plain[HISTORY_SEGMENT_W-1:0];
      borrow = borrow ? borrowed[HISTORY_SEGMENT_W] : plain[HISTORY_SEGMENT_W];
    end
    distance[INDEX_W] = borrow;
    return $signed(distance);
  endfunction

  // Search
  localparam int NUM_WIDTHS = 7;
  localparam int WIDTH_CODE_W = 3;
  localparam int MAX_WIDTH = 64;
  localparam int SNR_W = 16;
  localparam int SNR_FRAC = 8;
  localparam int THRESH_W = 16;
  localparam int MAX_CLUSTERS = 32;
  localparam int CAND_QUEUE_DEPTH = 32;

  // Bus widths
  localparam int AXIS_W = 64;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_MAX_BURST = 8;
  localparam int RD_SLOTS = 16;
  localparam int WR_SLOTS = 8;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  // Ring requests
  localparam int STREAM_W = 11;
  localparam int OFFSET_W = 24;
  localparam int RUN_W = 12;
  localparam int TAG_W = 8;
  localparam int RING_POS_W = 16;

  typedef enum logic [1:0] {
    RING_TM   = 2'd0,
    RING_S1   = 2'd1,
    RING_CAND = 2'd2
  } ring_e;

  // A time-major or stage-1 request names its tier, 0 for the base rings
  typedef struct packed {
    ring_e ring;
    logic [TIER_W-1:0] tier;
    logic [STREAM_W-1:0] stream;
    logic [OFFSET_W-1:0] offset;
    logic [RUN_W-1:0] beats;
    logic [TAG_W-1:0] tag;
  } mem_req_t;

  // Ingest to normalizer
  typedef enum logic [1:0] {
    SPEC_GROUP = 2'd0,
    SPEC_FILL  = 2'd1
  } spec_kind_e;

  typedef struct packed {
    spec_kind_e kind;
    logic [INDEX_W-1:0] index;
    logic [GROUP_W-1:0] group;
    logic [GROUP_CHANNELS*RAW_W-1:0] data;
    logic present;
    logic invalid;
    logic last;
    logic restart;
    logic bank;
  } spec_beat_t;

  // Normalizer to corner turn
  typedef enum logic [1:0] {
    NORM_GROUP = 2'd0,
    NORM_END   = 2'd1,
    NORM_FILL  = 2'd2
  } norm_kind_e;

  typedef struct packed {
    norm_kind_e kind;
    logic [INDEX_W-1:0] index;
    logic [GROUP_W-1:0] group;
    logic [GROUP_CHANNELS*NORM_W-1:0] data;
    logic [GROUP_CHANNELS-1:0] tile_mask;
    logic spectrum_mask;
    logic restart;
    logic bank;
  } norm_beat_t;

  // Pass descriptor: a block's base pass (tier 0) or one of its tier passes
  //
  // In a tier pass, history_start counts tier samples, tm_tile is the tier tile slot of the block's
  // first tier sample, and s1_block with s1_part place the tier's stage-1 position at
  // 256 s1_block + s1_part * 256 / D. The base pass has s1_part 0.
  typedef struct packed {
    logic [TIER_W-1:0] tier;
    logic [TIER_PART_W-1:0] s1_part;
    logic [INDEX_W-1:0] index;
    logic [INDEX_W-1:0] history_start;
    logic bank;
    logic restart;
    logic gap;
    logic fault;
    // Tiles that stage 1 reads as zeros, failed or empty
    logic [TILES_PER_BLOCK-1:0] tile_fault;
    logic flush;
    logic [RING_POS_W-1:0] tm_tile;
    logic [RING_POS_W-1:0] s1_block;
    logic [BLOCK_SPECTRA-1:0] spectrum_mask;
  } blk_desc_t;

  // Stage 2 to boxcar search; dm is the trial within the pass
  typedef struct packed {
    logic [TIER_W-1:0] tier;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic signed [S2_SUM_W-1:0] value;
    logic flag;
    logic dm_first;
    logic dm_last;
    logic block_last;
    logic [INDEX_W-1:0] block_index;
    logic bank;
    logic fault;
    logic flush;
  } dd_sample_t;

  // Boxcar search to clustering
  typedef enum logic [1:0] {
    HIT_HIT       = 2'd0,
    HIT_DM_END    = 2'd1,
    HIT_BLOCK_END = 2'd2
  } hit_kind_e;

  // dm is the trial within the pass
  typedef struct packed {
    hit_kind_e kind;
    logic [TIER_W-1:0] tier;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic [WIDTH_CODE_W-1:0] width_code;
    logic [SNR_W-1:0] snr;
    logic [INDEX_W-1:0] block_index;
    logic fault;
    logic flush;
  } hit_t;

  // Candidate flags
  localparam int CAND_FLAG_W = 8;
  localparam int CAND_FLAG_VETO = 0;
  localparam int CAND_FLAG_CARRIED = 1;
  localparam int CAND_FLAG_FAULT = 2;
  localparam int CAND_FLAG_STORM = 3;
  localparam int CAND_FLAG_OVERFLOW = 4;

  typedef struct packed {
    logic [INDEX_W-1:0] peak_index;
    logic [DM_W-1:0] dm;
    logic [WIDTH_CODE_W-1:0] width_code;
    logic [SNR_W-1:0] snr;
    logic [CAND_FLAG_W-1:0] flags;
    logic [15:0] hits;
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    logic signed [15:0] time_low;
    logic signed [15:0] time_high;
  } cand_t;

  // Candidate record in the host ring, byte 0 in bits 7:0
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] sequence_number;
    logic [15:0] time_high;
    logic [15:0] time_low;
    logic [15:0] dm_high;
    logic [15:0] dm_low;
    logic [15:0] hits;
    logic [15:0] snr;
    logic [7:0] flags;
    logic [7:0] width;
    logic [15:0] dm;
    logic [63:0] peak_index;
  } cand_record_t;

  // Table identifiers
  typedef enum logic [2:0] {
    TBL_CHMASK = 3'd0,
    TBL_K1     = 3'd1,
    TBL_K2     = 3'd2,
    TBL_DMC    = 3'd3,
    TBL_DMF    = 3'd4,
    TBL_THRESH = 3'd5
  } table_e;

  // Event counters
  typedef enum logic [5:0] {
    EV_CRC_ERROR      = 6'd0,
    EV_BEAM_ERROR     = 6'd1,
    EV_RANGE_ERROR    = 6'd2,
    EV_LENGTH_ERROR   = 6'd3,
    EV_DUPLICATE      = 6'd4,
    EV_STALE          = 6'd5,
    EV_OVERFLOW       = 6'd6,
    EV_INCOMPLETE     = 6'd7,
    EV_MISSING        = 6'd8,
    EV_RESYNC         = 6'd9,
    EV_PACKETS        = 6'd10,
    EV_SATURATED      = 6'd11,
    EV_CLIPPED        = 6'd12,
    EV_RESEED         = 6'd13,
    EV_KURTOSIS       = 6'd14,
    EV_ZERO_DM        = 6'd15,
    EV_RRESP_ERROR    = 6'd16,
    EV_BRESP_ERROR    = 6'd17,
    EV_TIMEOUT        = 6'd18,
    EV_STRAY          = 6'd19,
    EV_HITS           = 6'd20,
    EV_ABSORBED       = 6'd21,
    EV_VETO           = 6'd22,
    EV_CANDIDATES     = 6'd23,
    EV_RING_FULL      = 6'd24,
    EV_TRIGGER_DROP   = 6'd25,
    EV_BLOCKS         = 6'd26,
    EV_TABLE_CLAMP    = 6'd27,
    EV_SPAN           = 6'd28,

    // Own counters of each tier, in the order of the base ones
    EV_TIER1_HITS     = 6'd29,
    EV_TIER1_ABSORBED = 6'd30,
    EV_TIER1_VETO     = 6'd31,
    EV_TIER1_CANDIDATES = 6'd32,
    EV_TIER1_BLOCKS   = 6'd33,
    EV_TIER1_TABLE_CLAMP = 6'd34,
    EV_TIER2_HITS     = 6'd35,
    EV_TIER2_ABSORBED = 6'd36,
    EV_TIER2_VETO     = 6'd37,
    EV_TIER2_CANDIDATES = 6'd38,
    EV_TIER2_BLOCKS   = 6'd39,
    EV_TIER2_TABLE_CLAMP = 6'd40,
    EV_TIER3_HITS     = 6'd41,
    EV_TIER3_ABSORBED = 6'd42,
    EV_TIER3_VETO     = 6'd43,
    EV_TIER3_CANDIDATES = 6'd44,
    EV_TIER3_BLOCKS   = 6'd45,
    EV_TIER3_TABLE_CLAMP = 6'd46
  } event_e;

  localparam int NUM_EVENTS = 47;
  localparam int TIER_EVENTS = 6;

  // Sticky faults
  localparam int FAULT_W = 8;
  localparam int FAULT_RRESP = 0;
  localparam int FAULT_BRESP = 1;
  localparam int FAULT_TIMEOUT = 2;
  localparam int FAULT_STRAY = 3;
  localparam int FAULT_TABLE = 4;
  localparam int FAULT_QUARANTINE = 5;

  // Configuration from the register file
  typedef struct packed {
    logic enable;
    logic [15:0] beam_id;
    logic [15:0] resync_limit;
    logic [15:0] stale_limit;
    logic [23:0] spectrum_period;
    logic [3:0] norm_alpha_shift;
    logic [7:0] norm_clip_sq;
    logic [VAR_W-1:0] norm_seed_var;
    logic [7:0] sat_level;
    logic [7:0] kurt_low;
    logic [7:0] kurt_high;
    logic [7:0] zero_dm_sq;
    logic [AXI_ADDR_W-1:0] tm_base;
    logic [RING_POS_W-1:0] tm_tiles;
    logic [AXI_ADDR_W-1:0] s1_base;
    logic [RING_POS_W-1:0] s1_blocks;
    logic [AXI_ADDR_W-1:0] cand_base;
    logic [RING_POS_W-1:0] cand_records;
    logic [RING_POS_W-1:0] cand_read_index;
    logic [15:0] starve_limit;
    logic [23:0] mem_timeout;
    logic [8:0] bxs_min_count;
    logic [7:0] bxs_clip;
    logic [7:0] bxs_out_frac;
    logic [7:0] mask_frac;
    logic [7:0] clu_delta_dm;
    logic [7:0] clu_delta_t;
    logic [15:0] storm_limit;
    logic [7:0] irq_count;
    logic [23:0] irq_time;
    logic [NUM_TIERS-1:0] tier_enable;
    logic [NUM_TIERS-1:0][AXI_ADDR_W-1:0] tier_tm_base;
    logic [NUM_TIERS-1:0][RING_POS_W-1:0] tier_tm_tiles;
    logic [NUM_TIERS-1:0][AXI_ADDR_W-1:0] tier_s1_base;
    logic [NUM_TIERS-1:0][RING_POS_W-1:0] tier_s1_blocks;
  } cfg_t;

endpackage

// Clustering types and helpers

package chl_clu_pkg;
  import chl_pkg::*;

  localparam int CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int QUEUE_W = $clog2(CAND_QUEUE_DEPTH);
  localparam int REL_W = 12;
  localparam int WIDE_DM_W = DM_W + 2;
  localparam int WIDE_REL_W = REL_W + 1;
  localparam int EARLY_W = 17;
  localparam logic signed [EARLY_W-1:0] EARLY_FLOOR = {1'b1, {(EARLY_W - 1) {1'b0}}};
  localparam int RECORD_W = 16;
  localparam int HITS_W = 16;
  localparam int BLOCK_HITS_W = 20;
  localparam int INDEX_SPLIT = 16;
  localparam int INDEX_HIGH_W = INDEX_W - INDEX_SPLIT;
  localparam int STEP_SEGMENT_W = 12;
  localparam int STEP_SEGMENTS = INDEX_HIGH_W / STEP_SEGMENT_W;
  localparam int RUN_SPAN = 224;
  localparam int NARROW_CODE = 3;
  localparam int WINDOW_W = 16;
  localparam int SPAN_BLOCKS = 2;
  localparam int SPAN_SWEEP = 2560;
  localparam int SPAN_COUNT_W = $clog2(SPAN_BLOCKS + 1);
  localparam int LEAD_SAMPLES = MAX_WIDTH;
  localparam int CONTEXT_DEPTH = NUM_PASSES * MAX_CLUSTERS;
  localparam int SEQUENCE_W = 4;
  localparam int CAND_FLAG_TIER = 5;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_CLOSE,
    ST_RELEASE,
    ST_KEEP,
    ST_LOAD
  } state_e;

  typedef enum logic [1:0] {
    CLOSE_DM_END,
    CLOSE_BLOCK_END,
    CLOSE_RESTART
  } close_e;

  typedef logic signed [WINDOW_W-1:0] offset_t;

  // A veto span end this far back lies before the base of every hit
  localparam offset_t SPAN_FLOOR = {1'b1, {(WINDOW_W - 1) {1'b0}}};

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    logic signed [EARLY_W-1:0] time_low;
    logic signed [REL_W-1:0] time_high;
  } range_t;

  // Sweep window of a peak, by its own width and without the hit's: the peak time, and the peak
  // time less the peak's sweep, each also widened by the peak width
  typedef struct packed {
    offset_t peak;
    offset_t peak_up;
    offset_t peak_down;
    offset_t base;
    offset_t base_up;
    offset_t base_down;
  } window_t;

  // Bounds of a hit against a window, each found from the hit alone. The late and early bounds
  // without the width are also the near bounds of a time range.
  typedef struct packed {
    offset_t own_late;
    offset_t own_early;
    offset_t own_late_base;
    offset_t own_early_base;
    offset_t late;
    offset_t early;
    offset_t late_base;
    offset_t early_base;
  } sweep_t;

  typedef struct packed {
    logic signed [WIDE_DM_W-1:0] dm_down;
    logic signed [WIDE_DM_W-1:0] dm_up;
    sweep_t sweep;
  } reach_t;

  // Cover terms of a hit against one cluster, kept apart so that the cluster a hit has just
  // changed can be judged from them and from the same terms against that hit
  typedef struct packed {
    logic dm_low;
    logic dm_high;
    logic near_low;
    logic near_high;
    logic window;
  } cover_t;

  typedef struct packed {
    range_t range;
    logic carried;
    logic fault;
    logic [HITS_W-1:0] hits;
    logic [DM_W-1:0] peak_dm;
    logic signed [REL_W-1:0] peak_time;
    logic [WIDTH_CODE_W-1:0] peak_code;
    logic [SNR_W-1:0] peak_snr;
    logic [SWEEP_W-1:0] peak_sweep;
    logic [SWEEP_W-1:0] sweep_high;
    window_t window;
  } cluster_t;

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    window_t window;
    offset_t time_high;
    offset_t reach;
  } entry_t;

  typedef struct packed {
    logic [DM_W-1:0] dm_low;
    logic [DM_W-1:0] dm_high;
    offset_t time_high;
    offset_t reach;
  } bounds_t;

  // One slot of a saved context: the cluster and its parked bit, and the next short-list entry
  typedef struct packed {
    logic parked;
    logic listed;
    logic vetoed;
    cluster_t cluster;
    window_t window;
    bounds_t bounds;
  } context_t;

  // Tier samples in a pass of the given tier
  function automatic logic [BLOCK_W:0] pass_span(input logic [TIER_W-1:0] tier);
    return (BLOCK_W + 1)'(BLOCK_SPECTRA) >> tier;
  endfunction

  function automatic logic [CLUSTER_W-1:0] lowest(input logic [MAX_CLUSTERS-1:0] mask);
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      if (mask[k]) return CLUSTER_W'(k);
    end
    return '0;
  endfunction

  // Keep the lowest set bit, from a prefix OR in log depth
  function automatic logic [MAX_CLUSTERS-1:0] first(input logic [MAX_CLUSTERS-1:0] mask);
    logic [MAX_CLUSTERS-1:0] below;
    below = mask << 1;
    for (int span = 1; span < MAX_CLUSTERS; span *= 2) below = below | (below << span);
    return mask & ~below;
  endfunction

  // Step by one in segments, each one taking the carry or borrow of those below from a compare
  function automatic logic [INDEX_HIGH_W-1:0] step_up(input logic [INDEX_HIGH_W-1:0] value);
    logic [INDEX_HIGH_W-1:0] result;
    logic [STEP_SEGMENT_W-1:0] segment;
    logic carry;
    carry = 1'b1;
    for (int index = 0; index < STEP_SEGMENTS; index++) begin
      segment = value[index*STEP_SEGMENT_W+:STEP_SEGMENT_W];
      result[index*STEP_SEGMENT_W+:STEP_SEGMENT_W] = carry ? segment + 1'b1 : segment;
      carry = carry && segment == '1;
    end
    return result;
  endfunction

  function automatic logic [INDEX_HIGH_W-1:0] step_down(input logic [INDEX_HIGH_W-1:0] value);
    logic [INDEX_HIGH_W-1:0] result;
    logic [STEP_SEGMENT_W-1:0] segment;
    logic borrow;
    borrow = 1'b1;
    for (int index = 0; index < STEP_SEGMENTS; index++) begin
      segment = value[index*STEP_SEGMENT_W+:STEP_SEGMENT_W];
      result[index*STEP_SEGMENT_W+:STEP_SEGMENT_W] = borrow ? segment - 1'b1 : segment;
      borrow = borrow && segment == '0;
    end
    return result;
  endfunction

  // The hit side carries the widening and the sweep, so each cluster needs compares only. The
  // window of the larger width is the union of the windows of both widths, and each bound of a
  // window is the larger or smaller of two, one without the sweep difference and one with it.
  function automatic logic within_sweep(input window_t window, input sweep_t reach);
    logic own_width;
    logic peak_width;
    own_width = (reach.own_late <= window.peak || reach.own_late_base <= window.base) &&
        (reach.own_early >= window.peak || reach.own_early_base >= window.base);
    peak_width = (reach.late <= window.peak_up || reach.late_base <= window.base_up) &&
        (reach.early >= window.peak_down || reach.early_base >= window.base_down);
    return own_width || peak_width;
  endfunction

  function automatic logic dm_above(input logic [DM_W-1:0] dm_low,
                                    input logic signed [WIDE_DM_W-1:0] dm_up);
    return signed'(WIDE_DM_W'({1'b0, dm_low})) <= dm_up;
  endfunction

  function automatic logic dm_below(input logic [DM_W-1:0] dm_high,
                                    input logic signed [WIDE_DM_W-1:0] dm_down);
    return signed'(WIDE_DM_W'({1'b0, dm_high})) >= dm_down;
  endfunction

  function automatic logic covered(input cover_t parts);
    return parts.dm_low && parts.dm_high && (parts.near_low && parts.near_high || parts.window);
  endfunction

  // Move a window back by a number of whole blocks
  function automatic window_t shifted(input window_t window, input offset_t distance);
    shifted.peak = window.peak - distance;
    shifted.peak_up = window.peak_up - distance;
    shifted.peak_down = window.peak_down - distance;
    shifted.base = window.base - distance;
    shifted.base_up = window.base_up - distance;
    shifted.base_down = window.base_down - distance;
  endfunction

  // A cluster carried over many blocks can start further back than a record offset reaches
  function automatic logic signed [RECORD_W-1:0] offset(input logic signed [EARLY_W-1:0] time_rel,
                                                        input logic signed [REL_W-1:0] peak);
    logic signed [EARLY_W:0] difference;
    difference = (EARLY_W + 1)'(time_rel) - (EARLY_W + 1)'(peak);
    if (difference < -(EARLY_W + 1)'(2 ** (RECORD_W - 1))) return {1'b1, {(RECORD_W - 1) {1'b0}}};
    return RECORD_W'(difference);
  endfunction

  // Move the start of a range one pass back, stopping at the floor
  function automatic logic signed [EARLY_W-1:0] earlier(input logic signed [EARLY_W-1:0] time_low,
                                                        input logic [BLOCK_W:0] length);
    logic signed [EARLY_W-1:0] distance;
    distance = signed'(EARLY_W'(length));
    if (time_low < EARLY_FLOOR + distance) return EARLY_FLOOR;
    return time_low - distance;
  endfunction

endpackage

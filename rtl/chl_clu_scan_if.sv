// Scanned record of clustering and its compare results

interface chl_clu_scan_if;
  import chl_pkg::*;
  import chl_clu_pkg::*;

  // Record in the pick stage
  logic valid;
  hit_t hit;
  window_t window;
  logic stale;
  logic [MAX_CLUSTERS-1:0] match;
  logic [MAX_CLUSTERS-1:0] short_match;
  logic [MAX_CLUSTERS-1:0] dm_passed;
  logic span;

  // What the scan did with it
  logic consume;
  logic block_start;
  logic take_hit;
  logic opens;
  logic [MAX_CLUSTERS-1:0] take_hot;
  logic take_peak;

  modport compare(
      output valid,
      output hit,
      output window,
      output stale,
      output match,
      output short_match,
      output dm_passed,
      output span,
      input consume,
      input block_start,
      input take_hit,
      input opens,
      input take_hot,
      input take_peak
  );

  modport scan(
      input valid,
      input hit,
      input stale,
      input match,
      input short_match,
      input dm_passed,
      input span,
      output consume,
      output block_start,
      output take_hit,
      output opens
  );

  modport update(
      input hit,
      input window,
      input match,
      input short_match,
      input block_start,
      input take_hit,
      input opens,
      output take_hot,
      output take_peak
  );

  modport monitor(
      input valid,
      input hit,
      input window,
      input stale,
      input match,
      input short_match,
      input dm_passed,
      input span,
      input consume,
      input block_start,
      input take_hit,
      input opens,
      input take_hot,
      input take_peak
  );
endinterface

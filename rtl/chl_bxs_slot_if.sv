// Boxcar search block slots

interface chl_bxs_slot_if;
  import chl_pkg::*;
  import chl_bxs_pkg::*;

  // Block of each slot
  logic [TIER_W-1:0] tier[2];
  logic [INDEX_W-1:0] index[2];
  logic [1:0] flush;

  // Rules of each slot's pass
  logic [1:0] close;
  logic [1:0] span_valid;
  logic [SPAN_GAP_W-1:0] span_gap[2];
  logic [1:0] tier_span;
  logic [1:0] tier_span_all;
  logic [SPAN_LIMIT_W-1:0] tier_span_limit[2];

  modport source(
      output tier,
      output index,
      output flush,
      output close,
      output span_valid,
      output span_gap,
      output tier_span,
      output tier_span_all,
      output tier_span_limit
  );
  modport search(
      input tier,
      input close,
      input span_valid,
      input span_gap,
      input tier_span,
      input tier_span_all,
      input tier_span_limit
  );
  modport staging(input tier, input index, input flush);
endinterface

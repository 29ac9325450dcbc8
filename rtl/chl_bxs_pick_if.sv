// Boxcar search picks

interface chl_bxs_pick_if;
  import chl_pkg::*;
  import chl_bxs_pkg::*;

  // Sample leaving the last stage
  logic valid;
  logic last;
  logic block_last;
  logic [DM_W-1:0] dm;
  logic [SWEEP_W-1:0] sweep;
  logic [BLOCK_W-1:0] time_offset;
  logic fault;
  logic slot;

  // Best width of that sample
  logic hit;
  logic [WIDTH_CODE_W-1:0] code;
  logic [EXCESS_W-1:0] excess;
  logic [DIVISOR_W-1:0] divisor;

  modport source(
      output valid,
      output last,
      output block_last,
      output dm,
      output sweep,
      output time_offset,
      output fault,
      output slot,
      output hit,
      output code,
      output excess,
      output divisor
  );
  modport sink(
      input valid,
      input last,
      input block_last,
      input dm,
      input sweep,
      input time_offset,
      input fault,
      input slot,
      input hit,
      input code,
      input excess,
      input divisor
  );
endinterface

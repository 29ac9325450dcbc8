// Hits and scan markers from the boxcar search to clustering

interface chl_hit_if;
  import chl_pkg::*;

  logic valid;
  logic ready;
  hit_t hit;

  modport source(output valid, output hit, input ready);
  modport sink(input valid, input hit, output ready);
  modport monitor(input valid, input hit, input ready);
endinterface

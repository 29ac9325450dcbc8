// Released candidates from clustering to output

interface chl_cand_if;
  import chl_pkg::*;

  logic valid;
  logic ready;
  cand_t cand;

  modport source(output valid, output cand, input ready);
  modport sink(input valid, input cand, output ready);
  modport monitor(input valid, input cand, input ready);
endinterface

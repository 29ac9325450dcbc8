// Dedispersed samples from stage 2 to the boxcar search

interface chl_dd_if;
  import chl_pkg::*;

  logic valid;
  logic ready;
  dd_sample_t sample;

  modport source(output valid, output sample, input ready);
  modport sink(input valid, input sample, output ready);
  modport monitor(input valid, input sample, input ready);
endinterface

// Normalizer to corner turn stream

interface chl_norm_if;
  import chl_pkg::*;

  logic valid;
  logic ready;
  norm_beat_t beat;

  modport source(output valid, output beat, input ready);
  modport sink(input valid, input beat, output ready);
  modport monitor(input valid, input beat, input ready);
endinterface

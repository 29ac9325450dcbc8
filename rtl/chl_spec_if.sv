// Ingest to normalizer stream

interface chl_spec_if;
  import chl_pkg::*;

  logic valid;
  logic ready;
  spec_beat_t beat;

  modport source(output valid, output beat, input ready);
  modport sink(input valid, input beat, output ready);
  modport monitor(input valid, input beat, input ready);
endinterface

// Short list of clustering

interface chl_clu_short_if;
  import chl_pkg::*;
  import chl_clu_pkg::*;

  entry_t entry[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] valid;

  modport store(output entry, output valid);
  modport view(input entry, input valid);
endinterface

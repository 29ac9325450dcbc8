// Open clusters of clustering

interface chl_clu_cluster_if;
  import chl_pkg::*;
  import chl_clu_pkg::*;

  cluster_t cluster[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] open_mask;
  logic [MAX_CLUSTERS-1:0] parked_mask;

  modport store(output cluster, output open_mask, output parked_mask);
  modport view(input cluster, input open_mask, input parked_mask);
endinterface

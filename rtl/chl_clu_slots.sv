// Cluster slots of clustering

module chl_clu_slots
  import chl_pkg::*;
  import chl_clu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] delta_t,
    input logic [BLOCK_W:0] pass_length,
    input logic reopen_start,
    input logic close_step,
    input logic park,
    input logic vetoed_done,
    input logic [MAX_CLUSTERS-1:0] pick_mask,
    input logic load,
    input logic [MAX_CLUSTERS-1:0] load_hot,
    input logic load_parked,
    input cluster_t load_cluster,
    chl_clu_scan_if.update scan,
    chl_clu_cluster_if.store clusters,
    output logic [MAX_CLUSTERS-1:0] pick_hot,
    output cluster_t picked,
    output logic pick_carries,
    output logic pick_parked,
    output logic free_none,
    output logic joins_carried
);

  logic [WIDE_DM_W-1:0] hit_dm;
  logic signed [WIDE_REL_W-1:0] hit_time;
  logic [MAX_CLUSTERS-1:0] free_mask;
  logic [MAX_CLUSTERS-1:0] join_hot;
  logic [MAX_CLUSTERS-1:0] open_hot;
  logic [MAX_CLUSTERS-1:0] peak_raised;
  logic [MAX_CLUSTERS-1:0] carried_mask;
  logic signed [WIDE_REL_W-1:0] carry_edge;
  logic [MAX_CLUSTERS-1:0] carry_mask;
  logic [MAX_CLUSTERS-1:0] select_hot;

  assign hit_dm = WIDE_DM_W'(scan.hit.dm);
  assign hit_time = WIDE_REL_W'(scan.hit.time_offset);

  // Pick the joined or opened slot
  assign free_mask = ~clusters.open_mask & ~clusters.parked_mask;
  assign free_none = free_mask == '0;
  assign join_hot = first(scan.match);
  assign open_hot = first(free_mask);
  assign scan.take_hot = scan.opens ? open_hot : join_hot;
  assign scan.take_peak = scan.opens || (join_hot & peak_raised) != '0;

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      peak_raised[k]  = scan.hit.snr > clusters.cluster[k].peak_snr;
      carried_mask[k] = clusters.cluster[k].carried;
    end
  end

  assign joins_carried = (join_hot & carried_mask) != '0;

  // Pick one cluster for a close or a drop, which never fall in the same cycle. Keep the pick
  // one-hot, so that no encoder and decoder lie on the park decision.
  assign pick_hot = first(pick_mask);

  // Read the loaded slot for the context save beside the pick, not through it, so that the
  // swap pointer stays off the park decision and the close path
  assign select_hot = pick_hot | load_hot;

  // Find every cluster whose peak lies in the pass and whose time range reaches within DELTA_T
  // of its end, so the park decision needs no compare after the pick
  always_ff @(posedge clk) carry_edge <= WIDE_REL_W'(pass_length) - WIDE_REL_W'(delta_t);

  always_comb begin
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      carry_mask[k] = !clusters.cluster[k].peak_time[REL_W-1] &&
          WIDE_REL_W'(clusters.cluster[k].range.time_high) >= carry_edge;
    end
  end

  assign pick_carries = (pick_hot & carry_mask) != '0;
  assign pick_parked  = (select_hot & clusters.parked_mask) != '0;

  always_comb begin
    picked = '0;
    for (int k = 0; k < MAX_CLUSTERS; k++) begin
      picked = picked | (clusters.cluster[k] & {$bits(cluster_t) {select_hot[k]}});
    end
  end

  // Update the open and parked slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clusters.open_mask   <= '0;
      clusters.parked_mask <= '0;
    end else if (load) begin
      clusters.parked_mask <= load_parked ? clusters.parked_mask | load_hot :
          clusters.parked_mask & ~load_hot;
    end else if (reopen_start) begin
      clusters.open_mask   <= clusters.open_mask | clusters.parked_mask;
      clusters.parked_mask <= '0;
    end else if (close_step) begin
      clusters.open_mask <= clusters.open_mask & ~pick_hot;
      clusters.parked_mask <= park ? clusters.parked_mask | pick_hot :
          clusters.parked_mask & ~pick_hot;
    end else if (vetoed_done) begin
      clusters.parked_mask <= '0;
    end else if (scan.opens) begin
      clusters.open_mask <= clusters.open_mask | open_hot;
    end
  end

  // Update the clusters field by field. An opened cluster takes each field from the hit, as a
  // joined one does where the hit widens a range or raises the peak, so both share one source.
  // Every free slot takes the fields of a taken hit, not only the one the hit opens, so that the
  // open decision, which waits on every compare, stays off the field enables. Nothing reads a
  // free slot before it opens.
  for (genvar k = 0; k < MAX_CLUSTERS; k++) begin : g_cluster
    logic reopen;
    logic opens;
    logic joins;
    logic set_peak;

    assign reopen = reopen_start && clusters.parked_mask[k];
    assign opens = scan.take_hit && free_mask[k];
    assign joins = scan.take_hit && join_hot[k];
    assign set_peak = opens || joins && peak_raised[k];

    // The load pick is empty outside a context load, so it alone selects the slot
    always_ff @(posedge clk) begin
      if (load_hot[k]) begin
        clusters.cluster[k] <= load_cluster;
      end else if (reopen) begin
        clusters.cluster[k].carried <= 1'b1;
        clusters.cluster[k].range.time_low <= earlier(
            clusters.cluster[k].range.time_low, pass_length
        );
        clusters.cluster[k].range.time_high <= clusters.cluster[k].range.time_high - REL_W'(pass_length);
        clusters.cluster[k].peak_time <= clusters.cluster[k].peak_time - REL_W'(pass_length);
        clusters.cluster[k].window <= shifted(clusters.cluster[k].window, WINDOW_W'(pass_length));
      end else begin
        if (opens || joins && hit_dm < WIDE_DM_W'(clusters.cluster[k].range.dm_low)) begin
          clusters.cluster[k].range.dm_low <= scan.hit.dm;
        end
        if (opens || joins && hit_dm > WIDE_DM_W'(clusters.cluster[k].range.dm_high)) begin
          clusters.cluster[k].range.dm_high <= scan.hit.dm;
          clusters.cluster[k].sweep_high <= scan.hit.sweep;
        end
        if (opens || joins && EARLY_W'(hit_time) < clusters.cluster[k].range.time_low) begin
          clusters.cluster[k].range.time_low <= EARLY_W'(hit_time);
        end
        if (opens || joins && hit_time > WIDE_REL_W'(clusters.cluster[k].range.time_high)) begin
          clusters.cluster[k].range.time_high <= REL_W'(hit_time);
        end
        if (opens) begin
          clusters.cluster[k].carried <= 1'b0;
          clusters.cluster[k].hits <= HITS_W'(1);
        end else if (joins && clusters.cluster[k].hits != '1) begin
          clusters.cluster[k].hits <= clusters.cluster[k].hits + 1'b1;
        end
        if (opens || joins)
          clusters.cluster[k].fault <= scan.hit.fault || joins && clusters.cluster[k].fault;
        if (set_peak) begin
          clusters.cluster[k].peak_dm <= scan.hit.dm;
          clusters.cluster[k].peak_time <= REL_W'(hit_time);
          clusters.cluster[k].peak_code <= scan.hit.width_code;
          clusters.cluster[k].peak_snr <= scan.hit.snr;
          clusters.cluster[k].peak_sweep <= scan.hit.sweep;
          clusters.cluster[k].window <= scan.window;
        end
      end
    end
  end

endmodule

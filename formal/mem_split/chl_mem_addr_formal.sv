// Run splitter proof harness

module chl_mem_addr_formal
  import chl_pkg::*;
#(
    localparam int NUM_CHANNELS = 16,
    localparam int CLIENT_W = 2,
    localparam int LEN_W = $clog2(AXI_MAX_BURST)
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic run_valid,
    input mem_req_t run,
    input logic [CLIENT_W-1:0] run_client,
    input logic burst_ready
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_SHIFT = 12;
  localparam int POS_W = RING_POS_W + CHAN_W + 1;
  localparam int STEP_W = LEN_W + 1;
  localparam int RUNS = 8;
  localparam int RUN_PTR_W = $clog2(RUNS);

  logic run_ready;
  logic burst_valid;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [LEN_W-1:0] burst_len;
  logic [RUN_W-1:0] burst_beat;
  logic [TAG_W-1:0] burst_tag;
  logic [CLIENT_W-1:0] burst_client;
  logic burst_last;
  logic busy;

  chl_mem_addr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLIENT_W(CLIENT_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run(run),
      .run_client(run_client),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .burst_beat(burst_beat),
      .burst_tag(burst_tag),
      .burst_client(burst_client),
      .burst_last(burst_last),
      .busy(busy)
  );

  logic started = 1'b0;
  cfg_t cfg_held;

  // Accepted runs in order
  logic [POS_W-1:0] run_size[RUNS];
  logic [AXI_ADDR_W-1:0] run_base[RUNS];
  logic [POS_W-1:0] run_offset[RUNS];
  logic [RUN_W-1:0] run_beats[RUNS];
  logic [TAG_W-1:0] run_tag[RUNS];
  logic [CLIENT_W-1:0] run_owner[RUNS];
  logic [RUN_PTR_W:0] accepted;
  logic [RUN_PTR_W:0] finished;
  logic [RUN_PTR_W-1:0] head;

  // Progress through the run at the head
  logic in_run;
  logic [POS_W-1:0] position;
  logic [RUN_W-1:0] done;
  logic [AXI_ADDR_W-1:0] next_addr;

  logic [POS_W-1:0] size_of_run;
  logic [AXI_ADDR_W-1:0] base_of_run;
  logic [AXI_ADDR_W-1:0] expected_addr;
  logic accept;
  logic take;
  logic [STEP_W-1:0] beats;
  logic [AXI_ADDR_W-1:0] last_addr;
  logic [POS_W-1:0] start;
  logic [POS_W:0] reach;

  assign accept = run_valid && run_ready;
  assign take = burst_valid && burst_ready;
  assign head = RUN_PTR_W'(finished);
  assign beats = STEP_W'(burst_len) + 1'b1;
  assign last_addr = burst_addr + (AXI_ADDR_W'(burst_len) << BEAT_SHIFT);
  assign start = in_run ? position : run_offset[head];
  assign reach = (POS_W + 1)'(start) + (POS_W + 1)'(beats);
  assign expected_addr = in_run ? next_addr :
      run_base[head] + (AXI_ADDR_W'(run_offset[head]) << BEAT_SHIFT);

  always_comb begin
    if (run.ring == RING_CAND) begin
      size_of_run = POS_W'(cfg.cand_records);
      base_of_run = cfg.cand_base;
    end else if (run.ring == RING_S1 && run.tier == '0) begin
      size_of_run = POS_W'(cfg.s1_blocks) << 4;
      base_of_run = cfg.s1_base;
    end else if (run.ring == RING_S1) begin
      size_of_run = POS_W'(cfg.tier_s1_blocks[run.tier-1]) << 4;
      base_of_run = cfg.tier_s1_base[run.tier-1];
    end else if (run.tier == '0) begin
      size_of_run = POS_W'(cfg.tm_tiles) * POS_W'(NUM_CHANNELS);
      base_of_run = cfg.tm_base;
    end else begin
      size_of_run = POS_W'(cfg.tier_tm_tiles[run.tier-1]) * POS_W'(NUM_CHANNELS);
      base_of_run = cfg.tier_tm_base[run.tier-1];
    end
  end

  // Reset in the first cycle only, a fixed configuration with beat-aligned rings, and runs of
  // any tier that start inside their stream. Stage-1 runs use stream 0, which keeps the multiplier
  // out of the proof. Any beat-aligned ring base then stands for another stream's base.
  always_comb begin
    assume (rst_n == started);
    if (started) assume (cfg == cfg_held);
    assume (cfg.tm_base[BEAT_SHIFT-1:0] == '0);
    assume (cfg.s1_base[BEAT_SHIFT-1:0] == '0);
    assume (cfg.cand_base[BEAT_SHIFT-1:0] == '0);
    for (int t = 0; t < NUM_TIERS; t++) begin
      assume (cfg.tier_tm_base[t][BEAT_SHIFT-1:0] == '0);
      assume (cfg.tier_s1_base[t][BEAT_SHIFT-1:0] == '0);
    end
    if (run_valid) begin
      assume (run.ring != 2'd3);
      if (run.ring == RING_CAND) assume (run.tier == '0);
      assume (run.beats != '0);
      assume (run.stream == '0);
      assume (POS_W'(run.offset) < size_of_run);
    end
  end

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    cfg_held <= cfg;
  end

  // Follow runs and their bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      finished <= '0;
      in_run   <= 1'b0;
    end else begin
      if (accept) begin
        run_size[RUN_PTR_W'(accepted)] <= size_of_run;
        run_base[RUN_PTR_W'(accepted)] <= base_of_run;
        run_offset[RUN_PTR_W'(accepted)] <= POS_W'(run.offset);
        run_beats[RUN_PTR_W'(accepted)] <= run.beats;
        run_tag[RUN_PTR_W'(accepted)] <= run.tag;
        run_owner[RUN_PTR_W'(accepted)] <= run_client;
        accepted <= accepted + 1'b1;
      end
      if (take) begin
        in_run <= !burst_last;
        done <= (in_run ? done : '0) + RUN_W'(beats);
        position <= reach == (POS_W + 1)'(run_size[head]) ? '0 : POS_W'(reach);
        next_addr <= reach == (POS_W + 1)'(run_size[head]) ? run_base[head] :
            burst_addr + (AXI_ADDR_W'(beats) << BEAT_SHIFT);
        if (burst_last) finished <= finished + 1'b1;
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // No more runs in flight than followed
      assert (accepted - finished <= (RUN_PTR_W + 1)'(RUNS - 1));

      if (burst_valid) begin
        // A burst of an accepted run, beat-aligned, inside one 4 KB page
        assert (finished != accepted);
        assert (burst_addr[BEAT_SHIFT-1:0] == '0);
        assert (burst_addr[AXI_ADDR_W-1:PAGE_SHIFT] == last_addr[AXI_ADDR_W-1:PAGE_SHIFT]);

        // Never past the stream end, from the run's start, then on from where the last
        // burst ended, and back at the stream base after its end
        assert (reach <= (POS_W + 1)'(run_size[head]));
        assert (burst_addr == expected_addr);

        // Every beat of the run once, in order, and the last burst marked
        assert (burst_beat == (in_run ? done : '0));
        assert ((in_run ? done : '0) + RUN_W'(beats) <= run_beats[head]);
        assert (burst_last == ((in_run ? done : '0) + RUN_W'(beats) == run_beats[head]));
        assert (burst_tag == run_tag[head]);
        assert (burst_client == run_owner[head]);
      end
    end
  end

endmodule

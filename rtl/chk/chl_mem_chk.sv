// Memory engine checker

module chl_mem_chk
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    localparam int WR_CLIENTS = 6,
    localparam int WR_CLIENT_W = $clog2(WR_CLIENTS),
    localparam int CLIENTS = 2 + WR_CLIENTS
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    // Read address and data
    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic rvalid,
    input logic rready,
    input logic [AXI_ID_W-1:0] rid,

    // Write address, data and response
    input logic awvalid,
    input logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [AXI_ID_W-1:0] bid,

    // Clients, read clients first
    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0] req_ready,
    input mem_req_t [CLIENTS-1:0] req,
    input logic [WR_CLIENTS-1:0] data_valid,
    input logic [WR_CLIENTS-1:0] data_ready,
    input logic [WR_CLIENTS-1:0][AXI_DATA_W-1:0] data,
    input logic [WR_CLIENTS-1:0] ack_valid,
    input logic [WR_CLIENTS-1:0][3:0] ack_beats,

    // Tier clients
    input logic [NUM_TIERS-1:0][OFFSET_W-1:0] tier_offset,
    input logic [NUM_TIERS-1:0][PLACE_W-1:0] tier_first,
    input logic [NUM_TIERS-1:0][PLACE_W-1:0] tier_part,
    input logic [NUM_TIERS-1:0][AXI_STRB_W-1:0] tier_strb,

    // Read tracker deliveries
    input logic [1:0] rsp_valid,
    input logic [1:0][$clog2(RD_SLOTS):0] rsp_slot,

    // Write queues
    input logic aw_queue_push,
    input logic aw_queue_pop,
    input logic aw_queue_full,
    input logic aw_queue_empty,
    input logic order_push,
    input logic order_pop,
    input logic order_full,
    input logic order_empty,
    input logic out_push,
    input logic out_pop,
    input logic out_full,
    input logic out_empty,

    // Write tracker bursts, beats and acknowledgements
    input cfg_t cfg,
    input logic burst_valid,
    input logic burst_ready,
    input logic [AXI_ADDR_W-1:0] burst_addr,
    input logic [$clog2(AXI_MAX_BURST)-1:0] burst_len,
    input logic [TAG_W-1:0] burst_tag,
    input logic [WR_CLIENT_W-1:0] burst_client,
    input logic burst_refused,
    input logic beat_valid,
    input logic beat_ready,
    input logic [AXI_DATA_W-1:0] beat,
    input logic [WR_CLIENTS-1:0] wr_ack_valid,
    input logic [WR_CLIENTS-1:0][TAG_W-1:0] wr_ack_tag,
    input logic [WR_CLIENTS-1:0][$clog2(AXI_MAX_BURST):0] wr_ack_beats,
    input logic [WR_CLIENTS-1:0] wr_ack_error,
    input logic wr_idle,
    input logic wr_timeout_event,

    // Write runs and the bursts they are split into
    input logic run_valid,
    input logic run_ready,
    input mem_req_t run,
    input logic [WR_CLIENT_W-1:0] run_client,
    input logic [RUN_W-1:0] burst_beat,
    input logic burst_last
);

  localparam int RD_ID_W = $clog2(RD_SLOTS);
  localparam int PAGE_SHIFT = 12;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  // Bus-level open bursts, counted by beat
  logic [RD_SLOTS-1:0] rd_open;
  logic [AXI_LEN_W-1:0] rd_len[RD_SLOTS];
  logic [AXI_LEN_W:0] rd_beats[RD_SLOTS];
  logic [WR_SLOTS-1:0] wr_open;
  logic [$clog2(RD_SLOTS+1)-1:0] rd_open_count;
  logic [$clog2(WR_SLOTS+1)-1:0] wr_open_count;

  // Byte lanes and tier of each burst, from its run to its W beats
  localparam int RUNS = 8;
  localparam int RUN_PTR_W = $clog2(RUNS);
  logic [AXI_STRB_W-1:0] run_strobe_queue[RUNS];
  logic [TIER_W-1:0] run_tier_queue[RUNS];
  logic [RUN_PTR_W-1:0] run_head;
  logic [AXI_STRB_W-1:0] burst_queue_strobe[WR_SLOTS];
  logic [TIER_W-1:0] burst_queue_tier[WR_SLOTS];
  logic [$clog2(WR_SLOTS)-1:0] burst_head;

  // AW lengths in order, for the W beats
  logic [AXI_LEN_W-1:0] aw_lens[WR_SLOTS];
  logic [AXI_STRB_W-1:0] aw_strobes[WR_SLOTS];
  logic [$clog2(WR_SLOTS)-1:0] aw_head;
  logic [$clog2(WR_SLOTS)-1:0] aw_tail;
  logic [$clog2(WR_SLOTS+1)-1:0] aw_pending;
  logic [AXI_LEN_W:0] w_count;

  // Deliveries per read slot since its AR
  logic [AXI_LEN_W:0] delivered[RD_SLOTS];
  logic [RD_SLOTS-1:0] delivered_seen;

  function automatic logic in_range(input logic [AXI_ID_W-1:0] id, input int slots);
    return int'(id) < slots;
  endfunction

  function automatic logic page_safe(input logic [AXI_ADDR_W-1:0] addr,
                                     input logic [AXI_LEN_W-1:0] len);
    logic [AXI_ADDR_W-1:0] last;
    last = addr + (AXI_ADDR_W'(len) << BEAT_SHIFT);
    return last[AXI_ADDR_W-1:PAGE_SHIFT] == addr[AXI_ADDR_W-1:PAGE_SHIFT];
  endfunction

  // Track open bursts and W order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      wr_open <= '0;
      aw_head <= '0;
      aw_tail <= '0;
      aw_pending <= '0;
      w_count <= '0;
      delivered_seen <= '0;
    end else begin
      if (arvalid && arready) begin
        rd_open[RD_ID_W'(arid)] <= 1'b1;
        rd_len[RD_ID_W'(arid)] <= arlen;
        rd_beats[RD_ID_W'(arid)] <= '0;
        delivered[RD_ID_W'(arid)] <= '0;
        delivered_seen[RD_ID_W'(arid)] <= 1'b1;
      end
      if (rvalid && rready && in_range(rid, RD_SLOTS) && rd_open[RD_ID_W'(rid)]) begin
        rd_beats[RD_ID_W'(rid)] <= rd_beats[RD_ID_W'(rid)] + 1'b1;
        if (rd_beats[RD_ID_W'(rid)] == (AXI_LEN_W + 1)'(rd_len[RD_ID_W'(rid)])) begin
          rd_open[RD_ID_W'(rid)] <= 1'b0;
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (rsp_valid[c] && !rsp_slot[c][RD_ID_W]) begin
          delivered[rsp_slot[c][RD_ID_W-1:0]] <= delivered[rsp_slot[c][RD_ID_W-1:0]] + 1'b1;
        end
      end
      if (awvalid && awready) begin
        wr_open[awid[$clog2(WR_SLOTS)-1:0]] <= 1'b1;
        aw_lens[aw_tail] <= awlen;
        aw_strobes[aw_tail] <= burst_queue_strobe[burst_head];
        aw_tail <= aw_tail + 1'b1;
      end
      if (bvalid && bready && in_range(bid, WR_SLOTS)) begin
        wr_open[bid[$clog2(WR_SLOTS)-1:0]] <= 1'b0;
      end
      if (wvalid && wready) begin
        w_count <= wlast ? '0 : w_count + 1'b1;
        if (wlast) aw_head <= aw_head + 1'b1;
      end
      aw_pending <= aw_pending + (awvalid && awready) - (wvalid && wready && wlast);
    end
  end

  always_comb begin
    rd_open_count = '0;
    wr_open_count = '0;
    for (int s = 0; s < RD_SLOTS; s++) rd_open_count += rd_open[s];
    for (int s = 0; s < WR_SLOTS; s++) wr_open_count += wr_open[s];
  end

  // Write tracker model: staged beats and accepted bursts in order, and bursts owed an
  // acknowledgement. Tags need not be unique, so an acknowledgement may answer any owed
  // burst of its client with the same tag and length.
  localparam int WR_ID_W = $clog2(WR_SLOTS);
  localparam int LEN_W = $clog2(AXI_MAX_BURST);
  localparam int BEAT_DEPTH = 2 * WR_SLOTS * AXI_MAX_BURST;
  localparam int BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int OWED = 2 * WR_SLOTS;
  localparam int OWED_W = $clog2(OWED);
  localparam int ACK_WAIT = 2 * WR_SLOTS + 4;
  localparam int TIMER_W = $bits(cfg.mem_timeout);

  logic [AXI_DATA_W-1:0] beat_queue[BEAT_DEPTH];
  logic [BEAT_PTR_W-1:0] beat_head;
  logic [BEAT_PTR_W-1:0] beat_tail;
  logic [BEAT_PTR_W:0] beat_level;
  logic [AXI_ADDR_W-1:0] burst_queue_addr[WR_SLOTS];
  logic [LEN_W-1:0] burst_queue_len[WR_SLOTS];
  logic [OWED_W-1:0] burst_queue_entry[WR_SLOTS];
  logic [WR_ID_W-1:0] burst_tail;
  logic [WR_ID_W:0] burst_level;
  logic [WR_ID_W:0] staged_level;
  logic staging_refused;
  logic staging_open;
  logic [LEN_W:0] staging_left;

  logic [OWED-1:0] owed;
  logic [OWED-1:0] owed_refused;
  logic [OWED-1:0] owed_answered;
  logic [OWED-1:0] owed_issued;
  logic [WR_ID_W-1:0] owed_id[OWED];
  logic [1:0] owed_rank[OWED];
  logic [TAG_W-1:0] owed_tag[OWED];
  logic [WR_CLIENT_W-1:0] owed_client[OWED];
  logic [LEN_W:0] owed_beats[OWED];
  logic [OWED-1:0] owed_free;
  logic [OWED_W-1:0] owed_pick;
  logic [WR_CLIENTS-1:0] ack_found;
  logic [WR_CLIENTS-1:0][OWED_W-1:0] ack_entry;
  logic [OWED-1:0] acked;

  // Bus view of each write ID: the burst it carries, its age and its timeout
  logic [OWED_W-1:0] id_entry[WR_SLOTS];
  logic [WR_SLOTS-1:0] id_owed;
  logic [TIMER_W:0] id_age[WR_SLOTS];
  logic [TIMER_W-1:0] id_timeout[WR_SLOTS];
  logic [AXI_ADDR_W-1:0] aw_head_addr;
  logic [LEN_W-1:0] aw_head_len;
  logic refused_waiting;
  logic [OWED_W-1:0] refused_entry;
  logic [$clog2(ACK_WAIT+2)-1:0] refused_age;
  logic b_open;
  logic [OWED_W-1:0] b_entry;
  logic [WR_CLIENT_W-1:0] b_client;
  logic [TAG_W-1:0] b_tag;

  assign aw_head_addr = burst_queue_addr[burst_head];
  assign aw_head_len = burst_queue_len[burst_head];
  assign b_open = bvalid && in_range(bid, WR_SLOTS) && wr_open[bid[WR_ID_W-1:0]];
  assign b_entry = id_entry[bid[WR_ID_W-1:0]];
  assign b_client = owed_client[b_entry];
  assign b_tag = owed_tag[b_entry];

  // Find a free entry and the entry each acknowledgement answers. Where several owed bursts
  // match, prefer one with its response in, then one that ran out, then a refused one.
  always_comb begin
    owed_free = ~owed;
    owed_pick = '0;
    for (int e = OWED - 1; e >= 0; e--) if (owed_free[e]) owed_pick = OWED_W'(e);
    for (int e = 0; e < OWED; e++) begin
      if (owed_answered[e]) owed_rank[e] = 2'd3;
      else if (owed_issued[e] && id_timeout[owed_id[e]] != '0 &&
               id_age[owed_id[e]] >= (TIMER_W + 1)'(id_timeout[owed_id[e]]))
        owed_rank[e] = 2'd2;
      else if (owed_refused[e]) owed_rank[e] = 2'd1;
      else owed_rank[e] = 2'd0;
    end
    acked = '0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      ack_found[c] = 1'b0;
      ack_entry[c] = '0;
      for (int e = OWED - 1; e >= 0; e--) begin
        if (owed[e] && !acked[e] && owed_client[e] == WR_CLIENT_W'(c) && owed_tag[e] == wr_ack_tag[c] &&
            owed_beats[e] == wr_ack_beats[c] && (!owed_refused[e] || wr_ack_error[c]) &&
            !(ack_found[c] && owed_rank[ack_entry[c]] > owed_rank[e])) begin
          ack_found[c] = 1'b1;
          ack_entry[c] = OWED_W'(e);
        end
      end
      if (wr_ack_valid[c] && ack_found[c]) acked[ack_entry[c]] = 1'b1;
    end
  end

  // Follow write bursts from the splitter to their acknowledgement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_head <= '0;
      beat_tail <= '0;
      beat_level <= '0;
      burst_head <= '0;
      burst_tail <= '0;
      burst_level <= '0;
      staged_level <= '0;
      staging_open <= 1'b0;
      owed <= '0;
      refused_waiting <= 1'b0;
      id_owed <= '0;
    end else begin
      if (burst_valid && burst_ready) begin
        staging_open <= 1'b1;
        staging_refused <= burst_refused;
        staging_left <= (LEN_W + 1)'(burst_len) + 1'b1;
        owed[owed_pick] <= 1'b1;
        owed_refused[owed_pick] <= burst_refused;
        owed_answered[owed_pick] <= 1'b0;
        owed_issued[owed_pick] <= 1'b0;
        owed_tag[owed_pick] <= burst_tag;
        owed_client[owed_pick] <= burst_client;
        owed_beats[owed_pick] <= (LEN_W + 1)'(burst_len) + 1'b1;
        if (!burst_refused) begin
          burst_queue_addr[burst_tail] <= burst_addr;
          burst_queue_len[burst_tail] <= burst_len;
          burst_queue_entry[burst_tail] <= owed_pick;
          burst_queue_strobe[burst_tail] <= run_strobe_queue[run_head];
          burst_queue_tier[burst_tail] <= run_tier_queue[run_head];
          burst_tail <= burst_tail + 1'b1;
        end else begin
          refused_entry <= owed_pick;
        end
      end
      if (beat_valid && beat_ready) begin
        staging_left <= staging_left - 1'b1;
        if (staging_left == (LEN_W + 1)'(1)) begin
          staging_open <= 1'b0;
          if (staging_refused) begin
            refused_waiting <= 1'b1;
            refused_age <= '0;
          end
        end
        if (!staging_refused) begin
          beat_queue[beat_tail] <= beat;
          beat_tail <= beat_tail + 1'b1;
        end
      end
      beat_level <= beat_level + (BEAT_PTR_W + 1)'(beat_valid && beat_ready && !staging_refused) -
          (BEAT_PTR_W + 1)'(wvalid && wready);
      if (wvalid && wready) beat_head <= beat_head + 1'b1;
      burst_level <= burst_level + (WR_ID_W + 1)'(burst_valid && burst_ready && !burst_refused) -
          (WR_ID_W + 1)'(awvalid && awready);
      staged_level <= staged_level + (WR_ID_W + 1)'(beat_valid && beat_ready && !staging_refused &&
          staging_left == (LEN_W + 1)'(1)) - (WR_ID_W + 1)'(awvalid && awready);
      if (awvalid && awready) begin
        burst_head <= burst_head + 1'b1;
        id_age[awid[WR_ID_W-1:0]] <= '0;
        id_timeout[awid[WR_ID_W-1:0]] <= cfg.mem_timeout;
        id_entry[awid[WR_ID_W-1:0]] <= burst_queue_entry[burst_head];
        id_owed[awid[WR_ID_W-1:0]] <= 1'b1;
        owed_issued[burst_queue_entry[burst_head]] <= 1'b1;
        owed_id[burst_queue_entry[burst_head]] <= awid[WR_ID_W-1:0];
      end
      if (b_open && id_owed[bid[WR_ID_W-1:0]]) owed_answered[b_entry] <= 1'b1;
      for (int i = 0; i < WR_SLOTS; i++) begin
        if (wr_open[i] && id_age[i] != '1) id_age[i] <= id_age[i] + 1'b1;
        if (id_owed[i] && acked[id_entry[i]]) id_owed[i] <= 1'b0;
      end
      if (refused_waiting && int'(refused_age) <= ACK_WAIT) refused_age <= refused_age + 1'b1;
      if (refused_waiting && acked[refused_entry]) refused_waiting <= 1'b0;
      owed <= (owed & ~acked) | (burst_valid && burst_ready ? OWED'(1) << owed_pick : '0);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Channels quiet from the second reset cycle on. The flag starts clear in
  // simulation, so the first edge, before any flop is reset, is not checked.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && reset_seen |->
                   !arvalid && !awvalid && !wvalid && !rready && !bready);
  a_ready_high :
  assert property (@(posedge clk) rst_n |-> rready && bready);

  // Valid held and payload stable until ready
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));
  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));
  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wlast));

  // Burst legality
  a_ar_legal :
  assert property (arvalid |->
                   arlen < AXI_LEN_W'(AXI_MAX_BURST) && arsize == 3'(BEAT_SHIFT) &&
                   arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000 &&
                   araddr[BEAT_SHIFT-1:0] == '0 && page_safe(
      araddr, arlen
  ));
  a_aw_legal :
  assert property (awvalid |->
                   awlen < AXI_LEN_W'(AXI_MAX_BURST) && awsize == 3'(BEAT_SHIFT) &&
                   awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000 &&
                   awaddr[BEAT_SHIFT-1:0] == '0 && page_safe(
      awaddr, awlen
  ));
  a_wstrb :
  assert property (wvalid |-> wstrb == aw_strobes[aw_head]);
  a_wstrb_idle :
  assert property (!wvalid |-> wstrb == '0);

  // One burst per ID, within the slot counts
  a_arid_range :
  assert property (arvalid |-> in_range(arid, RD_SLOTS));
  a_awid_range :
  assert property (awvalid |-> in_range(awid, WR_SLOTS));
  a_arid_unique :
  assert property (arvalid && arready |-> !rd_open[RD_ID_W'(arid)]);
  a_awid_unique :
  assert property (awvalid && awready |-> !wr_open[awid[$clog2(WR_SLOTS)-1:0]]);
  a_rd_outstanding :
  assert property (int'(rd_open_count) <= RD_SLOTS);
  a_wr_outstanding :
  assert property (int'(wr_open_count) <= WR_SLOTS);

  // Idle only with no burst open on either side
  a_idle_nothing_open :
  assert property ($past(rst_n) && idle |-> $past(rd_open == '0 && wr_open == '0));

  // W beats follow AW order and length
  a_w_after_aw :
  assert property (wvalid |-> aw_pending != '0);
  a_w_last :
  assert property (wvalid |-> wlast == (w_count == (AXI_LEN_W + 1)'(aw_lens[aw_head])));

  // Read tracker delivers each beat of a burst once
  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_delivery
    a_delivered_bound :
    assert property (delivered_seen[s] |-> delivered[s] <= (AXI_LEN_W + 1)'(rd_len[s]) + 1'b1);
    a_delivered_complete :
    assert property (arvalid && arready && arid == AXI_ID_W'(s) && delivered_seen[s] |->
                     delivered[s] == (AXI_LEN_W + 1)'(rd_len[s]) + 1'b1);
  end

  a_one_delivery_per_slot :
  assert property (rsp_valid[0] && rsp_valid[1] |->
                   rsp_slot[0] != rsp_slot[1] || rsp_slot[0][RD_ID_W]);

  // Client handshakes
  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    a_req_stable :
    assert property (req_valid[c] && !req_ready[c] |=> req_valid[c] && $stable(req[c]));
    a_req_beats :
    assert property (req_valid[c] |-> req[c].beats != '0 && req[c].ring != 2'd3);
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_write_client
    a_data_stable :
    assert property (data_valid[c] && !data_ready[c] |=> data_valid[c] && $stable(data[c]));
    a_ack_beats :
    assert property (ack_valid[c] |-> ack_beats[c] >= 4'd1 && ack_beats[c] <= 4'(AXI_MAX_BURST));
  end

  a_one_data_client :
  assert property ($onehot0(data_ready));

  // Queues never overflow or underflow
  a_aw_queue :
  assert property (!(aw_queue_push && aw_queue_full) && !(aw_queue_pop && aw_queue_empty));
  a_order :
  assert property (!(order_push && order_full) && !(order_pop && order_empty));
  a_out :
  assert property (!(out_push && out_full && !out_pop) && !(out_pop && out_empty));

  // Write tracker: AW carries the accepted bursts in order, W their staged beats
  a_wr_aw_order :
  assert property (awvalid |->
                   burst_level != '0 && awaddr == aw_head_addr &&
                   awlen == AXI_LEN_W'(aw_head_len));
  a_wr_aw_staged :
  assert property (awvalid |-> staged_level != '0);
  a_wr_w_order :
  assert property (wvalid |-> beat_level != '0 && wdata == beat_queue[beat_head]);
  a_wr_owed_room :
  assert property (burst_valid && burst_ready |-> owed_free != '0);

  // Each acknowledgement answers an owed burst of its client once, refused bursts as failed
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_ack
    a_wr_ack_owed :
    assert property (wr_ack_valid[c] |-> ack_found[c]);
  end

  // A response is acknowledged two cycles later unless a timeout is raised with it
  a_wr_ack_after_b :
  assert property (b_open && id_owed[bid[WR_ID_W-1:0]] && !wr_timeout_event |->
                   ##2 wr_ack_valid[$past(
      b_client, 2
  )] && wr_ack_tag[$past(
      b_client, 2
  )] == $past(
      b_tag, 2
  ));

  // A burst that ran out, and a refused burst, are acknowledged soon after
  for (genvar i = 0; i < WR_SLOTS; i++) begin : g_ack_timeout
    a_wr_ack_timeout :
    assert property (wr_open[i] && id_timeout[i] != '0 &&
                     id_age[i] > (TIMER_W + 1)'(id_timeout[i]) + (TIMER_W + 1)'(ACK_WAIT) |->
                     !id_owed[i]);
  end
  a_wr_refused_ack :
  assert property (refused_waiting |-> int'(refused_age) <= ACK_WAIT);

  // Idle only with every burst written and acknowledged
  a_wr_idle :
  assert property (wr_idle |->
                   (owed & ~acked) == '0 && beat_level == '0 && burst_level == '0 &&
                   !staging_open);

  // Write splitter model: each run's bursts from its start address, beat by beat, back at
  // the stream base past the stream end
  localparam int POS_W = RING_POS_W + CHAN_W + 1;
  localparam int S1_SLOT_BYTES = 512;

  logic [AXI_ADDR_W-1:0] run_base_queue[RUNS];
  logic [POS_W-1:0] run_size_queue[RUNS];
  logic [POS_W-1:0] run_offset_queue[RUNS];
  logic [RUN_W-1:0] run_beats_queue[RUNS];
  logic [TAG_W-1:0] run_tag_queue[RUNS];
  logic [WR_CLIENT_W-1:0] run_client_queue[RUNS];
  logic [AXI_STRB_W-1:0] new_run_strobe;
  logic [TIER_W-1:0] new_run_tier;
  logic [AXI_STRB_W-1:0] active_strobe;
  logic [RUN_PTR_W:0] runs_accepted;
  logic [RUN_PTR_W:0] runs_finished;
  logic [AXI_ADDR_W-1:0] new_run_base;
  logic [POS_W-1:0] new_run_size;
  logic split_in_run;
  logic [POS_W-1:0] split_position;
  logic [RUN_W-1:0] split_done;
  logic [AXI_ADDR_W-1:0] split_next_addr;
  logic [POS_W-1:0] split_start;
  logic [RUN_W-1:0] split_done_before;
  logic [LEN_W:0] split_beats;
  logic [POS_W:0] split_reach;
  logic [AXI_ADDR_W-1:0] split_expected_addr;

  function automatic logic [RING_POS_W-1:0] ring_blocks(input logic [TIER_W-1:0] tier);
    return (tier == '0) ? cfg.s1_blocks : cfg.tier_s1_blocks[int'(tier)-1];
  endfunction

  function automatic logic [RING_POS_W-1:0] ring_tiles(input logic [TIER_W-1:0] tier);
    return (tier == '0) ? cfg.tm_tiles : cfg.tier_tm_tiles[int'(tier)-1];
  endfunction

  always_comb begin
    case (run.ring)
      RING_S1: begin
        new_run_size = POS_W'(ring_blocks(run.tier)) * POS_W'(AXI_MAX_BURST * 2);
        new_run_base = ((run.tier == '0) ? cfg.s1_base : cfg.tier_s1_base[int'(run.tier)-1]) +
            AXI_ADDR_W'(run.stream) * AXI_ADDR_W'(ring_blocks(run.tier)) *
            AXI_ADDR_W'(S1_SLOT_BYTES);
      end
      RING_CAND: begin
        new_run_size = POS_W'(cfg.cand_records);
        new_run_base = cfg.cand_base;
      end
      default: begin
        new_run_size = POS_W'(ring_tiles(run.tier)) * POS_W'(NUM_CHANNELS);
        new_run_base = (run.tier == '0) ? cfg.tm_base : cfg.tier_tm_base[int'(run.tier)-1];
      end
    endcase
  end

  // Byte lanes of parts f to p of a tier tile with D parts: bytes 32 f / D to 32 (p + 1) / D - 1
  function automatic logic [AXI_STRB_W-1:0] part_lanes(input int tier, input int first,
                                                       input int part);
    int width;
    width = AXI_STRB_W / tier_factor(tier);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      part_lanes[lane] = lane >= first * width && lane < (part + 1) * width;
    end
  endfunction

  // True when the lanes are a run of whole parts of a tier tile
  function automatic bit whole_parts(input int tier, input logic [AXI_STRB_W-1:0] lanes);
    whole_parts = 1'b0;
    for (int first = 0; first < tier_factor(tier); first++) begin
      for (int part = first; part < tier_factor(tier); part++) begin
        if (lanes == part_lanes(tier, first, part)) whole_parts = 1'b1;
      end
    end
  endfunction

  // Tier clients sit between the corner turn and stage 1 in the write order
  localparam int WR_TIER_FIRST = 2;

  always_comb begin
    new_run_strobe = '1;
    new_run_tier   = '0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      if (int'(run_client) == WR_TIER_FIRST + t) begin
        new_run_strobe = part_lanes(t, int'(tier_first[t]), int'(tier_part[t]));
        new_run_tier   = TIER_W'(t + 1);
      end
    end
  end

  assign run_head = RUN_PTR_W'(runs_finished);
  assign split_start = split_in_run ? split_position : run_offset_queue[run_head];
  assign split_done_before = split_in_run ? split_done : '0;
  assign split_beats = (LEN_W + 1)'(burst_len) + 1'b1;
  assign split_reach = (POS_W + 1)'(split_start) + (POS_W + 1)'(split_beats);
  assign split_expected_addr = split_in_run ? split_next_addr :
      run_base_queue[run_head] + (AXI_ADDR_W'(run_offset_queue[run_head]) << BEAT_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs_accepted <= '0;
      runs_finished <= '0;
      split_in_run  <= 1'b0;
    end else begin
      if (run_valid && run_ready) begin
        run_base_queue[RUN_PTR_W'(runs_accepted)] <= new_run_base;
        run_size_queue[RUN_PTR_W'(runs_accepted)] <= new_run_size;
        run_offset_queue[RUN_PTR_W'(runs_accepted)] <= POS_W'(run.offset);
        run_beats_queue[RUN_PTR_W'(runs_accepted)] <= run.beats;
        run_tag_queue[RUN_PTR_W'(runs_accepted)] <= run.tag;
        run_client_queue[RUN_PTR_W'(runs_accepted)] <= run_client;
        run_strobe_queue[RUN_PTR_W'(runs_accepted)] <= new_run_strobe;
        run_tier_queue[RUN_PTR_W'(runs_accepted)] <= new_run_tier;
        active_strobe <= new_run_strobe;
        runs_accepted <= runs_accepted + 1'b1;
      end
      if (burst_valid && burst_ready) begin
        split_in_run <= !burst_last;
        split_done   <= split_done_before + RUN_W'(split_beats);
        if (split_reach == (POS_W + 1)'(run_size_queue[run_head])) begin
          split_position  <= '0;
          split_next_addr <= run_base_queue[run_head];
        end else begin
          split_position  <= POS_W'(split_reach);
          split_next_addr <= burst_addr + (AXI_ADDR_W'(split_beats) << BEAT_SHIFT);
        end
        if (burst_last) runs_finished <= runs_finished + 1'b1;
      end
    end
  end

  // Every burst belongs to an accepted run, starts where the run or the last burst left off,
  // stays inside the stream and carries the run's beats once, the last burst marked
  a_split_run :
  assert property (burst_valid |->
                   runs_finished != runs_accepted &&
                   runs_accepted - runs_finished <= (RUN_PTR_W + 1)'(RUNS));
  a_split_addr :
  assert property (burst_valid |-> burst_addr == split_expected_addr);
  a_split_stream_end :
  assert property (burst_valid |-> split_reach <= (POS_W + 1)'(run_size_queue[run_head]));
  a_split_beats :
  assert property (burst_valid |->
                   burst_beat == split_done_before &&
                   split_done_before + RUN_W'(split_beats) <= run_beats_queue[run_head] &&
                   burst_last == (split_done_before + RUN_W'(split_beats) ==
                                  run_beats_queue[run_head]));
  a_split_owner :
  assert property (burst_valid |->
                   burst_tag == run_tag_queue[run_head] &&
                   burst_client == run_client_queue[run_head]);

  // Tier writes: each request is one 8-line group inside the tier's ring, with a run of parts of
  // its tier, and each burst writes the lanes of those parts alone
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    localparam int CLIENT = 2 + WR_TIER_FIRST + t;
    localparam int WR_CLIENT = WR_TIER_FIRST + t;

    a_tier_request :
    assert property (req_valid[CLIENT] |->
                     tier_offset[t][2:0] == '0 && tier_first[t] <= tier_part[t] &&
                     int'(tier_part[t]) < tier_factor(
        t
    ) && longint'(tier_offset[t]) + longint'(TIER_BURST) <=
        longint'(cfg.tier_tm_tiles[t]) * NUM_CHANNELS);
    a_tier_run :
    assert property (req_valid[CLIENT] |->
                     req[CLIENT].ring == RING_TM && req[CLIENT].tier == TIER_W'(t + 1) &&
                     req[CLIENT].beats == RUN_W'(TIER_BURST) && req[CLIENT].offset == tier_offset[t]);
    a_tier_client_strobe :
    assert property (data_valid[WR_CLIENT] && data_ready[WR_CLIENT] |->
                     tier_strb[t] == active_strobe);
  end

  a_tier_burst :
  assert property (awvalid && burst_queue_tier[burst_head] != '0 |->
                   awlen == AXI_LEN_W'(TIER_BURST - 1) && awaddr[7:0] == '0 &&
                   awaddr >= cfg.tier_tm_base[int'(burst_queue_tier[burst_head])-1] &&
                   awaddr - cfg.tier_tm_base[int'(burst_queue_tier[burst_head])-1] <
                   AXI_ADDR_W'(ring_tiles(
      burst_queue_tier[burst_head]
  )) * AXI_ADDR_W'(NUM_CHANNELS * BEAT_BYTES));
  a_tier_lanes :
  assert property (awvalid && burst_queue_tier[burst_head] != '0 |-> whole_parts(
      int'(burst_queue_tier[burst_head]) - 1, burst_queue_strobe[burst_head]
  ));
  a_base_lanes :
  assert property (awvalid && burst_queue_tier[burst_head] == '0 |->
                   burst_queue_strobe[burst_head] == '1);

endmodule

bind chl_mem chl_mem_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bid(m_axi_bid),
    .req_valid({wr_req_valid, sb1_rd.req_valid, sb2_rd.req_valid}),
    .req_ready({wr_grant, sb1_rd.req_ready, sb2_rd.req_ready}),
    .req({wr_reqs, sb1_rd.req, sb2_rd.req}),
    .data_valid(wr_client_data_valid),
    .data_ready(wr_client_data_ready),
    .data(wr_client_data),
    .ack_valid(wr_ack_valid),
    .ack_beats(wr_ack_beats),
    .tier_offset({tier3_wr.req_offset, tier2_wr.req_offset, tier1_wr.req_offset}),
    .tier_first({tier3_wr.req_first, tier2_wr.req_first, tier1_wr.req_first}),
    .tier_part({tier3_wr.req_part, tier2_wr.req_part, tier1_wr.req_part}),
    .tier_strb({tier3_wr.strb, tier2_wr.strb, tier1_wr.strb}),
    .rsp_valid({sb1_rd.rsp_valid, sb2_rd.rsp_valid}),
    .rsp_slot(rd_rsp_slot),
    .aw_queue_push(u_wr.u_aw_queue.push),
    .aw_queue_pop(u_wr.u_aw_queue.pop),
    .aw_queue_full(u_wr.u_aw_queue.full),
    .aw_queue_empty(u_wr.u_aw_queue.empty),
    .order_push(u_wr.u_order.push),
    .order_pop(u_wr.u_order.pop),
    .order_full(u_wr.u_order.full),
    .order_empty(u_wr.u_order.empty),
    .out_push(u_wr.u_out.push),
    .out_pop(u_wr.u_out.pop),
    .out_full(u_wr.u_out.full),
    .out_empty(u_wr.u_out.empty),
    .cfg(cfg),
    .burst_valid(wr_burst_valid),
    .burst_ready(wr_burst_ready),
    .burst_addr(wr_burst_addr),
    .burst_len(wr_burst_len),
    .burst_tag(wr_burst_tag),
    .burst_client(wr_burst_client),
    .burst_refused(wr_quarantine_event),
    .beat_valid(wr_data_valid),
    .beat_ready(wr_data_ready),
    .beat(wr_data),
    .wr_ack_valid(wr_ack_valid),
    .wr_ack_tag(wr_ack_tag),
    .wr_ack_beats(wr_ack_beats),
    .wr_ack_error(wr_ack_error),
    .wr_idle(wr_idle),
    .wr_timeout_event(wr_timeout_event),
    .run_valid(wr_run_valid),
    .run_ready(wr_run_ready),
    .run(wr_run),
    .run_client(wr_grant_client),
    .burst_beat(wr_burst_beat),
    .burst_last(wr_burst_last)
);

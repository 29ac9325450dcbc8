// Memory engine checker

module chl_mem_chk
  import chl_pkg::*;
(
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

    // Clients
    input logic [4:0] req_valid,
    input logic [4:0] req_ready,
    input mem_req_t [4:0] req,
    input logic [2:0] data_valid,
    input logic [2:0] data_ready,
    input logic [2:0][AXI_DATA_W-1:0] data,
    input logic [2:0] ack_valid,
    input logic [2:0][3:0] ack_beats,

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
    input logic out_empty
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

  // AW lengths in order, for the W beats
  logic [AXI_LEN_W-1:0] aw_lens[WR_SLOTS];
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

  // Channels quiet from the second reset cycle on. The flag starts clear in
  // simulation, so the first edge, before any flop is reset, is not checked.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !arvalid && !awvalid && !wvalid && !rready && !bready);
  a_ready_high :
  assert property (@(posedge clk) rst_n |-> rready && bready);

  // Valid held and payload stable until ready
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  // Burst legality
  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
                   arlen < AXI_LEN_W'(AXI_MAX_BURST) && arsize == 3'(BEAT_SHIFT) &&
                   arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000 &&
                   araddr[BEAT_SHIFT-1:0] == '0 && page_safe(
      araddr, arlen
  ));
  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
                   awlen < AXI_LEN_W'(AXI_MAX_BURST) && awsize == 3'(BEAT_SHIFT) &&
                   awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000 &&
                   awaddr[BEAT_SHIFT-1:0] == '0 && page_safe(
      awaddr, awlen
  ));
  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // One burst per ID, within the slot counts
  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> in_range(arid, RD_SLOTS));
  a_awid_range :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> in_range(awid, WR_SLOTS));
  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |->
                   !rd_open[RD_ID_W'(arid)]);
  a_awid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && awready |-> !wr_open[awid[$clog2(
      WR_SLOTS
  )-1:0]]);
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rd_open_count) <= RD_SLOTS);
  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_open_count) <= WR_SLOTS);

  // Idle only with no burst open on either side
  a_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n) idle && $past(rst_n) |->
                   $past(rd_open == '0 && wr_open == '0));

  // W beats follow AW order and length
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> aw_pending != '0);
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |->
                   wlast == (w_count == (AXI_LEN_W + 1)'(aw_lens[aw_head])));

  // Read tracker delivers each beat of a burst once
  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_delivery
    a_delivered_bound :
    assert property (@(posedge clk) disable iff (!rst_n) delivered_seen[s] |->
                     delivered[s] <= (AXI_LEN_W + 1)'(rd_len[s]) + 1'b1);
    a_delivered_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
                     arvalid && arready && arid == AXI_ID_W'(s) && delivered_seen[s] |->
                     delivered[s] == (AXI_LEN_W + 1)'(rd_len[s]) + 1'b1);
  end

  a_one_delivery_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[0] && rsp_valid[1] |->
                   rsp_slot[0] != rsp_slot[1] || rsp_slot[0][RD_ID_W]);

  // Client handshakes
  for (genvar c = 0; c < 5; c++) begin : g_request
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] && !req_ready[c] |=>
                     req_valid[c] && $stable(
        req[c]
    ));
    a_req_beats :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] |->
                     req[c].beats != '0 && req[c].ring != 2'd3);
  end

  for (genvar c = 0; c < 3; c++) begin : g_write_client
    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n) data_valid[c] && !data_ready[c] |=>
                     data_valid[c] && $stable(
        data[c]
    ));
    a_ack_beats :
    assert property (@(posedge clk) disable iff (!rst_n) ack_valid[c] |->
                     ack_beats[c] >= 4'd1 && ack_beats[c] <= 4'(AXI_MAX_BURST));
  end

  a_one_data_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_ready));

  // Queues never overflow or underflow
  a_aw_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(aw_queue_push && aw_queue_full) && !(aw_queue_pop && aw_queue_empty));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(order_push && order_full) && !(order_pop && order_empty));
  a_out :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(out_push && out_full && !out_pop) && !(out_pop && out_empty));

endmodule

bind chl_mem chl_mem_chk u_chk (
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
    .req_valid({
      out_wr.req_valid, sb1_wr.req_valid, ctt_wr.req_valid, sb1_rd.req_valid, sb2_rd.req_valid
    }),
    .req_ready({
      out_wr.req_ready, sb1_wr.req_ready, ctt_wr.req_ready, sb1_rd.req_ready, sb2_rd.req_ready
    }),
    .req({out_wr.req, sb1_wr.req, ctt_wr.req, sb1_rd.req, sb2_rd.req}),
    .data_valid({out_wr.data_valid, sb1_wr.data_valid, ctt_wr.data_valid}),
    .data_ready({out_wr.data_ready, sb1_wr.data_ready, ctt_wr.data_ready}),
    .data({out_wr.data, sb1_wr.data, ctt_wr.data}),
    .ack_valid({out_wr.ack_valid, sb1_wr.ack_valid, ctt_wr.ack_valid}),
    .ack_beats({out_wr.ack_beats, sb1_wr.ack_beats, ctt_wr.ack_beats}),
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
    .out_empty(u_wr.u_out.empty)
);

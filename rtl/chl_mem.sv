// Memory engine

module chl_mem
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    /* verilator lint_off UNUSEDPARAM */
    // Clients name their stage-1 stream directly, so the DM count is not needed here.
    parameter int NUM_COARSE   = 64
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Ring clients
    chl_mem_wr_if.engine  ctt_wr,
    chl_mem_rd_if.engine  sb1_rd,
    chl_mem_wr_if.engine  sb1_wr,
    chl_mem_rd_if.engine  sb2_rd,
    chl_mem_wr_if.engine  out_wr,
    chl_tier_wr_if.engine tier1_wr,
    chl_tier_wr_if.engine tier2_wr,
    chl_tier_wr_if.engine tier3_wr,

    // Write address
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,

    // Write data
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,

    // Write response
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,

    // Read address
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,

    // Read data
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read beats are counted per ID, so RLAST is not needed.
    input logic m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic idle,
    output logic [NUM_EVENTS-1:0] events,
    output logic [FAULT_W-1:0] faults
);

  localparam int BURST_LEN_W = $clog2(AXI_MAX_BURST);
  localparam int RD_ID_W = $clog2(RD_SLOTS);
  localparam int WR_ID_W = $clog2(WR_SLOTS);
  localparam int TIMER_W = $bits(cfg.mem_timeout);
  localparam int STARVE_W = $bits(cfg.starve_limit);
  localparam int RD_CLIENTS = 2;
  localparam int WR_CLIENTS = 6;
  localparam int WR_CLIENT_W = $clog2(WR_CLIENTS);
  localparam int PENDING_W = 16;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam int EVENT_RRESP = int'(EV_RRESP_ERROR);
  localparam int EVENT_BRESP = int'(EV_BRESP_ERROR);
  localparam int EVENT_TIMEOUT = int'(EV_TIMEOUT);
  localparam int EVENT_STRAY = int'(EV_STRAY);

  // Client numbers, in priority order
  localparam int RD_SB2 = 0;
  localparam int RD_SB1 = 1;
  localparam int WR_OUT = 0;
  localparam int WR_CTT = 1;
  localparam int WR_TIER1 = 2;
  localparam int WR_TIER2 = 3;
  localparam int WR_TIER3 = 4;
  localparam int WR_SB1 = 5;

  // Read arbitration
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0] rd_starving;
  logic [RD_CLIENTS-1:0] rd_grant;
  logic [STARVE_W-1:0] rd_wait[RD_CLIENTS];
  logic [RD_CLIENTS-1:0] rd_wait_reached;
  logic rd_run_ready;
  logic rd_grant_sb1;
  mem_req_t rd_run;

  // Read splitter to tracker
  logic rd_burst_valid;
  logic rd_burst_ready;
  logic [AXI_ADDR_W-1:0] rd_burst_addr;
  logic [BURST_LEN_W-1:0] rd_burst_len;
  logic [RUN_W-1:0] rd_burst_beat;
  logic [TAG_W-1:0] rd_burst_tag;
  logic rd_burst_client;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read runs need no end marker. The slot of each returned beat is watched by the
  // bound checker.
  logic rd_burst_last;
  logic [RD_CLIENTS-1:0][RD_ID_W:0] rd_rsp_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_split_busy;

  // Read responses
  logic [RD_CLIENTS-1:0] rd_rsp_valid;
  logic [RD_CLIENTS-1:0][TAG_W-1:0] rd_rsp_tag;
  logic [RD_CLIENTS-1:0][RUN_W-1:0] rd_rsp_beat;
  logic [RD_CLIENTS-1:0][AXI_DATA_W-1:0] rd_rsp_data;
  logic [RD_CLIENTS-1:0] rd_rsp_error;
  logic [RD_ID_W-1:0] rd_ar_id;
  logic [BURST_LEN_W-1:0] rd_ar_len;

  // Write arbitration and the active run
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0] wr_starving;
  logic [WR_CLIENTS-1:0] wr_served;
  logic [WR_CLIENTS-1:0] wr_contending;
  logic [WR_CLIENTS-1:0] wr_grant;
  logic [STARVE_W-1:0] wr_wait[WR_CLIENTS];
  logic [WR_CLIENTS-1:0] wr_wait_reached;
  logic [WR_CLIENT_W-1:0] wr_grant_client;
  logic wr_run_ready;
  logic wr_run_valid;
  logic wr_run_active;
  logic [WR_CLIENT_W-1:0] wr_run_client;
  mem_req_t wr_run;
  mem_req_t [WR_CLIENTS-1:0] wr_reqs;
  logic [WR_CLIENTS-1:0][AXI_STRB_W-1:0] wr_strobes;
  logic [AXI_STRB_W-1:0] wr_grant_strobe;
  logic [AXI_STRB_W-1:0] wr_run_strobe;
  logic [WR_CLIENTS-1:0] wr_client_data_valid;
  logic [WR_CLIENTS-1:0] wr_client_data_ready;
  logic [WR_CLIENTS-1:0][AXI_DATA_W-1:0] wr_client_data;

  // Write splitter to tracker
  logic wr_burst_valid;
  logic wr_burst_ready;
  logic [AXI_ADDR_W-1:0] wr_burst_addr;
  logic [BURST_LEN_W-1:0] wr_burst_len;
  /* verilator lint_off UNUSEDSIGNAL */
  // Write acknowledgements carry no beat position.
  logic [RUN_W-1:0] wr_burst_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_W-1:0] wr_burst_tag;
  logic [WR_CLIENT_W-1:0] wr_burst_client;
  logic wr_burst_last;
  logic wr_run_done;
  logic wr_split_busy;

  // Write data and acknowledgements
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic [WR_CLIENTS-1:0] wr_ack_valid;
  logic [WR_CLIENTS-1:0][TAG_W-1:0] wr_ack_tag;
  logic [WR_CLIENTS-1:0][BURST_LEN_W:0] wr_ack_beats;
  logic [WR_CLIENTS-1:0] wr_ack_error;
  logic [WR_ID_W-1:0] wr_aw_id;
  logic [BURST_LEN_W-1:0] wr_aw_len;

  // Status and events
  logic rd_idle;
  logic wr_idle;
  logic rd_rresp_event;
  logic rd_stray_event;
  logic rd_timeout_event;
  logic rd_quarantine_event;
  logic wr_bresp_event;
  logic wr_stray_event;
  logic wr_timeout_event;
  logic wr_quarantine_event;
  logic [PENDING_W-1:0] stray_pending;
  logic [PENDING_W-1:0] timeout_pending;
  logic rresp_raised;
  logic bresp_raised;
  logic rd_stray_raised;
  logic wr_stray_raised;
  logic rd_timeout_raised;
  logic wr_timeout_raised;
  logic quarantine_raised;
  logic events_raised;
  logic stray_pulse;
  logic timeout_pulse;

  function automatic logic [STARVE_W-1:0] step_wait(input logic [STARVE_W-1:0] wait_count);
    return (wait_count == '1) ? wait_count : wait_count + 1'b1;
  endfunction

  // Pick a read client, a starving one first
  assign rd_req_valid[RD_SB2] = sb2_rd.req_valid;
  assign rd_req_valid[RD_SB1] = sb1_rd.req_valid;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_starving[c] = rd_req_valid[c] && rd_wait_reached[c];
    end
  end

  assign rd_grant_sb1 = rd_starving[RD_SB1] ? 1'b1 :
      rd_starving[RD_SB2] ? 1'b0 : !rd_req_valid[RD_SB2];
  assign rd_grant[RD_SB1] = rd_run_ready && rd_req_valid[RD_SB1] && rd_grant_sb1;
  assign rd_grant[RD_SB2] = rd_run_ready && rd_req_valid[RD_SB2] && !rd_grant_sb1;
  assign rd_run = rd_grant_sb1 ? sb1_rd.req : sb2_rd.req;
  assign sb1_rd.req_ready = rd_grant[RD_SB1];
  assign sb2_rd.req_ready = rd_grant[RD_SB2];

  // Count the cycles each request waits, and compare the count with the limit as it is
  // written, so that the compare stays off the grant path. A new limit takes effect one
  // cycle after it is written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) rd_wait[c] <= '0;
      rd_wait_reached <= {RD_CLIENTS{cfg.starve_limit == '0}};
    end else begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (!rd_req_valid[c] || rd_grant[c]) begin
          rd_wait[c] <= '0;
          rd_wait_reached[c] <= cfg.starve_limit == '0;
        end else begin
          rd_wait[c] <= step_wait(rd_wait[c]);
          rd_wait_reached[c] <= step_wait(rd_wait[c]) >= cfg.starve_limit;
        end
      end
    end
  end

  // Split read runs into bursts
  chl_mem_addr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLIENT_W(1)
  ) u_rd_split (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .run_valid(|rd_grant),
      .run_ready(rd_run_ready),
      .run(rd_run),
      .run_client(rd_grant_sb1),
      .burst_valid(rd_burst_valid),
      .burst_ready(rd_burst_ready),
      .burst_addr(rd_burst_addr),
      .burst_len(rd_burst_len),
      .burst_beat(rd_burst_beat),
      .burst_tag(rd_burst_tag),
      .burst_client(rd_burst_client),
      .burst_last(rd_burst_last),
      .busy(rd_split_busy)
  );

  // Track read bursts
  chl_mem_rd #(
      .SLOTS  (RD_SLOTS),
      .DATA_W (AXI_DATA_W),
      .TIMER_W(TIMER_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(cfg.mem_timeout),
      .burst_valid(rd_burst_valid),
      .burst_ready(rd_burst_ready),
      .burst_addr(rd_burst_addr),
      .burst_len(rd_burst_len),
      .burst_beat(rd_burst_beat),
      .burst_tag(rd_burst_tag),
      .burst_client(rd_burst_client),
      .ar_valid(m_axi_arvalid),
      .ar_ready(m_axi_arready),
      .ar_id(rd_ar_id),
      .ar_addr(m_axi_araddr),
      .ar_len(rd_ar_len),
      .r_valid(m_axi_rvalid),
      .r_ready(m_axi_rready),
      .r_id(m_axi_rid),
      .r_data(m_axi_rdata),
      .r_resp(m_axi_rresp),
      .rsp_valid(rd_rsp_valid),
      .rsp_tag(rd_rsp_tag),
      .rsp_beat(rd_rsp_beat),
      .rsp_data(rd_rsp_data),
      .rsp_error(rd_rsp_error),
      .rsp_slot(rd_rsp_slot),
      .idle(rd_idle),
      .rresp_event(rd_rresp_event),
      .stray_event(rd_stray_event),
      .timeout_event(rd_timeout_event),
      .quarantine_event(rd_quarantine_event)
  );

  assign m_axi_arid = AXI_ID_W'(rd_ar_id);
  assign m_axi_arlen = AXI_LEN_W'(rd_ar_len);
  assign m_axi_arsize = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;

  // Return read beats
  assign sb2_rd.rsp_valid = rd_rsp_valid[RD_SB2];
  assign sb2_rd.rsp_tag = rd_rsp_tag[RD_SB2];
  assign sb2_rd.rsp_beat = rd_rsp_beat[RD_SB2];
  assign sb2_rd.rsp_data = rd_rsp_data[RD_SB2];
  assign sb2_rd.rsp_error = rd_rsp_error[RD_SB2];
  assign sb1_rd.rsp_valid = rd_rsp_valid[RD_SB1];
  assign sb1_rd.rsp_tag = rd_rsp_tag[RD_SB1];
  assign sb1_rd.rsp_beat = rd_rsp_beat[RD_SB1];
  assign sb1_rd.rsp_data = rd_rsp_data[RD_SB1];
  assign sb1_rd.rsp_error = rd_rsp_error[RD_SB1];

  // Collect the write clients in priority order
  assign wr_req_valid[WR_OUT] = out_wr.req_valid;
  assign wr_req_valid[WR_CTT] = ctt_wr.req_valid;
  assign wr_req_valid[WR_TIER1] = tier1_wr.req_valid;
  assign wr_req_valid[WR_TIER2] = tier2_wr.req_valid;
  assign wr_req_valid[WR_TIER3] = tier3_wr.req_valid;
  assign wr_req_valid[WR_SB1] = sb1_wr.req_valid;
  assign wr_reqs[WR_OUT] = out_wr.req;
  assign wr_reqs[WR_CTT] = ctt_wr.req;
  assign wr_reqs[WR_SB1] = sb1_wr.req;
  assign wr_strobes[WR_OUT] = '1;
  assign wr_strobes[WR_CTT] = '1;
  assign wr_strobes[WR_SB1] = '1;

  // Place each tier burst in its ring and byte lanes
  chl_mem_tier #(
      .TIER(0)
  ) u_tier1_req (
      .offset(tier1_wr.req_offset),
      .first(tier1_wr.req_first),
      .part(tier1_wr.req_part),
      .tag(tier1_wr.req_tag),
      .req(wr_reqs[WR_TIER1]),
      .strobe(wr_strobes[WR_TIER1])
  );

  chl_mem_tier #(
      .TIER(1)
  ) u_tier2_req (
      .offset(tier2_wr.req_offset),
      .first(tier2_wr.req_first),
      .part(tier2_wr.req_part),
      .tag(tier2_wr.req_tag),
      .req(wr_reqs[WR_TIER2]),
      .strobe(wr_strobes[WR_TIER2])
  );

  chl_mem_tier #(
      .TIER(2)
  ) u_tier3_req (
      .offset(tier3_wr.req_offset),
      .first(tier3_wr.req_first),
      .part(tier3_wr.req_part),
      .tag(tier3_wr.req_tag),
      .req(wr_reqs[WR_TIER3]),
      .strobe(wr_strobes[WR_TIER3])
  );

  assign wr_client_data_valid[WR_OUT] = out_wr.data_valid;
  assign wr_client_data_valid[WR_CTT] = ctt_wr.data_valid;
  assign wr_client_data_valid[WR_TIER1] = tier1_wr.data_valid;
  assign wr_client_data_valid[WR_TIER2] = tier2_wr.data_valid;
  assign wr_client_data_valid[WR_TIER3] = tier3_wr.data_valid;
  assign wr_client_data_valid[WR_SB1] = sb1_wr.data_valid;
  assign wr_client_data[WR_OUT] = out_wr.data;
  assign wr_client_data[WR_CTT] = ctt_wr.data;
  assign wr_client_data[WR_TIER1] = tier1_wr.data;
  assign wr_client_data[WR_TIER2] = tier2_wr.data;
  assign wr_client_data[WR_TIER3] = tier3_wr.data;
  assign wr_client_data[WR_SB1] = sb1_wr.data;

  // Pick a write client once the previous run has staged its data
  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_starving[c] = wr_req_valid[c] && wr_wait_reached[c];
    end
  end

  // Serve each starving client once before any of them again. Without the round, the clients
  // ahead of a starving one starve again while it waits when every client is busy, and the
  // last client is never served.
  assign wr_contending = wr_starving & ~wr_served;

  always_comb begin
    wr_grant_client = '0;
    for (int c = WR_CLIENTS - 1; c >= 0; c--) begin
      if (wr_req_valid[c]) wr_grant_client = WR_CLIENT_W'(c);
    end
    for (int c = WR_CLIENTS - 1; c >= 0; c--) begin
      if (wr_contending[c] && !(|(wr_contending & ((WR_CLIENTS)'(1) << c) - 1'b1))) begin
        wr_grant_client = WR_CLIENT_W'(c);
      end
    end
  end

  // End the round once no starving client is left unserved
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_served <= '0;
    end else if ((wr_contending & ~wr_grant) == '0) begin
      wr_served <= '0;
    end else begin
      wr_served <= wr_served | (wr_grant & wr_contending);
    end
  end

  assign wr_run_valid = |wr_req_valid && !wr_run_active;

  // Select by client number; the numbers past the last client select the first
  always_comb begin
    wr_run = wr_reqs[WR_OUT];
    wr_grant_strobe = wr_strobes[WR_OUT];
    for (int c = 1; c < WR_CLIENTS; c++) begin
      if (wr_grant_client == WR_CLIENT_W'(c)) begin
        wr_run = wr_reqs[c];
        wr_grant_strobe = wr_strobes[c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_grant[c] = wr_run_valid && wr_run_ready && wr_grant_client == WR_CLIENT_W'(c);
    end
  end

  assign out_wr.req_ready   = wr_grant[WR_OUT];
  assign ctt_wr.req_ready   = wr_grant[WR_CTT];
  assign tier1_wr.req_ready = wr_grant[WR_TIER1];
  assign tier2_wr.req_ready = wr_grant[WR_TIER2];
  assign tier3_wr.req_ready = wr_grant[WR_TIER3];
  assign sb1_wr.req_ready   = wr_grant[WR_SB1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < WR_CLIENTS; c++) wr_wait[c] <= '0;
      wr_wait_reached <= {WR_CLIENTS{cfg.starve_limit == '0}};
    end else begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (!wr_req_valid[c] || wr_grant[c]) begin
          wr_wait[c] <= '0;
          wr_wait_reached[c] <= cfg.starve_limit == '0;
        end else begin
          wr_wait[c] <= step_wait(wr_wait[c]);
          wr_wait_reached[c] <= step_wait(wr_wait[c]) >= cfg.starve_limit;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_run_active <= 1'b0;
    end else if (|wr_grant) begin
      wr_run_active <= 1'b1;
    end else if (wr_run_done) begin
      wr_run_active <= 1'b0;
    end
  end

  // Hold the owner and byte lanes of the active run, whose bursts are the only ones staged
  always_ff @(posedge clk) begin
    if (|wr_grant) begin
      wr_run_client <= wr_grant_client;
      wr_run_strobe <= wr_grant_strobe;
    end
  end

  // Split write runs into bursts
  chl_mem_addr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLIENT_W(WR_CLIENT_W)
  ) u_wr_split (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .run_valid(wr_run_valid),
      .run_ready(wr_run_ready),
      .run(wr_run),
      .run_client(wr_grant_client),
      .burst_valid(wr_burst_valid),
      .burst_ready(wr_burst_ready),
      .burst_addr(wr_burst_addr),
      .burst_len(wr_burst_len),
      .burst_beat(wr_burst_beat),
      .burst_tag(wr_burst_tag),
      .burst_client(wr_burst_client),
      .burst_last(wr_burst_last),
      .busy(wr_split_busy)
  );

  // Take data beats from the client of the active run
  always_comb begin
    wr_data_valid = wr_run_active && wr_client_data_valid[WR_OUT];
    wr_data = wr_client_data[WR_OUT];
    for (int c = 1; c < WR_CLIENTS; c++) begin
      if (wr_run_client == WR_CLIENT_W'(c)) begin
        wr_data_valid = wr_run_active && wr_client_data_valid[c];
        wr_data = wr_client_data[c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_client_data_ready[c] = wr_run_active && wr_data_ready && wr_run_client == WR_CLIENT_W'(c);
    end
  end

  assign out_wr.data_ready   = wr_client_data_ready[WR_OUT];
  assign ctt_wr.data_ready   = wr_client_data_ready[WR_CTT];
  assign tier1_wr.data_ready = wr_client_data_ready[WR_TIER1];
  assign tier2_wr.data_ready = wr_client_data_ready[WR_TIER2];
  assign tier3_wr.data_ready = wr_client_data_ready[WR_TIER3];
  assign sb1_wr.data_ready   = wr_client_data_ready[WR_SB1];

  // Track write bursts
  chl_mem_wr #(
      .SLOTS  (WR_SLOTS),
      .DATA_W (AXI_DATA_W),
      .TIMER_W(TIMER_W),
      .CLIENTS(WR_CLIENTS)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(cfg.mem_timeout),
      .burst_valid(wr_burst_valid),
      .burst_ready(wr_burst_ready),
      .burst_addr(wr_burst_addr),
      .burst_len(wr_burst_len),
      .burst_tag(wr_burst_tag),
      .burst_client(wr_burst_client),
      .burst_last(wr_burst_last),
      .burst_strobe(wr_run_strobe),
      .run_done(wr_run_done),
      .data_valid(wr_data_valid),
      .data_ready(wr_data_ready),
      .data(wr_data),
      .aw_valid(m_axi_awvalid),
      .aw_ready(m_axi_awready),
      .aw_id(wr_aw_id),
      .aw_addr(m_axi_awaddr),
      .aw_len(wr_aw_len),
      .w_valid(m_axi_wvalid),
      .w_ready(m_axi_wready),
      .w_data(m_axi_wdata),
      .w_strb(m_axi_wstrb),
      .w_last(m_axi_wlast),
      .b_valid(m_axi_bvalid),
      .b_ready(m_axi_bready),
      .b_id(m_axi_bid),
      .b_resp(m_axi_bresp),
      .ack_valid(wr_ack_valid),
      .ack_tag(wr_ack_tag),
      .ack_beats(wr_ack_beats),
      .ack_error(wr_ack_error),
      .idle(wr_idle),
      .bresp_event(wr_bresp_event),
      .stray_event(wr_stray_event),
      .timeout_event(wr_timeout_event),
      .quarantine_event(wr_quarantine_event)
  );

  assign m_axi_awid = AXI_ID_W'(wr_aw_id);
  assign m_axi_awlen = AXI_LEN_W'(wr_aw_len);
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;

  // Return write acknowledgements
  assign out_wr.ack_valid = wr_ack_valid[WR_OUT];
  assign out_wr.ack_tag = wr_ack_tag[WR_OUT];
  assign out_wr.ack_beats = wr_ack_beats[WR_OUT];
  assign out_wr.ack_error = wr_ack_error[WR_OUT];
  assign ctt_wr.ack_valid = wr_ack_valid[WR_CTT];
  assign ctt_wr.ack_tag = wr_ack_tag[WR_CTT];
  assign ctt_wr.ack_beats = wr_ack_beats[WR_CTT];
  assign ctt_wr.ack_error = wr_ack_error[WR_CTT];
  assign sb1_wr.ack_valid = wr_ack_valid[WR_SB1];
  assign sb1_wr.ack_tag = wr_ack_tag[WR_SB1];
  assign sb1_wr.ack_beats = wr_ack_beats[WR_SB1];
  assign sb1_wr.ack_error = wr_ack_error[WR_SB1];
  assign tier1_wr.ack_valid = wr_ack_valid[WR_TIER1];
  assign tier1_wr.ack_tag = wr_ack_tag[WR_TIER1];
  assign tier1_wr.ack_beats = wr_ack_beats[WR_TIER1];
  assign tier1_wr.ack_error = wr_ack_error[WR_TIER1];
  assign tier2_wr.ack_valid = wr_ack_valid[WR_TIER2];
  assign tier2_wr.ack_tag = wr_ack_tag[WR_TIER2];
  assign tier2_wr.ack_beats = wr_ack_beats[WR_TIER2];
  assign tier2_wr.ack_error = wr_ack_error[WR_TIER2];
  assign tier3_wr.ack_valid = wr_ack_valid[WR_TIER3];
  assign tier3_wr.ack_tag = wr_ack_tag[WR_TIER3];
  assign tier3_wr.ack_beats = wr_ack_beats[WR_TIER3];
  assign tier3_wr.ack_error = wr_ack_error[WR_TIER3];

  // Register the raised events to keep the counters off the tracker paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rresp_raised <= 1'b0;
      bresp_raised <= 1'b0;
      rd_stray_raised <= 1'b0;
      wr_stray_raised <= 1'b0;
      rd_timeout_raised <= 1'b0;
      wr_timeout_raised <= 1'b0;
      quarantine_raised <= 1'b0;
    end else begin
      rresp_raised <= rd_rresp_event;
      bresp_raised <= wr_bresp_event;
      rd_stray_raised <= rd_stray_event;
      wr_stray_raised <= wr_stray_event;
      rd_timeout_raised <= rd_timeout_event;
      wr_timeout_raised <= wr_timeout_event;
      quarantine_raised <= rd_quarantine_event || wr_quarantine_event;
    end
  end

  // Count events that both directions can raise in one cycle.
  // A backlog over 65,535 saturates and loses the excess.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_pending   <= '0;
      timeout_pending <= '0;
    end else begin
      stray_pending   <= step_pending(stray_pending, rd_stray_raised, wr_stray_raised);
      timeout_pending <= step_pending(timeout_pending, rd_timeout_raised, wr_timeout_raised);
    end
  end

  function automatic logic [PENDING_W-1:0] step_pending(input logic [PENDING_W-1:0] pending,
                                                        input logic first, input logic second);
    logic [PENDING_W+1:0] total;
    total = (PENDING_W + 2)'(pending) + (PENDING_W + 2)'(first) + (PENDING_W + 2)'(second);
    if (total != '0) total = total - 1'b1;
    step_pending = (total > (PENDING_W + 2)'({PENDING_W{1'b1}})) ? '1 : PENDING_W'(total);
  endfunction

  assign stray_pulse = rd_stray_raised || wr_stray_raised || stray_pending != '0;
  assign timeout_pulse = rd_timeout_raised || wr_timeout_raised || timeout_pending != '0;
  assign events_raised = rresp_raised || bresp_raised || rd_stray_raised || wr_stray_raised ||
      rd_timeout_raised || wr_timeout_raised || quarantine_raised;

  // Register events and fault pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
      faults <= '0;
    end else begin
      events <= '0;
      events[EVENT_RRESP] <= rresp_raised;
      events[EVENT_BRESP] <= bresp_raised;
      events[EVENT_TIMEOUT] <= timeout_pulse;
      events[EVENT_STRAY] <= stray_pulse;
      faults <= '0;
      faults[FAULT_RRESP] <= rresp_raised;
      faults[FAULT_BRESP] <= bresp_raised;
      faults[FAULT_TIMEOUT] <= rd_timeout_raised || wr_timeout_raised;
      faults[FAULT_STRAY] <= rd_stray_raised || wr_stray_raised;
      faults[FAULT_QUARANTINE] <= quarantine_raised;
    end
  end

  // Report idle when nothing is queued or outstanding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= rd_idle && wr_idle && !rd_split_busy && !wr_split_busy && !wr_run_active &&
          !(|rd_req_valid) && !(|wr_req_valid) && !events_raised && stray_pending == '0 &&
          timeout_pending == '0;
    end
  end

endmodule

// Memory engine testbench

// Clients drive just after the clock edge and look for ready once it has settled
`define WAIT_READY(ready) \
  #1; \
  while (!(ready)) begin \
    @(posedge clk); \
    #2; \
  end \
  @(posedge clk); \
  #1;

module tb_chl_mem;
  import chl_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_COARSE = 8;
  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_STREAMS = NUM_COARSE * NUM_SUBBANDS;
  localparam int RD_CLIENTS = 2;
  localparam int WR_CLIENTS = 3;
  localparam int MAX_CYCLES = 400_000;
  localparam int LATE_DELAY = 1500;
  localparam int TIMEOUT_CYCLES = 400;
  localparam int MAX_OUTSTANDING_RUNS = 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  int unsigned seed;
  longint cycle = 0;
  `include "chl_tb_results.svh"

  always #5 clk = !clk;

  // Interfaces and engine
  chl_mem_wr_if ctt_wr ();
  chl_mem_rd_if sb1_rd ();
  chl_mem_wr_if sb1_wr ();
  chl_mem_rd_if sb2_rd ();
  chl_mem_wr_if out_wr ();

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic idle;
  logic [NUM_EVENTS-1:0] events;
  logic [FAULT_W-1:0] faults;

  chl_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ctt_wr(ctt_wr),
      .sb1_rd(sb1_rd),
      .sb1_wr(sb1_wr),
      .sb2_rd(sb2_rd),
      .out_wr(out_wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .idle(idle),
      .events(events),
      .faults(faults)
  );

  // Ring map

  function automatic longint stream_beats(input ring_e ring);
    case (ring)
      RING_TM: return longint'(cfg.tm_tiles) * NUM_CHANNELS;
      RING_S1: return 16 * longint'(cfg.s1_blocks);
      default: return longint'(cfg.cand_records);
    endcase
  endfunction

  function automatic longint stream_count(input ring_e ring);
    return (ring == RING_S1) ? NUM_STREAMS : 1;
  endfunction

  function automatic longint beat_addr(input ring_e ring, input int stream, input int offset,
                                       input int beat);
    longint position;
    longint base;
    position = (longint'(offset) + beat) % stream_beats(ring);
    case (ring)
      RING_TM: base = longint'(cfg.tm_base);
      RING_S1: base = longint'(cfg.s1_base) + 512 * longint'(stream) * longint'(cfg.s1_blocks);
      default: base = longint'(cfg.cand_base);
    endcase
    return base + BEAT_BYTES * position;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(input longint addr);
    logic [AXI_DATA_W-1:0] value;
    logic [31:0] word;
    for (int j = 0; j < AXI_DATA_W / 32; j++) begin
      word = 32'(addr >> 5) * 32'h9E37_79B1 ^ 32'(addr >> 37) ^ (32'(j) * 32'h85EB_CA77) ^ seed;
      word = word ^ (word >> 15);
      value[32*j+:32] = word * 32'h2C1B_3C6D;
    end
    return value;
  endfunction

  // Slave state

  typedef struct {
    int id;
    longint addr;
    int len;
    longint ready_at;
    longint late_at;
    int sent;
    int early;
    bit late;
    bit stale;
  } rd_burst_t;

  typedef struct {
    int id;
    longint addr;
    int len;
    int received;
    bit error;
    bit late;
    longint ready_at;
    bit stale;
  } wr_burst_t;

  rd_burst_t rd_bursts[$];
  wr_burst_t aw_queue[$];
  wr_burst_t b_queue[$];
  bit rd_id_busy[16];
  bit wr_id_busy[16];

  // Slave controls
  int ready_percent = 50;
  int delay_reads = 0;
  int delay_writes = 0;
  bit delay_all = 1'b0;
  bit error_phase = 1'b0;
  int stray_reads = 0;
  int stray_writes = 0;

  // Slave bookkeeping read by the scoreboard
  bit slverr_addr[longint];
  int late_addr[longint];
  logic [AXI_DATA_W-1:0] expected_writes[longint][$];
  bit refused_region[longint];
  int expected_rresp = 0;
  int expected_bresp = 0;
  int expected_timeouts = 0;
  int expected_strays = 0;
  longint ar_count = 0;
  longint aw_count = 0;
  longint r_beats = 0;
  longint w_beats = 0;

  function automatic bit error_address(input longint addr);
    return error_phase && ((addr >> 5) % 23 == 5);
  endfunction

  function automatic int latency();
    return 32 + $urandom_range(96);
  endfunction

  // Read address channel
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        rd_burst_t burst;
        longint addr;
        addr = longint'(m_axi_araddr);
        ar_count++;
        check(
            m_axi_arlen <= 7 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
              m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0,
            "AR attributes");
        check(addr % BEAT_BYTES == 0 && (addr >> 12) == ((addr + 32 * m_axi_arlen) >> 12),
              $sformatf("AR address %h len %0d aligned within 4 KB", addr, m_axi_arlen));
        check(!rd_id_busy[m_axi_arid], $sformatf("ARID %0d free", m_axi_arid));
        rd_id_busy[m_axi_arid] = 1'b1;
        burst.id = m_axi_arid;
        burst.addr = addr;
        burst.len = m_axi_arlen;
        burst.sent = 0;
        burst.stale = 1'b0;
        burst.late = delay_all || delay_reads > 0;
        if (delay_reads > 0) delay_reads--;
        burst.ready_at = cycle + latency();
        burst.late_at = burst.ready_at + LATE_DELAY;
        burst.early = burst.late ? $urandom_range(burst.len) : burst.len + 1;
        for (int k = 0; k <= burst.len; k++) begin
          if (error_address(addr + 32 * k)) slverr_addr[addr+32*k] = 1'b1;
          if (burst.late) late_addr[addr+32*k]++;
        end
        if (burst.late) expected_timeouts++;
        rd_bursts.push_back(burst);
      end
      m_axi_arready <= $urandom_range(99) < ready_percent;
    end
  end

  // Read data channel, beats of ready bursts interleaved at random
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
    end else begin
      int ready_list[$];
      int pick;
      ready_list.delete();
      if (m_axi_rvalid && m_axi_rready) begin
        for (int i = 0; i < rd_bursts.size(); i++) begin
          if (rd_bursts[i].id == int'(m_axi_rid)) begin
            if (rd_bursts[i].stale) begin
              expected_strays++;
            end else if (rd_bursts[i].sent < rd_bursts[i].early && slverr_addr.exists(
                    rd_bursts[i].addr + 32 * rd_bursts[i].sent
                )) begin
              expected_rresp++;
            end
            rd_bursts[i].sent++;
            r_beats++;
            if (rd_bursts[i].sent > rd_bursts[i].len) begin
              if (rd_bursts[i].late) begin
                for (int k = 0; k <= rd_bursts[i].len; k++) late_addr[rd_bursts[i].addr+32*k]--;
              end
              rd_id_busy[rd_bursts[i].id] = 1'b0;
              rd_bursts.delete(i);
            end
            break;
          end
        end
      end
      m_axi_rvalid <= 1'b0;
      for (int i = 0; i < rd_bursts.size(); i++) begin
        if (rd_bursts[i].ready_at <= cycle &&
            (rd_bursts[i].sent < rd_bursts[i].early || rd_bursts[i].late_at <= cycle)) begin
          ready_list.push_back(i);
        end
      end
      if (ready_list.size() > 0 && $urandom_range(99) < 85) begin
        rd_burst_t burst;
        longint addr;
        pick  = ready_list[$urandom_range(ready_list.size()-1)];
        burst = rd_bursts[pick];
        addr  = burst.addr + 32 * burst.sent;
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= AXI_ID_W'(burst.id);
        m_axi_rdata <= pattern(addr);
        m_axi_rresp <= slverr_addr.exists(addr) ? RESP_SLVERR : RESP_OKAY;
        m_axi_rlast <= burst.sent == burst.len;
      end else if (stray_reads > 0) begin
        int id;
        id = $urandom_range(15);
        if (!rd_id_busy[id] && !(m_axi_arvalid && int'(m_axi_arid) == id)) begin
          stray_reads--;
          expected_strays++;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(id);
          m_axi_rdata <= '1;
          m_axi_rresp <= RESP_OKAY;
          m_axi_rlast <= 1'b1;
        end
      end
    end
  end

  // Write address and data channels
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        wr_burst_t burst;
        longint addr;
        addr = longint'(m_axi_awaddr);
        aw_count++;
        check(
            m_axi_awlen <= 7 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
              m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0,
            "AW attributes");
        check(addr % BEAT_BYTES == 0 && (addr >> 12) == ((addr + 32 * m_axi_awlen) >> 12),
              $sformatf("AW address %h len %0d aligned within 4 KB", addr, m_axi_awlen));
        check(!wr_id_busy[m_axi_awid], $sformatf("AWID %0d free", m_axi_awid));
        wr_id_busy[m_axi_awid] = 1'b1;
        burst.id = m_axi_awid;
        burst.addr = addr;
        burst.len = m_axi_awlen;
        burst.received = 0;
        burst.error = 1'b0;
        burst.stale = 1'b0;
        burst.late = delay_all || delay_writes > 0;
        if (delay_writes > 0) delay_writes--;
        if (burst.late) expected_timeouts++;
        aw_queue.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        longint addr;
        int match;
        w_beats++;
        check(m_axi_wstrb == '1, "WSTRB all ones");
        if (aw_queue.size() == 0) begin
          check(1'b0, "W beat follows its AW");
        end else begin
          addr = aw_queue[0].addr + 32 * aw_queue[0].received;
          check(m_axi_wlast == (aw_queue[0].received == aw_queue[0].len), "WLAST position");
          match = -1;
          if (expected_writes.exists(addr)) begin
            for (int i = 0; i < expected_writes[addr].size(); i++) begin
              if (expected_writes[addr][i] == m_axi_wdata) begin
                match = i;
                break;
              end
            end
          end
          check(match >= 0, $sformatf("write at %h expected with this data", addr));
          if (match >= 0) expected_writes[addr].delete(match);
          if (error_address(addr)) aw_queue[0].error = 1'b1;
          aw_queue[0].received++;
          if (aw_queue[0].received > aw_queue[0].len) begin
            wr_burst_t burst;
            burst = aw_queue.pop_front();
            burst.ready_at = cycle + (burst.late ? LATE_DELAY : latency());
            if (burst.error && !burst.late) expected_bresp++;
            b_queue.push_back(burst);
          end
        end
      end
      m_axi_awready <= $urandom_range(99) < ready_percent;
      m_axi_wready  <= $urandom_range(99) < ready_percent;
    end
  end

  // Write response channel
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
    end else begin
      int ready_list[$];
      ready_list.delete();
      if (m_axi_bvalid && m_axi_bready) begin
        for (int i = 0; i < b_queue.size(); i++) begin
          if (b_queue[i].id == int'(m_axi_bid) && b_queue[i].ready_at <= cycle) begin
            if (b_queue[i].stale) expected_strays++;
            wr_id_busy[b_queue[i].id] = 1'b0;
            b_queue.delete(i);
            break;
          end
        end
        m_axi_bvalid <= 1'b0;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        for (int i = 0; i < b_queue.size(); i++) begin
          if (b_queue[i].ready_at <= cycle) ready_list.push_back(i);
        end
        if (ready_list.size() > 0 && $urandom_range(99) < 85) begin
          int pick;
          pick = ready_list[$urandom_range(ready_list.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= AXI_ID_W'(b_queue[pick].id);
          m_axi_bresp <= b_queue[pick].error ? RESP_SLVERR : RESP_OKAY;
        end else if (stray_writes > 0) begin
          int id;
          id = $urandom_range(15);
          if (!wr_id_busy[id] && !(m_axi_awvalid && int'(m_axi_awid) == id)) begin
            stray_writes--;
            expected_strays++;
            m_axi_bvalid <= 1'b1;
            m_axi_bid <= AXI_ID_W'(id);
            m_axi_bresp <= RESP_OKAY;
          end
        end
      end
    end
  end

  // Read clients

  typedef struct {
    bit active;
    ring_e ring;
    int stream;
    int offset;
    int beats;
    int received;
    bit refused;
  } rd_run_t;

  rd_run_t rd_runs[RD_CLIENTS][256];
  bit rd_seen[longint];
  int rd_open[RD_CLIENTS];
  longint rd_runs_done = 0;
  longint rd_beats_done = 0;
  bit expect_refusal = 1'b0;

  // Count the run shapes that were exercised
  int ring_runs[3];
  int wrapping_runs = 0;
  int page_crossing_runs = 0;

  function automatic void note_run(input ring_e ring, input int stream, input int offset,
                                   input int beats);
    ring_runs[int'(ring)]++;
    if (longint'(offset) + beats > stream_beats(ring)) wrapping_runs++;
    if ((beat_addr(
            ring, stream, offset, 0
        ) >> 12) != (beat_addr(
            ring, stream, offset, beats - 1
        ) >> 12)) begin
      page_crossing_runs++;
    end
  endfunction

  function automatic void random_run(output ring_e ring, output int stream, output int offset,
                                     output int beats, input int max_beats);
    longint size;
    int pick;
    pick = $urandom_range(9);
    ring = (pick < 4) ? RING_TM : (pick < 8) ? RING_S1 : RING_CAND;
    stream = $urandom_range(int'(stream_count(ring)) - 1);
    size = stream_beats(ring);
    offset = (pick % 3 == 0) ? int'(size) - 1 - $urandom_range(12) : $urandom_range(int'(size) - 1);
    pick = $urandom_range(99);
    beats = (pick < 60) ?
        1 + $urandom_range(31) : (pick < 95) ? 1 + $urandom_range(160) : 1 + $urandom_range(600);
    if (beats > max_beats) beats = max_beats;
  endfunction

  task automatic read_request(input int client, input ring_e ring, input int stream,
                              input int offset, input int beats, input logic [TAG_W-1:0] tag);
    mem_req_t request;
    request = '0;
    request.ring = ring;
    request.stream = STREAM_W'(stream);
    request.offset = OFFSET_W'(offset);
    request.beats = RUN_W'(beats);
    request.tag = tag;
    rd_runs[client][tag].active = 1'b1;
    rd_runs[client][tag].ring = ring;
    rd_runs[client][tag].stream = stream;
    rd_runs[client][tag].offset = offset;
    rd_runs[client][tag].beats = beats;
    rd_runs[client][tag].received = 0;
    rd_runs[client][tag].refused = expect_refusal;
    rd_open[client]++;
    note_run(ring, stream, offset, beats);
    @(posedge clk);
    #1;
    if (client == 0) begin
      sb2_rd.req = request;
      sb2_rd.req_valid = 1'b1;
      `WAIT_READY(sb2_rd.req_ready)
      sb2_rd.req_valid = 1'b0;
    end else begin
      sb1_rd.req = request;
      sb1_rd.req_valid = 1'b1;
      `WAIT_READY(sb1_rd.req_ready)
      sb1_rd.req_valid = 1'b0;
    end
  endtask

  task automatic read_client(input int client, input int runs, input int gap, input int max_beats);
    logic [TAG_W-1:0] tag;
    ring_e ring;
    int stream;
    int offset;
    int beats;
    tag = TAG_W'($urandom);
    for (int n = 0; n < runs; n++) begin
      while (rd_open[client] >= MAX_OUTSTANDING_RUNS || rd_runs[client][tag].active) begin
        @(posedge clk);
      end
      random_run(ring, stream, offset, beats, max_beats);
      read_request(client, ring, stream, offset, beats, tag);
      tag++;
      repeat ($urandom_range(gap)) @(posedge clk);
    end
  endtask

  // Check every returned beat against the ring map and the slave data
  task automatic read_monitor(input int client);
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [RUN_W-1:0] beat;
    logic [AXI_DATA_W-1:0] data;
    logic error;
    forever begin
      @(negedge clk);
      if (client == 0) begin
        valid = sb2_rd.rsp_valid;
        tag   = sb2_rd.rsp_tag;
        beat  = sb2_rd.rsp_beat;
        data  = sb2_rd.rsp_data;
        error = sb2_rd.rsp_error;
      end else begin
        valid = sb1_rd.rsp_valid;
        tag   = sb1_rd.rsp_tag;
        beat  = sb1_rd.rsp_beat;
        data  = sb1_rd.rsp_data;
        error = sb1_rd.rsp_error;
      end
      if (rst_n && valid) begin
        rd_run_t run;
        longint key;
        longint addr;
        bit must_error;
        bit may_error;
        run = rd_runs[client][tag];
        key = (longint'(client) << 24) | (longint'(tag) << 12) | longint'(beat);
        if (!run.active || int'(beat) >= run.beats) begin
          check(1'b0, $sformatf(
                "client %0d beat %0d of tag %0d belongs to an open run", client, beat, tag));
        end else begin
          addr = beat_addr(run.ring, run.stream, run.offset, int'(beat));
          must_error = run.refused || slverr_addr.exists(addr);
          may_error = late_addr.exists(addr) && late_addr[addr] > 0;
          check(!rd_seen.exists(key), $sformatf(
                "client %0d tag %0d beat %0d delivered once", client, tag, beat));
          rd_seen[key] = 1'b1;
          if (error) begin
            check(data == '0 && (must_error || may_error), $sformatf(
                  "client %0d tag %0d beat %0d flagged with zero data", client, tag, beat));
          end else begin
            check(!must_error && data == pattern(addr), $sformatf(
                  "client %0d tag %0d beat %0d data from %h", client, tag, beat, addr));
          end
          rd_runs[client][tag].received++;
          rd_beats_done++;
          if (rd_runs[client][tag].received == run.beats) begin
            rd_runs[client][tag].active = 1'b0;
            rd_open[client]--;
            rd_runs_done++;
            for (int k = 0; k < run.beats; k++) begin
              rd_seen.delete((longint'(client) << 24) | (longint'(tag) << 12) | longint'(k));
            end
          end
        end
      end
    end
  endtask

  // Write clients

  typedef struct {
    bit active;
    int beats;
    int acked;
    bit refused;
  } wr_run_t;

  wr_run_t wr_runs[WR_CLIENTS][256];
  int wr_open[WR_CLIENTS];
  longint wr_runs_done = 0;
  int error_acks = 0;

  function automatic logic [AXI_DATA_W-1:0] write_data(input int client, input int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int j = 0; j < AXI_DATA_W / 32; j++) value[32*j+:32] = $urandom;
    value[7:0]  = 8'(client);
    value[19:8] = 12'(beat);
    return value;
  endfunction

  task automatic write_run(input int client, input ring_e ring, input int stream, input int offset,
                           input int beats, input logic [TAG_W-1:0] tag, input int gap);
    mem_req_t request;
    logic [AXI_DATA_W-1:0] value;
    longint addr;
    request = '0;
    request.ring = ring;
    request.stream = STREAM_W'(stream);
    request.offset = OFFSET_W'(offset);
    request.beats = RUN_W'(beats);
    request.tag = tag;
    wr_runs[client][tag].active = 1'b1;
    wr_runs[client][tag].beats = beats;
    wr_runs[client][tag].acked = 0;
    wr_runs[client][tag].refused = expect_refusal;
    wr_open[client]++;
    note_run(ring, stream, offset, beats);
    @(posedge clk);
    #1;
    case (client)
      0: begin
        out_wr.req = request;
        out_wr.req_valid = 1'b1;
        `WAIT_READY(out_wr.req_ready)
        out_wr.req_valid = 1'b0;
      end
      1: begin
        ctt_wr.req = request;
        ctt_wr.req_valid = 1'b1;
        `WAIT_READY(ctt_wr.req_ready)
        ctt_wr.req_valid = 1'b0;
      end
      default: begin
        sb1_wr.req = request;
        sb1_wr.req_valid = 1'b1;
        `WAIT_READY(sb1_wr.req_ready)
        sb1_wr.req_valid = 1'b0;
      end
    endcase

    // Present the beats in order
    for (int k = 0; k < beats; k++) begin
      value = write_data(client, k);
      addr  = beat_addr(ring, stream, offset, k);
      if (!expect_refusal) expected_writes[addr].push_back(value);
      repeat ($urandom_range(
          99
      ) < 20 ? $urandom_range(
          gap
      ) : 0) begin
        @(posedge clk);
        #1;
      end
      case (client)
        0: begin
          out_wr.data = value;
          out_wr.data_valid = 1'b1;
          `WAIT_READY(out_wr.data_ready)
          out_wr.data_valid = 1'b0;
        end
        1: begin
          ctt_wr.data = value;
          ctt_wr.data_valid = 1'b1;
          `WAIT_READY(ctt_wr.data_ready)
          ctt_wr.data_valid = 1'b0;
        end
        default: begin
          sb1_wr.data = value;
          sb1_wr.data_valid = 1'b1;
          `WAIT_READY(sb1_wr.data_ready)
          sb1_wr.data_valid = 1'b0;
        end
      endcase
    end
  endtask

  task automatic write_client(input int client, input int runs, input int gap, input int max_beats);
    logic [TAG_W-1:0] tag;
    ring_e ring;
    int stream;
    int offset;
    int beats;
    tag = TAG_W'($urandom);
    for (int n = 0; n < runs; n++) begin
      while (wr_open[client] >= MAX_OUTSTANDING_RUNS || wr_runs[client][tag].active) begin
        @(posedge clk);
      end
      random_run(ring, stream, offset, beats, max_beats);
      write_run(client, ring, stream, offset, beats, tag, gap);
      tag++;
      repeat ($urandom_range(gap)) @(posedge clk);
    end
  endtask

  task automatic ack_monitor(input int client);
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [3:0] beats;
    logic error;
    forever begin
      @(negedge clk);
      case (client)
        0: begin
          valid = out_wr.ack_valid;
          tag   = out_wr.ack_tag;
          beats = out_wr.ack_beats;
          error = out_wr.ack_error;
        end
        1: begin
          valid = ctt_wr.ack_valid;
          tag   = ctt_wr.ack_tag;
          beats = ctt_wr.ack_beats;
          error = ctt_wr.ack_error;
        end
        default: begin
          valid = sb1_wr.ack_valid;
          tag   = sb1_wr.ack_tag;
          beats = sb1_wr.ack_beats;
          error = sb1_wr.ack_error;
        end
      endcase
      if (rst_n && valid) begin
        check(
            wr_runs[client][tag].active && beats >= 1 && beats <= 8 &&
              wr_runs[client][tag].acked + int'(beats) <= wr_runs[client][tag].beats,
            $sformatf("client %0d ack of tag %0d for %0d beats", client, tag, beats));
        check(!wr_runs[client][tag].refused || error, $sformatf(
              "client %0d refused run %0d acked as failed", client, tag));
        if (error) error_acks++;
        wr_runs[client][tag].acked += int'(beats);
        if (wr_runs[client][tag].acked >= wr_runs[client][tag].beats) begin
          wr_runs[client][tag].active = 1'b0;
          wr_open[client]--;
          wr_runs_done++;
        end
      end
    end
  endtask

  // Events

  int event_count[NUM_EVENTS];
  int fault_count[FAULT_W];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_EVENTS; i++) event_count[i] += int'(events[i]);
      for (int i = 0; i < FAULT_W; i++) fault_count[i] += int'(faults[i]);
    end
  end

  // Sequencing

  // List what is still open when the watchdog expires
  task automatic report_open_runs();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int t = 0; t < 256; t++) begin
        if (rd_runs[c][t].active) begin
          $display("  read client %0d tag %0d: %0d of %0d beats", c, t, rd_runs[c][t].received,
                   rd_runs[c][t].beats);
        end
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int t = 0; t < 256; t++) begin
        if (wr_runs[c][t].active) begin
          $display("  write client %0d tag %0d: %0d of %0d beats acknowledged", c, t,
                   wr_runs[c][t].acked, wr_runs[c][t].beats);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("[%0d] FAIL watchdog expired, slave holds %0d reads, %0d AW, %0d B", cycle,
               rd_bursts.size(), aw_queue.size(), b_queue.size());
      report_open_runs();
      stop_at_watchdog();
    end
  end

  task automatic clear_clients();
    sb1_rd.req_valid  = 1'b0;
    sb2_rd.req_valid  = 1'b0;
    ctt_wr.req_valid  = 1'b0;
    sb1_wr.req_valid  = 1'b0;
    out_wr.req_valid  = 1'b0;
    ctt_wr.data_valid = 1'b0;
    sb1_wr.data_valid = 1'b0;
    out_wr.data_valid = 1'b0;
  endtask

  task automatic wait_quiet(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!(idle && rd_open[0] == 0 && rd_open[1] == 0 && wr_open[0] == 0 && wr_open[1] == 0 &&
             wr_open[2] == 0 && rd_bursts.size() == 0 && b_queue.size() == 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("%s: every run completed and the engine is idle", phase));
    $display("[%0d] %s done: %0d read runs, %0d write runs, %0d passed, %0d failed", cycle, phase,
             rd_runs_done, wr_runs_done, passed, failed);
  endtask

  // Reset the engine and forget every open run; the slave answers its bursts later
  task automatic reset_engine();
    rst_n <= 1'b0;
    @(negedge clk);
    foreach (rd_bursts[i]) rd_bursts[i].stale = 1'b1;
    foreach (b_queue[i]) b_queue[i].stale = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_open[c] = 0;
      for (int t = 0; t < 256; t++) rd_runs[c][t].active = 1'b0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_open[c] = 0;
      for (int t = 0; t < 256; t++) wr_runs[c][t].active = 1'b0;
    end
    rd_seen.delete();
  endtask

  task automatic mixed_traffic(input int runs, input int gap, input int max_beats);
    fork
      read_client(0, runs, gap, max_beats);
      read_client(1, runs, gap, max_beats);
      write_client(0, runs / 2, gap, 8);
      write_client(1, runs / 2, gap, max_beats);
      write_client(2, runs / 2, gap, max_beats);
    join
  endtask

  // Measure the sustained rate with streaming clients
  task automatic throughput();
    longint start_cycle;
    longint start_beats;
    real rate;
    fork
      read_client(0, 120, 0, 25);
      read_client(1, 120, 0, 32);
      write_client(1, 40, 0, 64);
      write_client(2, 40, 0, 16);
      begin
        repeat (1000) @(posedge clk);
        start_cycle = cycle;
        start_beats = r_beats + w_beats;
        repeat (4000) @(posedge clk);
        rate = real'(r_beats + w_beats - start_beats) / real'(cycle - start_cycle);
        $display("[%0d] sustained %0.3f beats per cycle with half the ready cycles withheld",
                 cycle, rate);
        check(rate > 116736.0 / 536871.0, "sustained rate above the block's 0.217 beats per cycle");
      end
    join
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_chl_mem: seed %0d", seed);

    cfg = '0;
    cfg.tm_base = 40'h01_0000_0000;
    cfg.tm_tiles = 16'd24;
    cfg.s1_base = 40'h02_0000_0000;
    cfg.s1_blocks = 16'd36;
    cfg.cand_base = 40'h03_0000_5000;
    cfg.cand_records = 16'd13;
    cfg.starve_limit = 16'd64;
    cfg.mem_timeout = 24'd0;
    clear_clients();
    for (int c = 0; c < RD_CLIENTS; c++) rd_open[c] = 0;
    for (int c = 0; c < WR_CLIENTS; c++) wr_open[c] = 0;

    // Check outputs during reset
    repeat (5) @(posedge clk);
    check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready,
          "channels quiet during reset");
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(m_axi_rready && m_axi_bready, "RREADY and BREADY high after reset");

    $display("[%0d] phase 1: mixed traffic on all rings", cycle);
    mixed_traffic(150, 20, 300);
    wait_quiet("phase 1", 20000);
    fork
      read_request(1, RING_TM, 0, 6000, 4095, 8'd77);
      write_run(2, RING_S1, NUM_STREAMS - 1, 500, 4095, 8'd77, 0);
    join
    wait_quiet("phase 1 longest runs", 40000);

    $display("[%0d] phase 2: sustained rate", cycle);
    throughput();
    wait_quiet("phase 2", 20000);

    $display("[%0d] phase 3: SLVERR, stray responses and late responses", cycle);
    cfg.mem_timeout = 24'(TIMEOUT_CYCLES);
    error_phase = 1'b1;
    stray_reads = 5;
    stray_writes = 4;
    delay_reads = 2;
    delay_writes = 2;
    mixed_traffic(20, 30, 120);
    wait_quiet("phase 3", 40000);
    error_phase = 1'b0;

    $display("[%0d] phase 4: every ID quarantined", cycle);
    delay_all = 1'b1;
    fork
      read_request(0, RING_TM, 0, 0, 128, 8'd200);
      write_run(1, RING_TM, 0, 3000, 64, 8'd200, 0);
    join
    repeat (TIMEOUT_CYCLES + 300) @(posedge clk);
    delay_all = 1'b0;
    begin
      longint ar_before;
      longint aw_before;
      int quarantine_before;
      ar_before = ar_count;
      aw_before = aw_count;
      quarantine_before = fault_count[FAULT_QUARANTINE];
      expect_refusal = 1'b1;
      fork
        read_request(1, RING_S1, 5, 570, 20, 8'd201);
        write_run(0, RING_CAND, 0, 11, 3, 8'd201, 0);
      join
      repeat (100) @(posedge clk);
      expect_refusal = 1'b0;
      check(rd_open[1] == 0 && wr_open[0] == 0, "refused runs completed at once");
      check(ar_count == ar_before && aw_count == aw_before, "refused runs issued no burst");
      check(fault_count[FAULT_QUARANTINE] > quarantine_before, "quarantine fault raised");
    end
    wait_quiet("phase 4 late responses", 20000);
    mixed_traffic(8, 10, 40);
    wait_quiet("phase 4 recovery", 20000);

    $display("[%0d] phase 5: reset with bursts outstanding", cycle);
    cfg.mem_timeout = 24'd0;
    fork
      read_request(0, RING_TM, 0, 200, 64, 8'd90);
      read_request(1, RING_S1, 3, 10, 40, 8'd91);
      write_run(1, RING_TM, 0, 900, 32, 8'd92, 0);
    join
    while (aw_queue.size() != 0 || b_queue.size() == 0 || rd_bursts.size() == 0) @(posedge clk);
    reset_engine();
    begin
      int waited;
      waited = 0;
      while ((rd_bursts.size() != 0 || b_queue.size() != 0) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 5000, "responses from before the reset returned");
    end
    wait_quiet("phase 5 stray responses", 2000);
    mixed_traffic(8, 10, 40);
    wait_quiet("phase 5 recovery", 20000);

    // Compare event counts with the slave
    check(event_count[int'(EV_RRESP_ERROR)] == expected_rresp, $sformatf(
          "RRESP_ERROR %0d expected %0d", event_count[int'(EV_RRESP_ERROR)], expected_rresp));
    check(event_count[int'(EV_BRESP_ERROR)] == expected_bresp, $sformatf(
          "BRESP_ERROR %0d expected %0d", event_count[int'(EV_BRESP_ERROR)], expected_bresp));
    check(event_count[int'(EV_TIMEOUT)] == expected_timeouts, $sformatf(
          "TIMEOUT %0d expected %0d", event_count[int'(EV_TIMEOUT)], expected_timeouts));
    check(event_count[int'(EV_STRAY)] == expected_strays, $sformatf(
          "STRAY %0d expected %0d", event_count[int'(EV_STRAY)], expected_strays));
    check(expected_rresp > 0 && expected_bresp > 0 && expected_strays > 9,
          "error cases were exercised");
    check(
        fault_count[FAULT_RRESP] > 0 && fault_count[FAULT_BRESP] > 0 &&
          fault_count[FAULT_TIMEOUT] > 0 && fault_count[FAULT_STRAY] > 0,
        "fault pulses seen");
    begin
      int missing;
      missing = 0;
      foreach (expected_writes[addr]) missing += expected_writes[addr].size();
      check(missing == 0, $sformatf("%0d written beats never landed", missing));
    end

    $display("[%0d] %0d read beats, %0d written beats, %0d AR, %0d AW", cycle, r_beats, w_beats,
             ar_count, aw_count);
    $display("[%0d] runs per ring %0d %0d %0d, %0d past a stream end, %0d across 4 KB", cycle,
             ring_runs[0], ring_runs[1], ring_runs[2], wrapping_runs, page_crossing_runs);
    check(
        ring_runs[0] > 0 && ring_runs[1] > 0 && ring_runs[2] > 0 && wrapping_runs > 0 &&
          page_crossing_runs > 0,
        "every ring, stream wrap and page crossing exercised");
    finish_test("tb_chl_mem");
  end

  // Start the monitors
  initial begin
    fork
      read_monitor(0);
      read_monitor(1);
      ack_monitor(0);
      ack_monitor(1);
      ack_monitor(2);
    join_none
  end

endmodule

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
  import chl_tier_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_COARSE = 8;
  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_STREAMS = NUM_COARSE * NUM_SUBBANDS;
  localparam int RD_CLIENTS = 2;
  localparam int WR_CLIENTS = 6;
  localparam int TIER_CLIENT = 3;
  localparam int MAX_CYCLES = 400_000;
  localparam int MAX_FAILURES = 1000;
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
  chl_tier_wr_if tier1_wr ();
  chl_tier_wr_if tier2_wr ();
  chl_tier_wr_if tier3_wr ();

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
      .tier1_wr(tier1_wr),
      .tier2_wr(tier2_wr),
      .tier3_wr(tier3_wr),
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

  // Tier k of 1 to 3 has its own time-major ring and NUM_COARSE / 2 * NUM_SUBBANDS stage-1 streams
  function automatic longint tm_tiles(input int tier);
    return (tier == 0) ? longint'(cfg.tm_tiles) : longint'(cfg.tier_tm_tiles[tier-1]);
  endfunction

  function automatic longint s1_blocks(input int tier);
    return (tier == 0) ? longint'(cfg.s1_blocks) : longint'(cfg.tier_s1_blocks[tier-1]);
  endfunction

  function automatic longint stream_beats(input ring_e ring, input int tier);
    case (ring)
      RING_TM: return tm_tiles(tier) * NUM_CHANNELS;
      RING_S1: return 16 * s1_blocks(tier);
      default: return longint'(cfg.cand_records);
    endcase
  endfunction

  function automatic longint stream_count(input ring_e ring, input int tier);
    if (ring != RING_S1) return 1;
    return (tier == 0) ? NUM_STREAMS : NUM_STREAMS / 2;
  endfunction

  function automatic longint beat_addr(input ring_e ring, input int tier, input int stream,
                                       input int offset, input int beat);
    longint position;
    longint base;
    position = (longint'(offset) + beat) % stream_beats(ring, tier);
    case (ring)
      RING_TM: base = (tier == 0) ? longint'(cfg.tm_base) : longint'(cfg.tier_tm_base[tier-1]);
      RING_S1: begin
        base = (tier == 0) ? longint'(cfg.s1_base) : longint'(cfg.tier_s1_base[tier-1]);
        base += 512 * longint'(stream) * s1_blocks(tier);
      end
      default: base = longint'(cfg.cand_base);
    endcase
    return base + BEAT_BYTES * position;
  endfunction

  // Byte lanes of parts f to p of a tier tile: bytes f * 32 / D to (p + 1) * 32 / D - 1
  function automatic logic [AXI_STRB_W-1:0] part_strobe(input int tier, input int first,
                                                        input int part);
    int width;
    width = AXI_STRB_W >> tier;
    part_strobe = '0;
    for (int b = first * width; b < (part + 1) * width; b++) part_strobe[b] = 1'b1;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] lane_mask(input logic [AXI_STRB_W-1:0] strobe);
    for (int b = 0; b < AXI_STRB_W; b++) lane_mask[8*b+:8] = {8{strobe[b]}};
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
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
  } write_beat_t;

  write_beat_t expected_writes[longint][$];

  // Bytes the bus wrote into the tier time-major rings, and the outcome of each tier burst
  int tier_bytes[longint];
  bit count_tier_bytes = 1'b0;
  bit tier_burst_failed[longint];
  int tier_bursts_failed = 0;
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

  // Tier whose time-major ring holds the address, 0 for none
  function automatic int tier_of_addr(input longint addr);
    for (int t = 1; t <= NUM_TIERS; t++) begin
      if (addr >= longint'(cfg.tier_tm_base[t-1]) &&
          addr < longint'(cfg.tier_tm_base[t-1]) + BEAT_BYTES * stream_beats(
              RING_TM, t
          )) begin
        return t;
      end
    end
    return 0;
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
        if (tier_of_addr(addr) != 0) tier_burst_failed[addr] = burst.late;
        aw_queue.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        longint addr;
        int match;
        w_beats++;
        if (aw_queue.size() == 0) begin
          check(1'b0, "W beat follows its AW");
        end else begin
          addr = aw_queue[0].addr + 32 * aw_queue[0].received;
          check(m_axi_wlast == (aw_queue[0].received == aw_queue[0].len), "WLAST position");
          match = -1;
          if (expected_writes.exists(addr)) begin
            for (int i = 0; i < expected_writes[addr].size(); i++) begin
              if (expected_writes[addr][i].strobe == m_axi_wstrb &&
                  ((expected_writes[addr][i].data ^ m_axi_wdata) & lane_mask(
                      m_axi_wstrb
                  )) == '0) begin
                match = i;
                break;
              end
            end
          end
          check(match >= 0, $sformatf(
                "write at %h expected with this data and WSTRB %h", addr, m_axi_wstrb));
          if (match >= 0) expected_writes[addr].delete(match);
          if (count_tier_bytes && tier_of_addr(addr) != 0) begin
            for (int b = 0; b < AXI_STRB_W; b++) begin
              if (m_axi_wstrb[b]) tier_bytes[addr+b]++;
            end
          end
          if (error_address(addr)) begin
            aw_queue[0].error = 1'b1;
            if (tier_of_addr(aw_queue[0].addr) != 0) tier_burst_failed[aw_queue[0].addr] = 1'b1;
          end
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
    int tier;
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
  int tier_runs[NUM_TIERS+1][2];
  int tier_wrapping_runs = 0;
  int wrapping_runs = 0;
  int page_crossing_runs = 0;

  function automatic void note_run(input ring_e ring, input int tier, input int stream,
                                   input int offset, input int beats);
    ring_runs[int'(ring)]++;
    if (ring != RING_CAND) tier_runs[tier][int'(ring)]++;
    if (longint'(offset) + beats > stream_beats(ring, tier)) begin
      wrapping_runs++;
      if (tier != 0) tier_wrapping_runs++;
    end
    if ((beat_addr(
            ring, tier, stream, offset, 0
        ) >> 12) != (beat_addr(
            ring, tier, stream, offset, beats - 1
        ) >> 12)) begin
      page_crossing_runs++;
    end
  endfunction

  // Stage 1 writes the stage-1 rings of every tier, the other writers the base rings only
  function automatic void random_run(output ring_e ring, output int tier, output int stream,
                                     output int offset, output int beats, input int max_beats,
                                     input bit any_tier, input bit tm_tiers);
    longint size;
    int pick;
    pick = $urandom_range(9);
    ring = (pick < 4) ? RING_TM : (pick < 8) ? RING_S1 : RING_CAND;
    tier = 0;
    if (any_tier && (ring == RING_S1 || (ring == RING_TM && tm_tiers))) begin
      tier = $urandom_range(NUM_TIERS);
    end
    stream = $urandom_range(int'(stream_count(ring, tier)) - 1);
    size = stream_beats(ring, tier);
    offset = (pick % 3 == 0) ? int'(size) - 1 - $urandom_range(12) : $urandom_range(int'(size) - 1);
    pick = $urandom_range(99);
    beats = (pick < 60) ?
        1 + $urandom_range(31) : (pick < 95) ? 1 + $urandom_range(160) : 1 + $urandom_range(600);
    if (beats > max_beats) beats = max_beats;
  endfunction

  task automatic read_request(input int client, input ring_e ring, input int tier, input int stream,
                              input int offset, input int beats, input logic [TAG_W-1:0] tag);
    mem_req_t request;
    request = '0;
    request.ring = ring;
    request.tier = TIER_W'(tier);
    request.stream = STREAM_W'(stream);
    request.offset = OFFSET_W'(offset);
    request.beats = RUN_W'(beats);
    request.tag = tag;
    rd_runs[client][tag].active = 1'b1;
    rd_runs[client][tag].ring = ring;
    rd_runs[client][tag].tier = tier;
    rd_runs[client][tag].stream = stream;
    rd_runs[client][tag].offset = offset;
    rd_runs[client][tag].beats = beats;
    rd_runs[client][tag].received = 0;
    rd_runs[client][tag].refused = expect_refusal;
    rd_open[client]++;
    note_run(ring, tier, stream, offset, beats);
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
    int tier;
    int stream;
    int offset;
    int beats;
    tag = TAG_W'($urandom);
    for (int n = 0; n < runs; n++) begin
      while (rd_open[client] >= MAX_OUTSTANDING_RUNS || rd_runs[client][tag].active) begin
        @(posedge clk);
      end
      random_run(ring, tier, stream, offset, beats, max_beats, 1'b1, 1'b1);
      read_request(client, ring, tier, stream, offset, beats, tag);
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
          addr = beat_addr(run.ring, run.tier, run.stream, run.offset, int'(beat));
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
    int tier;
    longint addr;
  } wr_run_t;

  wr_run_t wr_runs[WR_CLIENTS][256];
  int wr_open[WR_CLIENTS];
  longint wr_runs_done = 0;
  int error_acks = 0;
  int tier_error_acks = 0;
  int tier_acks = 0;
  int ranged_tier_bursts = 0;

  // Beats of the tier burst in progress, taken back when a reset cuts it short
  longint tier_staged_addr[NUM_TIERS][$];
  write_beat_t tier_staged_beat[NUM_TIERS][$];

  function automatic logic [AXI_DATA_W-1:0] write_data(input int client, input int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int j = 0; j < AXI_DATA_W / 32; j++) value[32*j+:32] = $urandom;
    value[7:0]  = 8'(client);
    value[19:8] = 12'(beat);
    return value;
  endfunction

  task automatic write_run(input int client, input ring_e ring, input int tier, input int stream,
                           input int offset, input int beats, input logic [TAG_W-1:0] tag,
                           input int gap);
    mem_req_t request;
    logic [AXI_DATA_W-1:0] value;
    longint addr;
    request = '0;
    request.ring = ring;
    request.tier = TIER_W'(tier);
    request.stream = STREAM_W'(stream);
    request.offset = OFFSET_W'(offset);
    request.beats = RUN_W'(beats);
    request.tag = tag;
    wr_runs[client][tag].active = 1'b1;
    wr_runs[client][tag].beats = beats;
    wr_runs[client][tag].acked = 0;
    wr_runs[client][tag].refused = expect_refusal;
    wr_runs[client][tag].tier = 0;
    wr_open[client]++;
    note_run(ring, tier, stream, offset, beats);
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
      addr  = beat_addr(ring, tier, stream, offset, k);
      if (!expect_refusal) expected_writes[addr].push_back('{value, '1});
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

  // Tier client k offers one burst: 8 lines from an 8-aligned beat offset of its ring, with the
  // bytes of parts first to part
  task automatic tier_request(input int tier, input int offset, input int first, input int part,
                              input logic [TAG_W-1:0] tag);
    @(posedge clk);
    #1;
    case (tier)
      1: begin
        tier1_wr.req_offset = OFFSET_W'(offset);
        tier1_wr.req_first = PLACE_W'(first);
        tier1_wr.req_part = PLACE_W'(part);
        tier1_wr.req_tag = tag;
        tier1_wr.req_valid = 1'b1;
        `WAIT_READY(tier1_wr.req_ready)
        tier1_wr.req_valid = 1'b0;
      end
      2: begin
        tier2_wr.req_offset = OFFSET_W'(offset);
        tier2_wr.req_first = PLACE_W'(first);
        tier2_wr.req_part = PLACE_W'(part);
        tier2_wr.req_tag = tag;
        tier2_wr.req_valid = 1'b1;
        `WAIT_READY(tier2_wr.req_ready)
        tier2_wr.req_valid = 1'b0;
      end
      default: begin
        tier3_wr.req_offset = OFFSET_W'(offset);
        tier3_wr.req_first = PLACE_W'(first);
        tier3_wr.req_part = PLACE_W'(part);
        tier3_wr.req_tag = tag;
        tier3_wr.req_valid = 1'b1;
        `WAIT_READY(tier3_wr.req_ready)
        tier3_wr.req_valid = 1'b0;
      end
    endcase
  endtask

  task automatic tier_beat(input int tier, input logic [AXI_DATA_W-1:0] value,
                           input logic [AXI_STRB_W-1:0] strobe);
    case (tier)
      1: begin
        tier1_wr.data = value;
        tier1_wr.strb = strobe;
        tier1_wr.data_valid = 1'b1;
        `WAIT_READY(tier1_wr.data_ready)
        tier1_wr.data_valid = 1'b0;
      end
      2: begin
        tier2_wr.data = value;
        tier2_wr.strb = strobe;
        tier2_wr.data_valid = 1'b1;
        `WAIT_READY(tier2_wr.data_ready)
        tier2_wr.data_valid = 1'b0;
      end
      default: begin
        tier3_wr.data = value;
        tier3_wr.strb = strobe;
        tier3_wr.data_valid = 1'b1;
        `WAIT_READY(tier3_wr.data_ready)
        tier3_wr.data_valid = 1'b0;
      end
    endcase
  endtask

  task automatic tier_write(input int tier, input int offset, input int first, input int part,
                            input logic [TAG_W-1:0] tag, input int gap);
    int client;
    logic [AXI_DATA_W-1:0] value;
    logic [AXI_STRB_W-1:0] strobe;
    longint addr;
    client = TIER_CLIENT + tier - 1;
    strobe = part_strobe(tier, first, part);
    addr   = beat_addr(RING_TM, tier, 0, offset, 0);
    if (first != part && !expect_refusal) ranged_tier_bursts++;
    wr_runs[client][tag].active = 1'b1;
    wr_runs[client][tag].beats = TIER_BURST;
    wr_runs[client][tag].acked = 0;
    wr_runs[client][tag].refused = expect_refusal;
    wr_runs[client][tag].tier = tier;
    wr_runs[client][tag].addr = addr;
    wr_open[client]++;
    note_run(RING_TM, tier, 0, offset, TIER_BURST);
    tier_staged_addr[tier-1].delete();
    tier_staged_beat[tier-1].delete();
    tier_request(tier, offset, first, part, tag);

    // Send the lines with the bytes of the parts set and the other bytes 0
    for (int k = 0; k < TIER_BURST; k++) begin
      value = write_data(client, k) & lane_mask(strobe);
      addr  = beat_addr(RING_TM, tier, 0, offset, k);
      repeat ($urandom_range(
          99
      ) < 20 ? $urandom_range(
          gap
      ) : 0) begin
        @(posedge clk);
        #1;
      end
      if (!expect_refusal) begin
        expected_writes[addr].push_back('{value, strobe});
        tier_staged_addr[tier-1].push_back(addr);
        tier_staged_beat[tier-1].push_back('{value, strobe});
      end
      tier_beat(tier, value, strobe);
    end
    tier_staged_addr[tier-1].delete();
    tier_staged_beat[tier-1].delete();
  endtask

  // Take back the expected beats of a tier burst that a reset cut short
  function automatic void drop_staged(input int tier);
    foreach (tier_staged_addr[tier-1][i]) begin
      longint addr;
      addr = tier_staged_addr[tier-1][i];
      for (int j = 0; j < expected_writes[addr].size(); j++) begin
        if (expected_writes[addr][j] == tier_staged_beat[tier-1][i]) begin
          expected_writes[addr].delete(j);
          break;
        end
      end
    end
    tier_staged_addr[tier-1].delete();
    tier_staged_beat[tier-1].delete();
  endfunction

  // Keep one burst per address open, so that the slave's outcome names one burst
  function automatic bit tier_addr_busy(input int client, input longint addr);
    for (int t = 0; t < 256; t++) begin
      if (wr_runs[client][t].active && wr_runs[client][t].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Random tier bursts: a random slot and group, a quarter of them at the ring's end, and half of
  // them with a run of parts
  task automatic tier_client(input int tier, input int bursts, input int gap);
    logic [TAG_W-1:0] tag;
    int client;
    int offset;
    int first;
    int part;
    client = TIER_CLIENT + tier - 1;
    tag = TAG_W'($urandom);
    for (int n = 0; n < bursts; n++) begin
      while (wr_open[client] >= MAX_OUTSTANDING_RUNS || wr_runs[client][tag].active) begin
        @(posedge clk);
      end
      offset = int'($urandom_range(int'(stream_beats(RING_TM, tier)) / TIER_BURST - 1)) *
          TIER_BURST;
      if ($urandom_range(3) == 0) offset = int'(stream_beats(RING_TM, tier)) - TIER_BURST;
      part  = $urandom_range(tier_factor(tier - 1) - 1);
      first = ($urandom_range(1) == 0) ? part : $urandom_range(part);
      while (tier_addr_busy(client, beat_addr(RING_TM, tier, 0, offset, 0))) @(posedge clk);
      tier_write(tier, offset, first, part, tag, gap);
      tag++;
      repeat ($urandom_range(gap)) @(posedge clk);
    end
  endtask

  // Whole tier tiles as the tier unit writes them: the parts in order, some of them empty. Each
  // part with data writes from the first unwritten part to its own, and an empty last part
  // writes the rest when an earlier part held data.
  task automatic tier_tile(input int tier, input int slot, input int gap);
    logic [TAG_W-1:0] tag;
    int client;
    int parts;
    int first;
    bit [7:0] data_parts;
    client = TIER_CLIENT + tier - 1;
    parts = tier_factor(tier - 1);
    tag = TAG_W'($urandom);
    data_parts = 8'($urandom) & 8'((1 << parts) - 1);
    if (data_parts == '0) data_parts[$urandom_range(parts-1)] = 1'b1;
    $display("[%0d] tier %0d tile at slot %0d, parts with data %08b", cycle, tier, slot,
             data_parts);
    first = 0;
    for (int part = 0; part < parts; part++) begin
      if (!data_parts[part] && part != parts - 1) continue;
      for (int group = 0; group < NUM_CHANNELS / TIER_BURST; group++) begin
        while (wr_open[client] >= MAX_OUTSTANDING_RUNS || wr_runs[client][tag].active) begin
          @(posedge clk);
        end
        tier_write(tier, slot * NUM_CHANNELS + group * TIER_BURST, first, part, tag, gap);
        tag++;
      end
      first = part + 1;
    end
  endtask

  task automatic write_client(input int client, input int runs, input int gap, input int max_beats);
    logic [TAG_W-1:0] tag;
    ring_e ring;
    int tier;
    int stream;
    int offset;
    int beats;
    tag = TAG_W'($urandom);
    for (int n = 0; n < runs; n++) begin
      while (wr_open[client] >= MAX_OUTSTANDING_RUNS || wr_runs[client][tag].active) begin
        @(posedge clk);
      end
      random_run(ring, tier, stream, offset, beats, max_beats, client == 2, 1'b0);
      write_run(client, ring, tier, stream, offset, beats, tag, gap);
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
        2: begin
          valid = sb1_wr.ack_valid;
          tag   = sb1_wr.ack_tag;
          beats = sb1_wr.ack_beats;
          error = sb1_wr.ack_error;
        end
        3: begin
          valid = tier1_wr.ack_valid;
          tag   = tier1_wr.ack_tag;
          beats = tier1_wr.ack_beats;
          error = tier1_wr.ack_error;
        end
        4: begin
          valid = tier2_wr.ack_valid;
          tag   = tier2_wr.ack_tag;
          beats = tier2_wr.ack_beats;
          error = tier2_wr.ack_error;
        end
        default: begin
          valid = tier3_wr.ack_valid;
          tag   = tier3_wr.ack_tag;
          beats = tier3_wr.ack_beats;
          error = tier3_wr.ack_error;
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

        // A tier burst fails exactly when it was refused, answered with an error or ran out
        if (wr_runs[client][tag].tier != 0) begin
          bit failed;
          failed = wr_runs[client][tag].refused ||
              (tier_burst_failed.exists(wr_runs[client][tag].addr) &&
               tier_burst_failed[wr_runs[client][tag].addr]);
          check(beats == 4'(TIER_BURST) && error == failed, $sformatf(
                "tier %0d burst at %h acknowledged for %0d beats, error %0d expected %0d",
                wr_runs[client][tag].tier,
                wr_runs[client][tag].addr,
                beats,
                error,
                failed
                ));
          tier_acks++;
          if (error) tier_error_acks++;
        end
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

  // Whole tier tiles: each byte of the two tiles of each tier written once, nothing else
  task automatic check_tier_tiles();
    int bad;
    int seen;
    longint line;
    bad  = 0;
    seen = 0;
    for (int t = 1; t <= NUM_TIERS; t++) begin
      for (int tile = 0; tile < 2; tile++) begin
        int slot;
        slot = (tile == 0) ? int'(tm_tiles(t)) - 1 : 0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          line = longint'(cfg.tier_tm_base[t-1]) + BEAT_BYTES * (longint'(slot) * NUM_CHANNELS + c);
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (!tier_bytes.exists(line + b) || tier_bytes[line+b] != 1) bad++;
            else seen++;
          end
        end
      end
    end
    check(bad == 0 && tier_bytes.size() == seen, $sformatf(
          "tier tiles: %0d bytes written once, %0d bytes missed or written twice, %0d written in all",
          seen,
          bad,
          tier_bytes.size()
          ));
  endtask

  // Write arbitration: clients whose requests have waited STARVE_LIMIT cycles go first, each
  // once in a round, and the order is out, corner turn, tiers 1 to 3, stage 1
  int priority_rank[WR_CLIENTS] = '{0, 1, 5, 2, 3, 4};
  bit arb_served[WR_CLIENTS];
  int arb_wait[WR_CLIENTS];
  int arb_max_wait[WR_CLIENTS];
  int starved_grants = 0;
  longint last_grant_cycle = 0;
  int longest_run = 0;
  longint aw_before_cut;

  always @(negedge clk) begin
    bit valid[WR_CLIENTS];
    bit ready[WR_CLIENTS];
    int expected;
    int granted;
    bit any_starving;
    valid = '{
        out_wr.req_valid,
        ctt_wr.req_valid,
        sb1_wr.req_valid,
        tier1_wr.req_valid,
        tier2_wr.req_valid,
        tier3_wr.req_valid
    };
    ready = '{
        out_wr.req_ready,
        ctt_wr.req_ready,
        sb1_wr.req_ready,
        tier1_wr.req_ready,
        tier2_wr.req_ready,
        tier3_wr.req_ready
    };
    if (!rst_n) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        arb_wait[c]   = 0;
        arb_served[c] = 1'b0;
      end
    end else begin
      expected = -1;
      granted = -1;
      any_starving = 1'b0;
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (ready[c]) begin
          check(granted < 0 && valid[c], "one write client granted, with a request");
          granted = c;
        end
        if (valid[c] && arb_wait[c] >= int'(cfg.starve_limit) && !arb_served[c] &&
            (!any_starving || priority_rank[c] < priority_rank[expected])) begin
          any_starving = 1'b1;
          expected = c;
        end
      end
      if (!any_starving) begin
        for (int c = 0; c < WR_CLIENTS; c++) begin
          if (valid[c] && (expected < 0 || priority_rank[c] < priority_rank[expected])) begin
            expected = c;
          end
        end
      end
      if (granted >= 0) begin
        if (int'(cycle - last_grant_cycle) > longest_run)
          longest_run = int'(cycle - last_grant_cycle);
        last_grant_cycle = cycle;
        check(granted == expected, $sformatf(
              "write grant to client %0d, expected %0d (waits %p)", granted, expected, arb_wait));
        if (any_starving) begin
          for (int c = 0; c < WR_CLIENTS; c++) begin
            if (valid[c] && priority_rank[c] < priority_rank[granted]) begin
              starved_grants++;
              break;
            end
          end
        end
      end

      // The round ends when every starving client has been served
      if (granted >= 0 && any_starving) arb_served[granted] = 1'b1;
      begin
        bit open_round;
        open_round = 1'b0;
        for (int c = 0; c < WR_CLIENTS; c++) begin
          if (valid[c] && !ready[c] && arb_wait[c] >= int'(cfg.starve_limit) && !arb_served[c]) begin
            open_round = 1'b1;
          end
        end
        if (!open_round) for (int c = 0; c < WR_CLIENTS; c++) arb_served[c] = 1'b0;
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (!valid[c] || ready[c]) arb_wait[c] = 0;
        else arb_wait[c]++;
        if (arb_wait[c] > arb_max_wait[c]) arb_max_wait[c] = arb_wait[c];
      end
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
    // Stop a broken engine early, because its stray bursts only slow the slave down
    if (cycle > MAX_CYCLES || failed > MAX_FAILURES) begin
      $display(
          "[%0d] FAIL watchdog expired or %0d checks failed, slave holds %0d reads, %0d AW, %0d B",
          cycle, failed, rd_bursts.size(), aw_queue.size(), b_queue.size());
      report_open_runs();
      stop_at_watchdog();
    end
  end

  task automatic clear_clients();
    sb1_rd.req_valid = 1'b0;
    sb2_rd.req_valid = 1'b0;
    ctt_wr.req_valid = 1'b0;
    sb1_wr.req_valid = 1'b0;
    out_wr.req_valid = 1'b0;
    ctt_wr.data_valid = 1'b0;
    sb1_wr.data_valid = 1'b0;
    out_wr.data_valid = 1'b0;
    tier1_wr.req_valid = 1'b0;
    tier2_wr.req_valid = 1'b0;
    tier3_wr.req_valid = 1'b0;
    tier1_wr.data_valid = 1'b0;
    tier2_wr.data_valid = 1'b0;
    tier3_wr.data_valid = 1'b0;
  endtask

  function automatic bit writes_open();
    for (int c = 0; c < WR_CLIENTS; c++) if (wr_open[c] != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_quiet(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!(idle && rd_open[0] == 0 && rd_open[1] == 0 && !writes_open() &&
             rd_bursts.size() == 0 && b_queue.size() == 0) && waited < limit) begin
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
      tier_client(1, runs / 2, gap);
      tier_client(2, runs / 2, gap);
      tier_client(3, runs / 2, gap);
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
    cfg.tier_enable = '1;
    cfg.tier_tm_base[0] = 40'h04_0000_0000;
    cfg.tier_tm_base[1] = 40'h04_1000_0000;
    cfg.tier_tm_base[2] = 40'h05_0000_3000;
    cfg.tier_tm_tiles[0] = 16'd40;
    cfg.tier_tm_tiles[1] = 16'd28;
    cfg.tier_tm_tiles[2] = 16'd22;
    cfg.tier_s1_base[0] = 40'h06_0000_0000;
    cfg.tier_s1_base[1] = 40'h06_8000_0000;
    cfg.tier_s1_base[2] = 40'h07_0000_1000;
    cfg.tier_s1_blocks[0] = 16'd36;
    cfg.tier_s1_blocks[1] = 16'd37;
    cfg.tier_s1_blocks[2] = 16'd41;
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
      read_request(1, RING_TM, 0, 0, 6000, 4095, 8'd77);
      write_run(2, RING_S1, 0, NUM_STREAMS - 1, 500, 4095, 8'd77, 0);
    join
    wait_quiet("phase 1 longest runs", 40000);
    fork
      read_request(0, RING_TM, 3, 0, 5000, 3000, 8'd78);
      write_run(2, RING_S1, 2, NUM_STREAMS / 2 - 1, 400, 900, 8'd78, 0);
    join
    wait_quiet("phase 1 longest tier runs", 40000);

    $display("[%0d] phase 2: sustained rate", cycle);
    throughput();
    wait_quiet("phase 2", 20000);

    $display("[%0d] phase 2a: whole tier tiles at the end and the start of each tier ring", cycle);
    tier_bytes.delete();
    count_tier_bytes = 1'b1;
    fork
      read_client(0, 30, 10, 64);
      read_client(1, 30, 10, 64);
      write_client(1, 20, 10, 64);
      write_client(2, 20, 10, 64);
      for (int t = 1; t <= NUM_TIERS; t++) begin
        fork
          automatic int tier = t;
          begin
            tier_tile(tier, int'(tm_tiles(tier)) - 1, 4);
            tier_tile(tier, 0, 4);
          end
        join_none
      end
    join
    wait fork;
    wait_quiet("phase 2a", 40000);
    count_tier_bytes = 1'b0;
    check_tier_tiles();

    $display("[%0d] phase 2b: every write client busy, starvation limit 12", cycle);
    cfg.starve_limit = 16'd12;
    for (int c = 0; c < WR_CLIENTS; c++) arb_max_wait[c] = 0;
    longest_run = 0;
    last_grant_cycle = cycle;
    fork
      write_client(0, 40, 0, 8);
      write_client(1, 40, 0, 24);
      write_client(2, 40, 0, 24);
      tier_client(1, 60, 0);
      tier_client(2, 60, 0);
      tier_client(3, 60, 0);
    join
    wait_quiet("phase 2b", 40000);
    $display("[%0d] longest wait per write client %p, longest run %0d cycles", cycle, arb_max_wait,
             longest_run);

    // A starving request waits at most for one run of each other client
    for (int c = 0; c < WR_CLIENTS; c++) begin
      check(arb_max_wait[c] <= 12 + WR_CLIENTS * longest_run, $sformatf(
            "write client %0d waited %0d cycles at most", c, arb_max_wait[c]));
    end
    cfg.starve_limit = 16'd64;
    check(starved_grants > 0, $sformatf(
          "%0d grants went to a starving client out of order", starved_grants));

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
      read_request(0, RING_TM, 0, 0, 0, 128, 8'd200);
      write_run(1, RING_TM, 0, 0, 3000, 64, 8'd200, 0);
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
        read_request(1, RING_S1, 0, 5, 570, 20, 8'd201);
        write_run(0, RING_CAND, 0, 0, 11, 3, 8'd201, 0);
        tier_write(2, 3 * TIER_BURST, 0, 1, 8'd201, 0);
      join
      repeat (100) @(posedge clk);
      expect_refusal = 1'b0;
      check(rd_open[1] == 0 && wr_open[0] == 0 && wr_open[TIER_CLIENT+1] == 0,
            "refused runs completed at once");
      check(ar_count == ar_before && aw_count == aw_before, "refused runs issued no burst");
      check(fault_count[FAULT_QUARANTINE] > quarantine_before, "quarantine fault raised");
    end
    wait_quiet("phase 4 late responses", 20000);
    mixed_traffic(8, 10, 40);
    wait_quiet("phase 4 recovery", 20000);

    $display("[%0d] phase 5: reset with bursts outstanding", cycle);
    cfg.mem_timeout = 24'd0;
    fork
      read_request(0, RING_TM, 0, 0, 200, 64, 8'd90);
      read_request(1, RING_S1, 0, 3, 10, 40, 8'd91);
      write_run(1, RING_TM, 0, 0, 900, 32, 8'd92, 0);
      tier_write(3, 5 * TIER_BURST, 1, 3, 8'd92, 0);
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

    $display("[%0d] phase 6: reset in the middle of a tier burst", cycle);
    aw_before_cut = aw_count;
    tier_request(1, 11 * TIER_BURST, 1, 1, 8'd94);
    for (int k = 0; k < 3; k++) begin
      tier_beat(1, write_data(TIER_CLIENT, k) & lane_mask(part_strobe(1, 1, 1)), part_strobe(1, 1, 1
                ));
    end
    reset_engine();
    clear_clients();
    repeat (20) @(posedge clk);
    check(aw_count == aw_before_cut, "no AW for the tier burst cut by the reset");
    mixed_traffic(8, 10, 40);
    wait_quiet("phase 6 recovery", 20000);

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
    check(tier_error_acks > 1 && tier_acks > tier_error_acks, $sformatf(
          "%0d tier bursts acknowledged, %0d of them failed", tier_acks, tier_error_acks));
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
    for (int t = 1; t <= NUM_TIERS; t++) begin
      $display("[%0d] tier %0d: %0d time-major runs, %0d stage-1 runs", cycle, t,
               tier_runs[t][int'(RING_TM)], tier_runs[t][int'(RING_S1)]);
      check(tier_runs[t][int'(RING_TM)] > 0 && tier_runs[t][int'(RING_S1)] > 0, $sformatf(
            "tier %0d rings exercised", t));
    end
    check(tier_wrapping_runs > 0, $sformatf("%0d tier runs past a stream end", tier_wrapping_runs));
    $display("[%0d] %0d tier bursts with a run of parts", cycle, ranged_tier_bursts);
    check(ranged_tier_bursts > 0, "tier bursts with a run of parts written");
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
      ack_monitor(3);
      ack_monitor(4);
      ack_monitor(5);
    join_none
  end

endmodule

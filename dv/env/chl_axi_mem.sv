// Interconnect and LPDDR model

module chl_axi_mem
  import chl_pkg::*;
  import chl_env_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic awvalid,
    output logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,

    input logic wvalid,
    output logic wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,

    output logic bvalid,
    input logic bready,
    output logic [AXI_ID_W-1:0] bid,
    output logic [1:0] bresp,

    input logic arvalid,
    output logic arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic [2:0] arprot,

    output logic rvalid,
    input logic rready,
    output logic [AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast
);

  localparam int BEAT_SIZE = 5;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [3:0] CACHE_EXPECTED = 4'b0011;
  localparam int PAGE_BYTES = 4096;
  localparam int AXI_RESP_DECERR = 3;

  // Settings
  chl_mem_store store = new();
  chl_rng rng = new(11);
  int latency_min = 32;
  int latency_max = 128;
  int withhold_percent = 50;
  bit interleave = 1;
  bit keep_across_reset = 0;
  chl_error_range error_ranges[$];
  int drop_reads = 0;
  int drop_writes = 0;
  longint unsigned drop_after = 0;
  int late_cycles = -1;
  chl_error_range drop_range;
  int hold_writes = 0;
  int hold_cycles = 0;
  longint unsigned hold_after = 0;
  chl_error_range hold_range;
  int stray_reads = 0;
  int stray_writes = 0;
  bit errors_expected = 0;
  bit decode_errors = 0;

  // Results
  int checks;
  int errors;
  int read_bursts;
  int write_bursts;
  int read_error_beats;
  int write_error_bursts;
  int dropped_reads;
  int dropped_writes;
  int held_writes;
  int strays_sent;
  int max_reads_open;
  int max_writes_open;
  longint unsigned cycle;

  // Traffic in flight
  chl_axi_burst reads[$];
  chl_axi_burst write_addresses[$];
  chl_axi_burst writes[$];
  logic [AXI_DATA_W-1:0] write_beats[$];
  logic [AXI_STRB_W-1:0] write_strobes[$];
  bit write_lasts[$];

  // Address ranges whose writes may set part of WSTRB, such as the tier time-major rings
  chl_error_range partial_ranges[$];
  chl_axi_burst read_current;
  bit read_holding;
  bit write_holding;
  chl_axi_burst write_current;
  bit stray_read_holding;
  bit stray_write_holding;
  bit in_reset = 1;
  bit reset_seen;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors_expected) $display("[%0d] axi: flagged as expected: %s", cycle, what);
      else $display("ERROR: [%0d] axi: %s", cycle, what);
    end
  endfunction

  function automatic int draw_latency();
    return rng.range(latency_min, latency_max);
  endfunction

  function automatic bit ready_draw();
    return rng.range(0, 99) >= withhold_percent;
  endfunction

  function automatic int open_reads();
    return reads.size();
  endfunction

  function automatic int open_writes();
    return write_addresses.size() + writes.size();
  endfunction

  function automatic bit read_id_open(int id);
    foreach (reads[i]) if (reads[i].id == id) return 1;
    return 0;
  endfunction

  function automatic bit write_id_open(int id);
    foreach (write_addresses[i]) if (write_addresses[i].id == id) return 1;
    foreach (writes[i]) if (writes[i].id == id) return 1;
    return 0;
  endfunction

  // Check one address request of the master
  function automatic void check_request(string channel, longint unsigned addr, int len, int size, int burst,
                                        int cache, int prot);
    longint unsigned page_offset = addr % PAGE_BYTES;
    check(len < AXI_MAX_BURST, $sformatf("%s burst of %0d beats at 0x%010h", channel, len + 1, addr));
    check(size == BEAT_SIZE, $sformatf("%s size %0d at 0x%010h", channel, size, addr));
    check(burst == BURST_INCR, $sformatf("%s burst type %0d at 0x%010h", channel, burst, addr));
    check(cache == CACHE_EXPECTED && prot == 0, $sformatf("%s cache %0h prot %0h", channel, cache, prot));
    check(addr % BEAT_BYTES == 0, $sformatf("%s address 0x%010h not beat aligned", channel, addr));
    check(page_offset + longint'(len + 1) * BEAT_BYTES <= PAGE_BYTES, $sformatf(
          "%s burst at 0x%010h of %0d beats crosses 4 KB", channel, addr, len + 1));
  endfunction

  // Answer an error range with DECERR when set, else with SLVERR
  function automatic logic [1:0] error_resp(bit error);
    if (!error) return 2'(AXI_RESP_OKAY);
    return decode_errors ? 2'(AXI_RESP_DECERR) : 2'(AXI_RESP_SLVERR);
  endfunction

  function automatic bit take_error(longint unsigned addr, int beats, bit is_read);
    foreach (error_ranges[i]) begin
      chl_error_range range = error_ranges[i];
      bit kind = is_read ? range.reads : range.writes;
      if (kind && range.remaining != 0 && cycle >= range.after && addr + BEAT_BYTES * beats > range.low &&
          addr <= range.high) begin
        if (range.remaining > 0) range.remaining--;
        return 1;
      end
    end
    return 0;
  endfunction

  // A null range takes every address
  function automatic bit in_range(chl_error_range range, longint unsigned addr);
    return range == null || (addr >= range.low && addr <= range.high);
  endfunction

  function automatic bit partial_allowed(longint unsigned addr);
    foreach (partial_ranges[i]) if (addr >= partial_ranges[i].low && addr <= partial_ranges[i].high) return 1;
    return 0;
  endfunction

  function automatic void accept_read();
    chl_axi_burst burst = new();

    check_request("read", araddr, arlen, arsize, arburst, arcache, arprot);
    check(!read_id_open(arid), $sformatf("read ID %0d reused while open", arid));
    check(open_reads() < RD_SLOTS, "more than 16 reads outstanding");
    burst.id = arid;
    burst.addr = araddr;
    burst.beats = int'(arlen) + 1;
    burst.due = cycle + draw_latency();
    if (take_error(araddr, burst.beats, 1)) repeat (burst.beats) burst.error.push_back(1);
    else repeat (burst.beats) burst.error.push_back(0);
    if (drop_reads > 0 && cycle >= drop_after) begin
      drop_reads--;
      dropped_reads++;
      burst.dropped = 1;
      if (late_cycles < 0) burst.never = 1;
      else burst.due = cycle + late_cycles;
      $display("[%0d] axi: holding back the response of read ID %0d at 0x%010h", cycle, arid, araddr);
    end
    reads.push_back(burst);
    read_bursts++;
    if (reads.size() > max_reads_open) max_reads_open = reads.size();
  endfunction

  function automatic void accept_write_address();
    chl_axi_burst burst = new();

    check_request("write", awaddr, awlen, awsize, awburst, awcache, awprot);
    check(awid < WR_SLOTS, $sformatf("write ID %0d above 7", awid));
    check(!write_id_open(awid), $sformatf("write ID %0d reused while open", awid));
    check(open_writes() < WR_SLOTS, "more than 8 writes outstanding");
    burst.id = awid;
    burst.addr = awaddr;
    burst.beats = int'(awlen) + 1;
    burst.error.push_back(take_error(awaddr, burst.beats, 0));
    write_addresses.push_back(burst);
    write_bursts++;
    if (open_writes() > max_writes_open) max_writes_open = open_writes();
  endfunction

  // Pair W beats with their AW in order
  function automatic void match_writes();
    while (write_addresses.size() > 0 && write_beats.size() > 0) begin
      chl_axi_burst burst = write_addresses[0];
      bit last = write_lasts.pop_front();
      logic [AXI_STRB_W-1:0] strobe = write_strobes.pop_front();
      longint unsigned beat_addr = burst.addr + BEAT_BYTES * burst.data.size();

      check(&strobe || partial_allowed(beat_addr), $sformatf("WSTRB 0x%08h not all ones at 0x%010h", strobe, beat_addr));
      burst.strobes.push_back(strobe);
      burst.data.push_back(write_beats.pop_front());
      if (burst.data.size() < burst.beats) begin
        check(!last, $sformatf("WLAST on beat %0d of a %0d-beat burst at 0x%010h", burst.data.size(),
                               burst.beats, burst.addr));
        if (!last) continue;
      end else begin
        check(last, $sformatf("WLAST missing on beat %0d of the burst at 0x%010h", burst.beats, burst.addr));
      end

      // Complete the burst
      void'(write_addresses.pop_front());
      if (!burst.error[0])
        foreach (burst.data[i]) store.write_bytes(burst.addr + BEAT_BYTES * i, burst.data[i], burst.strobes[i]);
      burst.due = cycle + draw_latency();
      if (drop_writes > 0 && cycle >= drop_after && in_range(drop_range, burst.addr)) begin
        chl_write_report report = new();
        drop_writes--;
        dropped_writes++;
        burst.dropped = 1;
        if (late_cycles < 0) burst.never = 1;
        else burst.due = cycle + late_cycles;
        report.id = burst.id;
        report.addr = burst.addr;
        report.data = burst.data;
        report.resp = AXI_RESP_SLVERR;
        void'(store.reports.try_put(report));
        $display("[%0d] axi: holding back the response of write ID %0d at 0x%010h", cycle, burst.id, burst.addr);
      end else if (hold_writes > 0 && cycle >= hold_after && in_range(hold_range, burst.addr)) begin
        hold_writes--;
        held_writes++;
        burst.due = cycle + hold_cycles;
        $display("[%0d] axi: answering write ID %0d at 0x%010h after %0d cycles", cycle, burst.id, burst.addr,
                 hold_cycles);
      end
      writes.push_back(burst);
    end
  endfunction

  // Pick the next burst to answer, oldest per ID first
  function automatic int pick(ref chl_axi_burst queue[$], input chl_axi_burst current, input bit keep);
    int eligible[$];

    if (keep && current != null) foreach (queue[i]) if (queue[i] == current && current.done > 0) return i;
    foreach (queue[i]) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older_same_id = 1;
      if (!queue[i].never && queue[i].due <= cycle && !older_same_id) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    return eligible[rng.range(0, eligible.size() - 1)];
  endfunction

  function automatic int free_id(int limit, bit is_read);
    int candidates[$];
    for (int id = 0; id < limit; id++)
      if (is_read ? !read_id_open(id) : !write_id_open(id)) candidates.push_back(id);
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction

  function automatic void enter_reset();
    if (keep_across_reset) begin
      stray_reads += reads.size();
      stray_writes += writes.size() + write_addresses.size();
      $display("[%0d] axi: %0d reads and %0d writes open at reset come back as strays", cycle, reads.size(),
               writes.size() + write_addresses.size());
    end
    reads.delete();
    writes.delete();
    write_addresses.delete();
    write_beats.delete();
    write_lasts.delete();
    write_strobes.delete();
    read_current = null;
    write_current = null;
    read_holding = 0;
    write_holding = 0;
    stray_read_holding = 0;
    stray_write_holding = 0;
  endfunction

  initial begin
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    bid = 0;
    bresp = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_seen && in_reset && (awvalid || wvalid || arvalid)) check(0, "AXI valid asserted during reset");
      if (!in_reset) enter_reset();
      in_reset = 1;
      reset_seen = 1;
      awready <= 0;
      wready <= 0;
      arready <= 0;
      bvalid <= 0;
      rvalid <= 0;
    end else begin
      in_reset = 0;
      if (reset_seen && !(rready && bready)) check(0, "RREADY or BREADY low outside reset");

      // Take requests and write data
      if (arvalid && arready) accept_read();
      if (awvalid && awready) accept_write_address();
      if (wvalid && wready) begin
        write_beats.push_back(wdata);
        write_strobes.push_back(wstrb);
        write_lasts.push_back(wlast);
      end
      match_writes();

      // Retire the read beat just taken
      if (rvalid && rready) begin
        if (stray_read_holding) begin
          stray_read_holding = 0;
          strays_sent++;
        end else begin
          if (read_current.error[read_current.done]) read_error_beats++;
          read_current.done++;
          if (read_current.done == read_current.beats) begin
            foreach (reads[i]) if (reads[i] == read_current) begin
              reads.delete(i);
              break;
            end
            read_current = null;
          end
        end
        read_holding = 0;
      end

      // Retire the write response just taken
      if (bvalid && bready) begin
        if (stray_write_holding) begin
          stray_write_holding = 0;
          strays_sent++;
        end else begin
          if (!write_current.dropped) begin
            automatic chl_write_report report = new();
            report.id = write_current.id;
            report.addr = write_current.addr;
            report.data = write_current.data;
            report.resp = error_resp(write_current.error[0]);
            void'(store.reports.try_put(report));
          end
          if (write_current.error[0]) write_error_bursts++;
          foreach (writes[i]) if (writes[i] == write_current) begin
            writes.delete(i);
            break;
          end
          write_current = null;
        end
        write_holding = 0;
      end

      // Offer the next read beat
      if (!read_holding) begin
        automatic int index = pick(reads, read_current, !interleave);
        automatic int id = stray_reads > 0 ? free_id(RD_SLOTS, 1) : -1;
        if (id >= 0 && (index < 0 || rng.chance(0.5))) begin
          stray_reads--;
          stray_read_holding = 1;
          read_holding = 1;
          rvalid <= 1;
          rid <= AXI_ID_W'(id);
          rdata <= rng.beat();
          rresp <= AXI_RESP_OKAY;
          rlast <= 1;
        end else if (index >= 0) begin
          automatic chl_axi_burst burst = reads[index];
          read_current = burst;
          read_holding = 1;
          rvalid <= 1;
          rid <= AXI_ID_W'(burst.id);
          rdata <= store.read(burst.addr + BEAT_BYTES * burst.done);
          rresp <= error_resp(burst.error[burst.done]);
          rlast <= burst.done == burst.beats - 1;
        end else begin
          rvalid <= 0;
        end
      end

      // Offer the next write response
      if (!write_holding) begin
        automatic int index = pick(writes, null, 0);
        automatic int id = stray_writes > 0 ? free_id(WR_SLOTS, 0) : -1;
        if (id >= 0 && (index < 0 || rng.chance(0.5))) begin
          stray_writes--;
          stray_write_holding = 1;
          write_holding = 1;
          bvalid <= 1;
          bid <= AXI_ID_W'(id);
          bresp <= AXI_RESP_OKAY;
        end else if (index >= 0) begin
          write_current = writes[index];
          write_holding = 1;
          bvalid <= 1;
          bid <= AXI_ID_W'(write_current.id);
          bresp <= error_resp(write_current.error[0]);
        end else begin
          bvalid <= 0;
        end
      end

      arready <= ready_draw();
      awready <= ready_draw();
      wready <= ready_draw();
    end
  end

  // Request stability, disabled on the sampled reset because the current value has
  // already risen when the only edge of a one-edge reset is checked
  property stable_until_ready(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!$sampled(rst_n)) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert_ar_stable :
  assert property (stable_until_ready(arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst, arcache, arprot})))
  else begin
    errors++;
    $display("ERROR: [%0d] axi: AR request changed before ARREADY", cycle);
  end

  assert_aw_stable :
  assert property (stable_until_ready(awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst, awcache, awprot})))
  else begin
    errors++;
    $display("ERROR: [%0d] axi: AW request changed before AWREADY", cycle);
  end

  assert_w_stable :
  assert property (stable_until_ready(wvalid, wready, 512'({wdata, wstrb, wlast})))
  else begin
    errors++;
    $display("ERROR: [%0d] axi: W beat changed before WREADY", cycle);
  end

endmodule

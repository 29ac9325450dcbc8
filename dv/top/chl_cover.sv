// Top-level functional coverage

module chl_cover
  import chl_pkg::*;
  import chl_env_pkg::*;
#(
    parameter int NUM_CHANNELS = 256,
    parameter int NUM_COARSE = 8
) (
    input logic clk,
    input logic rst_n,

    // Spectrum packets
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic s_axis_tlast,

    // Memory port
    input logic awvalid,
    input logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic bvalid,
    input logic bready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic rvalid,
    input logic rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [1:0] rresp,

    // Host
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic irq,

    // Trigger records
    input logic trig_tvalid,
    input logic trig_tready,
    input logic trig_tlast
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_STREAMS = NUM_COARSE * NUM_SUBBANDS;
  localparam longint unsigned TILE_SLOT_BYTES = longint'(NUM_CHANNELS) * BEAT_BYTES;
  localparam longint unsigned S1_SLOT_BYTES = 512;
  localparam longint unsigned RECORD_BYTES = 32;
  localparam int UNPACED_OUTAGE = 65536;

  // Packet outcomes, in the order the header checks apply
  localparam int PKT_GOOD = 0;
  localparam int PKT_CRC = 1;
  localparam int PKT_BEAM = 2;
  localparam int PKT_RANGE_FIRST = 3;
  localparam int PKT_RANGE_COUNT = 4;
  localparam int PKT_RANGE_ZERO = 5;
  localparam int PKT_RANGE_END = 6;
  localparam int PKT_TLAST_HEADER = 7;
  localparam int PKT_TLAST_EARLY = 8;
  localparam int PKT_TLAST_MISSING = 9;

  // Distance of a packet from the newest spectrum sent
  localparam int GAP_FIRST = 0;
  localparam int GAP_SAME = 1;
  localparam int GAP_NEXT = 2;
  localparam int GAP_BEHIND_WINDOW = 3;
  localparam int GAP_BEHIND_FAR = 4;
  localparam int GAP_IN_WINDOW = 5;
  localparam int GAP_BEYOND_WINDOW = 6;
  localparam int GAP_BEYOND_RESYNC = 7;

  localparam int OUTAGE_PACED_WINDOW = 0;
  localparam int OUTAGE_PACED_BLOCK = 1;
  localparam int OUTAGE_UNPACED = 2;

  localparam int RING_TM = 0;
  localparam int RING_S1 = 1;
  localparam int RING_CAND = 2;
  localparam int RING_NONE = 3;

  localparam int WRAP_TM_WRITE = 0;
  localparam int WRAP_TM_READ = 1;
  localparam int WRAP_S1_WRITE = 2;
  localparam int WRAP_S1_READ = 3;
  localparam int WRAP_CAND_WRITE = 4;
  localparam int LAST_TM_READ = 5;
  localparam int LAST_S1_READ = 6;

  localparam int SWAP_BEFORE_ENABLE = 0;
  localparam int SWAP_FIRST = 1;
  localparam int SWAP_MID = 2;
  localparam int SWAP_LAST = 3;

  localparam int TABLES_NONE = 0;
  localparam int TABLES_PLAIN = 1;
  localparam int TABLES_FLUSH = 2;
  localparam int TABLES_HISTORY = 3;
  localparam int TABLES_BOTH = 4;

  localparam int APB_READ = 0;
  localparam int APB_WRITE = 1;
  localparam int APB_UNALIGNED = 2;
  localparam int APB_UNLISTED = 3;
  localparam int APB_TABLE_REFUSED = 4;
  localparam int APB_RING_REFUSED = 5;
  localparam int APB_CLEAR = 6;
  localparam int APB_WAIT = 7;
  localparam int APB_IRQ = 8;

  localparam int ENABLE_QUIET = 0;
  localparam int ENABLE_FLOWING = 1;
  localparam int DISABLE_QUIET = 2;
  localparam int DISABLE_FLOWING = 3;
  localparam int FLOWING_CYCLES = 4096;

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // Covergroups
  covergroup cov_packet with function sample (int outcome);
    outcome: coverpoint outcome {
      bins good = {PKT_GOOD};
      bins crc = {PKT_CRC};
      bins beam = {PKT_BEAM};
      bins range_first = {PKT_RANGE_FIRST};
      bins range_count = {PKT_RANGE_COUNT};
      bins range_zero = {PKT_RANGE_ZERO};
      bins range_end = {PKT_RANGE_END};
      bins tlast_on_header = {PKT_TLAST_HEADER};
      bins tlast_early = {PKT_TLAST_EARLY};
      bins tlast_missing = {PKT_TLAST_MISSING};
    }
  endgroup

  covergroup cov_packet_flags with function sample (bit invalid);
    invalid: coverpoint invalid {bins set = {1};}
  endgroup

  covergroup cov_spectrum_gap with function sample (int distance);
    distance: coverpoint distance {
      bins first = {GAP_FIRST};
      bins same = {GAP_SAME};
      bins next = {GAP_NEXT};
      bins behind_in_window = {GAP_BEHIND_WINDOW};
      bins behind_beyond_window = {GAP_BEHIND_FAR};
      bins gap_in_window = {GAP_IN_WINDOW};
      bins gap_beyond_window = {GAP_BEYOND_WINDOW};
      bins gap_beyond_resync = {GAP_BEYOND_RESYNC};
    }
  endgroup

  covergroup cov_outage with function sample (int kind);
    kind: coverpoint kind {
      bins paced_beyond_window = {OUTAGE_PACED_WINDOW};
      bins paced_beyond_block = {OUTAGE_PACED_BLOCK};
      bins unpaced = {OUTAGE_UNPACED};
    }
  endgroup

  covergroup cov_read_response with function sample (int resp, int ring);
    resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    ring: coverpoint ring {
      bins time_major = {RING_TM};
      bins stage1 = {RING_S1};
    }
    resp_ring: cross resp, ring;
  endgroup

  covergroup cov_write_response with function sample (int resp, int ring);
    resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    ring: coverpoint ring {
      bins time_major = {RING_TM};
      bins stage1 = {RING_S1};
      bins candidates = {RING_CAND};
    }
    resp_ring: cross resp, ring;
  endgroup

  covergroup cov_stray with function sample (bit is_read);
    direction: coverpoint is_read {
      bins write = {0};
      bins read = {1};
    }
  endgroup

  covergroup cov_read_timeout with function sample (int id);
    id: coverpoint id {bins id[] = {[0 : RD_SLOTS - 1]};}
  endgroup

  covergroup cov_write_timeout with function sample (int id);
    id: coverpoint id {bins id[] = {[0 : WR_SLOTS - 1]};}
  endgroup

  covergroup cov_ring with function sample (int kind);
    kind: coverpoint kind {
      bins time_major_write_wrap = {WRAP_TM_WRITE};
      bins time_major_read_wrap = {WRAP_TM_READ};
      bins stage1_write_wrap = {WRAP_S1_WRITE};
      bins stage1_read_wrap = {WRAP_S1_READ};
      bins candidate_write_wrap = {WRAP_CAND_WRITE};
      bins time_major_last_slot_read = {LAST_TM_READ};
      bins stage1_last_slot_read = {LAST_S1_READ};
    }
  endgroup

  covergroup cov_swap with function sample (int point, int tables);
    point: coverpoint point {
      bins before_enable = {SWAP_BEFORE_ENABLE};
      bins first_spectrum = {SWAP_FIRST};
      bins mid_block = {SWAP_MID};
      bins last_spectrum = {SWAP_LAST};
    }
    tables: coverpoint tables {
      bins none = {TABLES_NONE};
      bins plain = {TABLES_PLAIN};
      bins flush = {TABLES_FLUSH};
      bins history = {TABLES_HISTORY};
      bins flush_and_history = {TABLES_BOTH};
    }
  endgroup

  covergroup cov_apb with function sample (int kind);
    kind: coverpoint kind {
      bins read = {APB_READ};
      bins write = {APB_WRITE};
      bins unaligned = {APB_UNALIGNED};
      bins unlisted = {APB_UNLISTED};
      bins table_refused = {APB_TABLE_REFUSED};
      bins ring_register_refused = {APB_RING_REFUSED};
      bins clear_counters = {APB_CLEAR};
      bins wait_state = {APB_WAIT};
      bins irq_raised = {APB_IRQ};
    }
  endgroup

  covergroup cov_trigger with function sample (int stall, bit second_beat);
    stall: coverpoint stall {
      bins one = {1};
      bins short = {[2 : 15]};
      bins long = {[16 : $]};
    }
    beat: coverpoint second_beat {
      bins first = {0};
      bins second = {1};
    }
  endgroup

  covergroup cov_reset with function sample (bit packet_open, bit reads_open, bit writes_open);
    packet: coverpoint packet_open {bins mid_packet = {1};}
    reads: coverpoint reads_open {bins bursts_open = {1};}
    writes: coverpoint writes_open {bins bursts_open = {1};}
  endgroup

  covergroup cov_reset_length with function sample (int edges);
    edges: coverpoint edges {
      bins one_edge = {1};
      bins two_edges = {2};
      bins several_edges = {[3:$]};
    }
  endgroup

  covergroup cov_enable with function sample (int change);
    change: coverpoint change {
      bins enable_quiet = {ENABLE_QUIET};
      bins enable_flowing = {ENABLE_FLOWING};
      bins disable_quiet = {DISABLE_QUIET};
      bins disable_flowing = {DISABLE_FLOWING};
    }
  endgroup

  cov_packet packet_cg = new();
  cov_packet_flags packet_flags_cg = new();
  cov_spectrum_gap gap_cg = new();
  cov_outage outage_cg = new();
  cov_read_response read_cg = new();
  cov_write_response write_cg = new();
  cov_stray stray_cg = new();
  cov_read_timeout read_timeout_cg = new();
  cov_write_timeout write_timeout_cg = new();
  cov_ring ring_cg = new();
  cov_swap swap_cg = new();
  cov_apb apb_cg = new();
  cov_trigger trigger_cg = new();
  cov_reset reset_cg = new();
  cov_reset_length reset_length_cg = new();
  cov_enable enable_cg = new();

  // Registers as written by the host
  bit enable;
  bit [15:0] beam_id;
  bit [15:0] resync_limit;
  bit [23:0] spectrum_period;
  bit [AXI_ADDR_W-1:0] tm_base;
  bit [15:0] tm_tiles;
  bit [AXI_ADDR_W-1:0] s1_base;
  bit [15:0] s1_blocks;
  bit [AXI_ADDR_W-1:0] cand_base;
  bit [15:0] cand_records;
  bit [23:0] mem_timeout;
  bit [2:0] table_select;
  bit tables_flush;
  bit tables_history;
  bit tables_written;

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic void reset_registers();
    enable = 0;
    beam_id = 0;
    resync_limit = 1024;
    spectrum_period = 0;
    tm_base = 0;
    tm_tiles = 64;
    s1_base = 0;
    s1_blocks = 36;
    cand_base = 0;
    cand_records = 16;
    mem_timeout = 24'd65535;
    table_select = 0;
    tables_flush = 0;
    tables_history = 0;
    tables_written = 0;
  endfunction

  // Ring and slot of an address
  function automatic void locate(longint unsigned addr, output int ring, output int stream, output int slot);
    ring = RING_NONE;
    stream = 0;
    slot = 0;
    if (addr >= tm_base && addr < tm_base + TILE_SLOT_BYTES * tm_tiles) begin
      ring = RING_TM;
      slot = int'((addr - tm_base) / TILE_SLOT_BYTES);
    end else if (addr >= s1_base && addr < s1_base + S1_SLOT_BYTES * s1_blocks * NUM_STREAMS) begin
      ring = RING_S1;
      stream = int'((addr - s1_base) / (S1_SLOT_BYTES * s1_blocks));
      slot = int'(((addr - s1_base) % (S1_SLOT_BYTES * s1_blocks)) / S1_SLOT_BYTES);
    end else if (addr >= cand_base && addr < cand_base + RECORD_BYTES * cand_records) begin
      ring = RING_CAND;
      slot = int'((addr - cand_base) / RECORD_BYTES);
    end
  endfunction

  // Packet parser state
  logic [63:0] header0;
  logic [63:0] header1;
  int beat_number;
  int header_outcome;
  int expected_beats;
  bit packet_counted;
  bit discarding;
  bit have_newest;
  bit [HDR_INDEX_W-1:0] newest;
  longint unsigned idle_cycles;
  bit [2:0] outage_sampled;

  // Memory state
  int read_ring[RD_SLOTS];
  int read_left[RD_SLOTS];
  longint unsigned read_age[RD_SLOTS];
  longint unsigned read_limit[RD_SLOTS];
  bit read_timed[RD_SLOTS];
  int write_ring[WR_SLOTS];
  bit write_open[WR_SLOTS];
  longint unsigned write_age[WR_SLOTS];
  longint unsigned write_limit[WR_SLOTS];
  bit write_timed[WR_SLOTS];
  int last_tm_write;
  int last_tm_read;
  int last_s1_write;
  int last_s1_read[NUM_STREAMS];
  int last_cand_write;

  // Trigger and host state
  int stall_cycles;
  bit stall_second;
  bit irq_before;

  function automatic void reset_state();
    beat_number = 0;
    discarding = 0;
    have_newest = 0;
    idle_cycles = 0;
    outage_sampled = 0;
    foreach (read_left[i]) read_left[i] = 0;
    foreach (write_open[i]) write_open[i] = 0;
    last_tm_write = -1;
    last_tm_read = -1;
    last_s1_write = -1;
    foreach (last_s1_read[i]) last_s1_read[i] = -1;
    last_cand_write = -1;
    stall_cycles = 0;
  endfunction

  initial begin
    reset_registers();
    reset_state();
  end

  // Classify a header by the first check that fails
  function automatic int classify_header(logic [63:0] beat0, logic [63:0] beat1);
    int first = beat1[15:0];
    int count = beat1[31:16];
    if (chl_header_crc(beat0, beat1) != beat1[63:48]) return PKT_CRC;
    if (beat0[63:48] != beam_id) return PKT_BEAM;
    if (first % GROUP_CHANNELS != 0) return PKT_RANGE_FIRST;
    if (count % GROUP_CHANNELS != 0) return PKT_RANGE_COUNT;
    if (count == 0) return PKT_RANGE_ZERO;
    if (first + count > NUM_CHANNELS) return PKT_RANGE_END;
    return PKT_GOOD;
  endfunction

  // Distance of a good packet from the newest spectrum, as the window sees it
  function automatic void note_distance(bit [HDR_INDEX_W-1:0] index);
    longint distance;
    int kind;
    if (!have_newest) begin
      gap_cg.sample(GAP_FIRST);
      have_newest = 1;
      newest = index;
      return;
    end
    distance = longint'(signed'(index - newest));
    if (distance == 0) kind = GAP_SAME;
    else if (distance == 1) kind = GAP_NEXT;
    else if (distance < 0 && distance >= -longint'(REORDER_DEPTH - 1)) kind = GAP_BEHIND_WINDOW;
    else if (distance < 0) kind = GAP_BEHIND_FAR;
    else if (distance <= longint'(REORDER_DEPTH)) kind = GAP_IN_WINDOW;
    else if (distance < longint'(resync_limit)) kind = GAP_BEYOND_WINDOW;
    else kind = GAP_BEYOND_RESYNC;
    gap_cg.sample(kind);
    if (distance > 0) newest = index;
  endfunction

  // Follow the packet stream
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_number = 0;
      discarding = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        idle_cycles = 0;
        outage_sampled = 0;
        if (discarding) begin
          if (s_axis_tlast) discarding = 0;
        end else begin
          if (beat_number == 0) begin
            header0 = s_axis_tdata;
            packet_counted = enable;
          end
          if (beat_number == 1) begin
            header1 = s_axis_tdata;
            header_outcome = classify_header(header0, header1);
            expected_beats = 2 + int'(header1[31:16]) / GROUP_CHANNELS;
          end
          if (s_axis_tlast) begin
            if (packet_counted) begin
              if (beat_number < 2) packet_cg.sample(beat_number == 1 && header_outcome != PKT_GOOD ?
                                                   header_outcome : PKT_TLAST_HEADER);
              else if (header_outcome != PKT_GOOD) packet_cg.sample(header_outcome);
              else if (beat_number + 1 < expected_beats) packet_cg.sample(PKT_TLAST_EARLY);
              else begin
                packet_cg.sample(PKT_GOOD);
                if (header1[32]) packet_flags_cg.sample(1'b1);
                note_distance(header0[HDR_INDEX_W-1:0]);
              end
            end
            beat_number = 0;
          end else if (beat_number >= 1 && header_outcome == PKT_GOOD && beat_number + 1 == expected_beats) begin
            if (packet_counted) packet_cg.sample(PKT_TLAST_MISSING);
            discarding = 1;
            beat_number = 0;
          end else begin
            beat_number++;
          end
        end
      end else if (beat_number == 0) begin
        idle_cycles++;
      end

      // Outage, with and without the pacing clock
      if (enable && have_newest) begin
        if (spectrum_period != 0) begin
          if (!outage_sampled[0] && idle_cycles > longint'(spectrum_period) * (REORDER_DEPTH + 1)) begin
            outage_cg.sample(OUTAGE_PACED_WINDOW);
            outage_sampled[0] = 1;
          end
          if (!outage_sampled[1] && idle_cycles > longint'(spectrum_period) * (BLOCK_SPECTRA + 1)) begin
            outage_cg.sample(OUTAGE_PACED_BLOCK);
            outage_sampled[1] = 1;
          end
        end else if (!outage_sampled[2] && idle_cycles > UNPACED_OUTAGE) begin
          outage_cg.sample(OUTAGE_UNPACED);
          outage_sampled[2] = 1;
        end
      end
    end
  end

  // Follow the memory port
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_left[i]) read_left[i] = 0;
      foreach (write_open[i]) write_open[i] = 0;
    end else begin
      int ring;
      int stream;
      int slot;

      // Read requests
      if (arvalid && arready) begin
        locate(araddr, ring, stream, slot);
        read_ring[arid] = ring;
        read_left[arid] = int'(arlen) + 1;
        read_age[arid] = 0;
        read_limit[arid] = mem_timeout;
        read_timed[arid] = 0;
        if (ring == RING_TM) begin
          if (slot == int'(tm_tiles) - 1) ring_cg.sample(LAST_TM_READ);
          if (slot == 0 && last_tm_read == int'(tm_tiles) - 1) ring_cg.sample(WRAP_TM_READ);
          last_tm_read = slot;
        end else if (ring == RING_S1) begin
          if (slot == int'(s1_blocks) - 1) ring_cg.sample(LAST_S1_READ);
          if (slot == 0 && last_s1_read[stream] == int'(s1_blocks) - 1) ring_cg.sample(WRAP_S1_READ);
          last_s1_read[stream] = slot;
        end
      end

      // Write requests
      if (awvalid && awready && awid < WR_SLOTS) begin
        locate(awaddr, ring, stream, slot);
        write_ring[awid] = ring;
        write_open[awid] = 1;
        write_age[awid] = 0;
        write_limit[awid] = mem_timeout;
        write_timed[awid] = 0;
        if (ring == RING_TM) begin
          if (slot < last_tm_write) ring_cg.sample(WRAP_TM_WRITE);
          last_tm_write = slot;
        end else if (ring == RING_S1 && stream == 0) begin
          if (slot < last_s1_write) ring_cg.sample(WRAP_S1_WRITE);
          last_s1_write = slot;
        end else if (ring == RING_CAND) begin
          if (slot < last_cand_write) ring_cg.sample(WRAP_CAND_WRITE);
          last_cand_write = slot;
        end
      end

      // Read beats, and strays for IDs with no open burst
      if (rvalid && rready) begin
        if (read_left[rid] == 0) begin
          stray_cg.sample(1'b1);
        end else begin
          read_cg.sample(int'(rresp), read_ring[rid]);
          read_left[rid]--;
        end
      end

      // Write responses
      if (bvalid && bready) begin
        if (bid >= WR_SLOTS || !write_open[bid]) begin
          stray_cg.sample(1'b0);
        end else begin
          write_cg.sample(int'(bresp), write_ring[bid]);
          write_open[bid] = 0;
        end
      end

      // Bursts outstanding past the timeout in force at their handshake
      for (int id = 0; id < RD_SLOTS; id++) begin
        if (read_left[id] > 0) begin
          read_age[id]++;
          if (read_limit[id] != 0 && read_age[id] > read_limit[id] && !read_timed[id]) begin
            read_timeout_cg.sample(id);
            read_timed[id] = 1;
          end
        end
      end
      for (int id = 0; id < WR_SLOTS; id++) begin
        if (write_open[id]) begin
          write_age[id]++;
          if (write_limit[id] != 0 && write_age[id] > write_limit[id] && !write_timed[id]) begin
            write_timeout_cg.sample(id);
            write_timed[id] = 1;
          end
        end
      end
    end
  end

  // Note what a reset cuts off, before the followers clear their state
  always @(negedge rst_n) begin
    bit reads_open;
    bit writes_open;
    reads_open = 0;
    writes_open = 0;
    foreach (read_left[i]) if (read_left[i] != 0) reads_open = 1;
    foreach (write_open[i]) if (write_open[i]) writes_open = 1;
    if (beat_number != 0 || discarding || reads_open || writes_open)
      reset_cg.sample(beat_number != 0 || discarding, reads_open, writes_open);
  end

  // Count the clock edges that sample the reset
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edges++;
  end

  always @(posedge rst_n) begin
    if (reset_edges != 0) reset_length_cg.sample(reset_edges);
    reset_edges = 0;
  end

  // Follow the host
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_registers();
      reset_state();
      irq_before = 0;
    end else begin
      if (irq && !irq_before) apb_cg.sample(APB_IRQ);
      irq_before = irq;
      if (psel && penable && !pready) apb_cg.sample(APB_WAIT);
      if (psel && penable && pready) begin
        if (pslverr) begin
          if (paddr[1:0] != 2'b00) apb_cg.sample(APB_UNALIGNED);
          else if (paddr == REG_TBL_DATA) apb_cg.sample(APB_TABLE_REFUSED);
          else if (pwrite && paddr >= REG_TM_BASE_LO && paddr <= REG_CAND_RECORDS) apb_cg.sample(APB_RING_REFUSED);
          else apb_cg.sample(APB_UNLISTED);
        end else if (!pwrite) begin
          apb_cg.sample(APB_READ);
        end else begin
          apb_cg.sample(APB_WRITE);
          write_register(paddr, pwdata, pstrb);
        end
      end
    end
  end

  function automatic void write_register(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] word;
    case (addr)
      REG_CTRL: begin
        if (strobe[0]) begin
          if (data[2]) apb_cg.sample(APB_CLEAR);
          if (data[1]) swap_cg.sample(swap_point(), swap_tables());
          if (data[0] != enable) begin
            bit flowing = idle_cycles < FLOWING_CYCLES;
            enable_cg.sample(data[0] ? (flowing ? ENABLE_FLOWING : ENABLE_QUIET) :
                             (flowing ? DISABLE_FLOWING : DISABLE_QUIET));
          end
          if (data[1]) begin
            tables_flush = 0;
            tables_history = 0;
            tables_written = 0;
          end
          if (data[0] && !enable) begin
            have_newest = 0;
            idle_cycles = 0;
          end
          enable = data[0];
        end
      end
      REG_BEAM_ID: beam_id = merge(32'(beam_id), data, strobe);
      REG_RESYNC_LIMIT: resync_limit = merge(32'(resync_limit), data, strobe);
      REG_SPECTRUM_PERIOD: spectrum_period = merge(32'(spectrum_period), data, strobe);
      REG_TM_BASE_LO: begin
        word = merge(32'(tm_base[31:0]), data, strobe);
        tm_base[31:0] = {word[31:12], 12'h000};
      end
      REG_TM_BASE_HI: begin
        word = merge(32'(tm_base[39:32]), data, strobe);
        tm_base[39:32] = word[7:0];
      end
      REG_TM_TILES: tm_tiles = merge(32'(tm_tiles), data, strobe);
      REG_S1_BASE_LO: begin
        word = merge(32'(s1_base[31:0]), data, strobe);
        s1_base[31:0] = {word[31:12], 12'h000};
      end
      REG_S1_BASE_HI: begin
        word = merge(32'(s1_base[39:32]), data, strobe);
        s1_base[39:32] = word[7:0];
      end
      REG_S1_BLOCKS: s1_blocks = merge(32'(s1_blocks), data, strobe);
      REG_CAND_BASE_LO: begin
        word = merge(32'(cand_base[31:0]), data, strobe);
        cand_base[31:0] = {word[31:12], 12'h000};
      end
      REG_CAND_BASE_HI: begin
        word = merge(32'(cand_base[39:32]), data, strobe);
        cand_base[39:32] = word[7:0];
      end
      REG_CAND_RECORDS: cand_records = merge(32'(cand_records), data, strobe);
      REG_MEM_TIMEOUT: mem_timeout = merge(32'(mem_timeout), data, strobe);
      REG_TBL_SEL: table_select = merge(32'(table_select), data, strobe);
      REG_TBL_DATA: begin
        tables_written = 1;
        if (table_select == TBL_K2 || table_select == TBL_DMF) tables_flush = 1;
        if (table_select == TBL_K1 || table_select == TBL_DMC) tables_history = 1;
      end
      default: ;
    endcase
  endfunction

  // Block position of the newest spectrum sent when a swap is requested
  function automatic int swap_point();
    if (!enable || !have_newest) return SWAP_BEFORE_ENABLE;
    if (newest[BLOCK_W-1:0] == '0) return SWAP_FIRST;
    if (newest[BLOCK_W-1:0] == '1) return SWAP_LAST;
    return SWAP_MID;
  endfunction

  function automatic int swap_tables();
    if (tables_flush && tables_history) return TABLES_BOTH;
    if (tables_flush) return TABLES_FLUSH;
    if (tables_history) return TABLES_HISTORY;
    if (tables_written) return TABLES_PLAIN;
    return TABLES_NONE;
  endfunction

  // Follow the voltage-buffer controller
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles = 0;
    end else if (trig_tvalid && !trig_tready) begin
      if (stall_cycles == 0) stall_second = trig_tlast;
      stall_cycles++;
    end else if (stall_cycles > 0) begin
      trigger_cg.sample(stall_cycles, stall_second);
      stall_cycles = 0;
    end
  end

endmodule

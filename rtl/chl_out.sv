// Candidate records and triggers

module chl_out
  import chl_pkg::*;
#(
    parameter int NUM_COARSE = 64
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring and coalescing fields are used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    chl_cand_if.sink cand_in,
    chl_mem_wr_if.client cand_wr,
    output logic m_axis_trig_tvalid,
    input logic m_axis_trig_tready,
    output logic [AXIS_W-1:0] m_axis_trig_tdata,
    output logic m_axis_trig_tlast,
    output logic [RING_POS_W-1:0] write_index,
    output logic [31:0] sequence_number,
    output logic cand_irq,
    output logic [NUM_EVENTS-1:0] events
);

  localparam int FLIGHT_DEPTH = WR_SLOTS;
  localparam int FLIGHT_W = $clog2(FLIGHT_DEPTH);
  localparam logic [FLIGHT_W:0] FLIGHT_LIMIT = (FLIGHT_W + 1)'(FLIGHT_DEPTH);
  localparam int TRIG_DEPTH = 16;
  localparam int TRIG_W = $clog2(TRIG_DEPTH);
  localparam logic [TRIG_W:0] TRIG_LIMIT = (TRIG_W + 1)'(TRIG_DEPTH);
  localparam int PENDING_W = 8;
  localparam int AGE_W = 24;
  localparam int SEQUENCE_LSB = 8 * 24;
  localparam int TIER_FLAG_LSB = 5;
  localparam int TIME_W = 16;
  localparam int WIDE_TIME_W = TIME_W + NUM_TIERS;
  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam int NUM_TIER_DMS = NUM_DMS / 2;
  localparam logic signed [WIDE_TIME_W-1:0] TIME_MAX = WIDE_TIME_W'(2 ** (TIME_W - 1) - 1);
  localparam logic signed [WIDE_TIME_W-1:0] TIME_MIN = -WIDE_TIME_W'(2 ** (TIME_W - 1));

  // Global number of the first trial of each pass
  function automatic logic [GLOBAL_DM_W-1:0] first_trial(input logic [TIER_W-1:0] pass_tier);
    return (pass_tier == '0) ? '0 : GLOBAL_DM_W'(NUM_DMS + NUM_TIER_DMS * (int'(pass_tier) - 1));
  endfunction

  // Scale a time in tier samples to base spectra, saturating
  function automatic logic [TIME_W-1:0] base_time(input logic signed [TIME_W-1:0] offset,
                                                  input logic [TIER_W-1:0] pass_tier);
    logic signed [WIDE_TIME_W-1:0] scaled;
    logic [TIME_W-1:0] limited;
    scaled = WIDE_TIME_W'(offset) <<< pass_tier;
    if (scaled > TIME_MAX) limited = TIME_W'(TIME_MAX);
    else if (scaled < TIME_MIN) limited = TIME_W'(TIME_MIN);
    else limited = TIME_W'(scaled);
    return limited;
  endfunction

  // Assemble the record
  cand_record_t record;
  logic veto;
  logic [TIER_W-1:0] tier;
  logic [INDEX_W-1:0] tier_last;
  logic [GLOBAL_DM_W-1:0] trial_offset;

  // A tier peak is the last base spectrum of its tier sample, D j + D - 1
  assign tier = cand_in.cand.flags[TIER_FLAG_LSB+:TIER_W];
  assign tier_last = ~({INDEX_W{1'b1}} << tier);
  assign trial_offset = first_trial(tier);

  always_comb begin
    veto = cand_in.cand.flags[CAND_FLAG_VETO];
    record = '0;
    record.peak_index = cand_in.cand.peak_index;
    record.flags = cand_in.cand.flags;
    record.hits = cand_in.cand.hits;
    record[SEQUENCE_LSB+:32] = sequence_number;
    if (!veto) begin
      record.peak_index = (cand_in.cand.peak_index << tier) | tier_last;
      record.dm = 16'(GLOBAL_DM_W'(cand_in.cand.dm) + trial_offset);
      record.width = 8'd1 << cand_in.cand.width_code;
      record.snr = cand_in.cand.snr;
      record.dm_low = 16'(GLOBAL_DM_W'(cand_in.cand.dm_low) + trial_offset);
      record.dm_high = 16'(GLOBAL_DM_W'(cand_in.cand.dm_high) + trial_offset);
      record.time_low = base_time(cand_in.cand.time_low, tier);
      record.time_high = base_time(cand_in.cand.time_high, tier);
    end
  end

  // Check the ring position
  logic [RING_POS_W-1:0] write_slot;
  logic [RING_POS_W-1:0] slot_next;
  logic [RING_POS_W-1:0] index_next;
  logic ring_full;

  assign slot_next  = (write_slot + 1'b1 >= cfg.cand_records) ? '0 : write_slot + 1'b1;
  assign index_next = (write_index + 1'b1 >= cfg.cand_records) ? '0 : write_index + 1'b1;
  assign ring_full  = slot_next == cfg.cand_read_index;

  // Accept candidates
  logic req_pending;
  logic data_pending;
  logic stage_free;
  logic [FLIGHT_W:0] flight_count;
  logic accept;
  logic store;
  logic commit;
  logic trig_full;

  assign stage_free = (!req_pending || cand_wr.req_ready) && (!data_pending || cand_wr.data_ready);
  assign cand_in.ready = stage_free && (flight_count < FLIGHT_LIMIT);
  assign accept = cand_in.valid && cand_in.ready;
  assign store = accept && !ring_full;

  // Issue the ring write
  logic [FLIGHT_W-1:0] issue_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending <= 1'b0;
      data_pending <= 1'b0;
      write_slot <= '0;
      issue_ptr <= '0;
      sequence_number <= '0;
    end else begin
      if (cand_wr.req_ready) req_pending <= 1'b0;
      if (cand_wr.data_ready) data_pending <= 1'b0;
      if (accept) sequence_number <= sequence_number + 1'b1;
      if (store) begin
        req_pending <= 1'b1;
        data_pending <= 1'b1;
        write_slot <= slot_next;
        issue_ptr <= issue_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      cand_wr.req.ring <= RING_CAND;
      cand_wr.req.tier <= '0;
      cand_wr.req.stream <= '0;
      cand_wr.req.offset <= OFFSET_W'(write_slot);
      cand_wr.req.beats <= RUN_W'(1);
      cand_wr.req.tag <= TAG_W'(issue_ptr);
      cand_wr.data <= record;
    end
  end

  assign cand_wr.req_valid  = req_pending;
  assign cand_wr.data_valid = data_pending;

  // Commit records in order
  logic [FLIGHT_DEPTH-1:0] acked;
  logic [FLIGHT_W-1:0] commit_ptr;

  assign commit = acked[commit_ptr];

  // A failed write commits like any other, so the error and beat count are not used
  (* maybe_unused *)
  wire unused_ack = ^{cand_wr.ack_tag[TAG_W-1:FLIGHT_W], cand_wr.ack_beats, cand_wr.ack_error};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acked <= '0;
      commit_ptr <= '0;
      flight_count <= '0;
      write_index <= '0;
    end else begin
      if (commit) begin
        acked[commit_ptr] <= 1'b0;
        commit_ptr <= commit_ptr + 1'b1;
        write_index <= index_next;
      end
      if (cand_wr.ack_valid) acked[cand_wr.ack_tag[FLIGHT_W-1:0]] <= 1'b1;
      flight_count <= flight_count + (FLIGHT_W + 1)'(store) - (FLIGHT_W + 1)'(commit);
    end
  end

  // Queue trigger records
  logic [AXIS_W-1:0] trig_peak[TRIG_DEPTH];
  logic [AXIS_W-1:0] trig_info[TRIG_DEPTH];
  logic [TRIG_W-1:0] trig_wr_ptr;
  logic [TRIG_W-1:0] trig_rd_ptr;
  logic [TRIG_W:0] trig_count;
  logic trig_second;
  logic trig_push;
  logic trig_pop;

  // A record is dropped when the FIFO holds 16 records at the start of the cycle, even if
  // the oldest one leaves in the same cycle. This keeps the drop rule independent of tready.
  assign trig_full = trig_count == TRIG_LIMIT;
  assign trig_push = accept && !trig_full;
  assign trig_pop  = m_axis_trig_tvalid && m_axis_trig_tready && trig_second;

  always_ff @(posedge clk) begin
    if (trig_push) begin
      trig_peak[trig_wr_ptr] <= record.peak_index;
      trig_info[trig_wr_ptr] <= {
        sequence_number[15:0], record.snr, record.flags, record.width, record.dm
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_wr_ptr <= '0;
      trig_rd_ptr <= '0;
      trig_count  <= '0;
      trig_second <= 1'b0;
    end else begin
      if (trig_push) trig_wr_ptr <= trig_wr_ptr + 1'b1;
      if (trig_pop) trig_rd_ptr <= trig_rd_ptr + 1'b1;
      if (m_axis_trig_tvalid && m_axis_trig_tready) trig_second <= !trig_second;
      trig_count <= trig_count + (TRIG_W + 1)'(trig_push) - (TRIG_W + 1)'(trig_pop);
    end
  end

  assign m_axis_trig_tvalid = trig_count != '0;
  assign m_axis_trig_tdata  = trig_second ? trig_info[trig_rd_ptr] : trig_peak[trig_rd_ptr];
  assign m_axis_trig_tlast  = trig_second;

  // Coalesce the interrupt
  logic [PENDING_W-1:0] pending;
  logic [PENDING_W:0] pending_next;
  logic [AGE_W-1:0] age;
  logic count_reached;
  logic time_reached;
  logic coalesce_fire;

  assign pending_next = {1'b0, pending} + (PENDING_W + 1)'(commit);
  assign count_reached = pending_next != '0 &&
      pending_next >= {1'b0, (cfg.irq_count == '0) ? PENDING_W'(1) : cfg.irq_count};
  assign time_reached = cfg.irq_time != '0 && pending != '0 &&
      {1'b0, age} + 1'b1 >= {1'b0, cfg.irq_time};
  assign coalesce_fire = count_reached || time_reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      age <= '0;
      cand_irq <= 1'b0;
    end else begin
      cand_irq <= coalesce_fire;
      if (coalesce_fire) begin
        pending <= '0;
        age <= '0;
      end else begin
        pending <= pending_next[PENDING_W] ? '1 : pending_next[PENDING_W-1:0];
        if (pending == '0) age <= '0;
        else if (age != '1) age <= age + 1'b1;
      end
    end
  end

  // Pulse the events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      // The tier passes count in the tiers' own counters, which the register file does not
      // have yet
      events[int'(EV_CANDIDATES)] <= accept && tier == '0;
      events[int'(EV_RING_FULL)] <= accept && ring_full;
      events[int'(EV_TRIGGER_DROP)] <= accept && trig_full;
    end
  end

endmodule

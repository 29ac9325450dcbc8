// Spectrum ingest and reorder window

module chl_ingest
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the intake fields are used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic s_axis_tlast,
    chl_spec_if.source spec_out,
    input logic next_bank,
    output logic block_start,
    output logic [INDEX_W-1:0] block_index,
    output logic idle,
    output logic [NUM_EVENTS-1:0] events
);

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);
  localparam int RAM_DEPTH = REORDER_SLOTS * NUM_GROUPS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BEAT_COUNT_W = GROUP_BITS + 1;
  localparam int TAG_LSB = SLOT_W;
  localparam int TAG_MSB = 16;
  localparam int TAG_BITS = TAG_MSB - TAG_LSB + 1;
  localparam int FIELD_W = 16;
  localparam int BYTE_W = 8;
  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam int HDR1_CRC_BYTES = 6;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = OUT_PTR_W + 1;
  localparam int PERIOD_W = 24;
  // The pace counter counts the current cycle too, so it is compared with the period itself
  // and no decrement of the period lies on the path to the newest index.
  localparam logic [PERIOD_W-1:0] PACE_START = PERIOD_W'(1);
  localparam logic [BLOCK_W-1:0] BLOCK_LAST = '1;
  localparam logic [INDEX_W-1:0] WINDOW_SPAN = INDEX_W'(REORDER_DEPTH);
  localparam logic [GROUP_BITS-1:0] LAST_GROUP = GROUP_BITS'(NUM_GROUPS - 1);
  localparam logic [NUM_GROUPS-1:0] ALL_GROUPS = '1;
  localparam int INDEX_SEGMENTS = 8;
  localparam int SEGMENT_W = INDEX_W / INDEX_SEGMENTS;
  localparam logic [SEGMENT_W-1:0] SEGMENT_ONES = '1;

  typedef enum logic [1:0] {
    PARSE_HDR0,
    PARSE_HDR1,
    PARSE_PAYLOAD,
    PARSE_DISCARD
  } parse_state_e;

  typedef enum logic [1:0] {
    CLASS_START,
    CLASS_WINDOW,
    CLASS_STALE,
    CLASS_RESTART
  } class_e;

  // CRC-16/CCITT-FALSE, bytes taken from bit 7:0 upward, MSB first
  function automatic logic [CRC_W-1:0] crc_update(
      input logic [CRC_W-1:0] crc_in, input logic [AXIS_W-1:0] data, input int num_bytes);
    logic [CRC_W-1:0] crc;
    crc = crc_in;
    for (int b = 0; b < AXIS_W / 8; b++) begin
      if (b < num_bytes) begin
        for (int i = 7; i >= 0; i--) begin
          if (crc[CRC_W-1] ^ data[8*b+i]) crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
          else crc = {crc[CRC_W-2:0], 1'b0};
        end
      end
    end
    return crc;
  endfunction

  // The head and the newest index each have a copy that is one ahead, which they take when
  // they step, so no carry chain follows the release or pacing decision. The copies step in
  // segments of 8 bits. A registered flag per segment marks it all ones, so the carry into
  // each segment is ready at the clock edge and no 64-bit carry chain is built.
  function automatic logic [INDEX_SEGMENTS-1:0] segments_full(input logic [INDEX_W-1:0] value);
    logic [INDEX_SEGMENTS-1:0] full;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      full[s] = value[s*SEGMENT_W+:SEGMENT_W] == SEGMENT_ONES;
    end
    return full;
  endfunction

  function automatic logic [INDEX_W-1:0] index_step(input logic [INDEX_W-1:0] value,
                                                    input logic [INDEX_SEGMENTS-1:0] full);
    logic [INDEX_W-1:0] result;
    logic carry;
    carry = 1'b1;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      result[s*SEGMENT_W+:SEGMENT_W] = value[s*SEGMENT_W+:SEGMENT_W] + SEGMENT_W'(carry);
      carry = carry && full[s];
    end
    return result;
  endfunction

  function automatic logic [INDEX_SEGMENTS-1:0] segments_full_step(
      input logic [INDEX_W-1:0] value, input logic [INDEX_SEGMENTS-1:0] full);
    logic [INDEX_SEGMENTS-1:0] result;
    logic carry;
    carry = 1'b1;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      result[s] = carry ? value[s*SEGMENT_W+:SEGMENT_W] == SEGMENT_ONES - 1'b1 : full[s];
      carry = carry && full[s];
    end
    return result;
  endfunction

  function automatic logic [INDEX_W-1:0] index_plus_one(input logic [INDEX_W-1:0] value);
    return index_step(value, segments_full(value));
  endfunction

  function automatic logic [INDEX_SEGMENTS-1:0] plus_one_full(input logic [INDEX_W-1:0] value);
    return segments_full_step(value, segments_full(value));
  endfunction

  // Subtract in segments of 8 bits that form the difference both with and without a
  // borrow in, so the borrow crosses each segment through one multiplexer. The top bit of
  // the result is the borrow out.
  function automatic logic [INDEX_W:0] index_difference(input logic [INDEX_W-1:0] minuend,
                                                        input logic [INDEX_W-1:0] subtrahend);
    logic [INDEX_W-1:0] result;
    logic [SEGMENT_W:0] plain;
    logic [SEGMENT_W:0] borrowed;
    logic borrow;
    borrow = 1'b0;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      plain = {1'b0, minuend[s*SEGMENT_W+:SEGMENT_W]} - {1'b0, subtrahend[s*SEGMENT_W+:SEGMENT_W]};
      borrowed = {1'b0, minuend[s*SEGMENT_W+:SEGMENT_W]} -
          {1'b0, subtrahend[s*SEGMENT_W+:SEGMENT_W]} - (SEGMENT_W + 1)'(1);
      result[s*SEGMENT_W+:SEGMENT_W] = borrow ? borrowed[SEGMENT_W-1:0] : plain[SEGMENT_W-1:0];
      borrow = borrow ? borrowed[SEGMENT_W] : plain[SEGMENT_W];
    end
    return {borrow, result};
  endfunction

  // Stream control
  logic running;
  logic completing;
  logic stop_after;
  logic restart_mark;
  logic block_bank;
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] head_plus;
  logic [INDEX_SEGMENTS-1:0] head_plus_full;
  logic [INDEX_W-1:0] jump_head;
  logic [INDEX_W-1:0] newest;
  logic [INDEX_W-1:0] newest_plus;
  logic [INDEX_SEGMENTS-1:0] newest_plus_full;
  logic [INDEX_W-1:0] window_base;
  logic [PERIOD_W-1:0] pace_count;
  logic [FIELD_W-1:0] stale_run;

  // Window slots
  logic [NUM_GROUPS-1:0] present[REORDER_SLOTS];
  logic [NUM_GROUPS-1:0] invalid[REORDER_SLOTS];
  logic [TAG_BITS-1:0] slot_tag[REORDER_SLOTS];
  logic [REORDER_SLOTS-1:0] slot_used;
  logic [REORDER_SLOTS-1:0] old_slot;

  // Packet parser
  parse_state_e parse_state;
  logic pkt_active;
  logic [HDR_INDEX_W-1:0] hdr_index;
  logic [FIELD_W-1:0] hdr_beam;
  logic [CRC_W-1:0] hdr_crc;
  logic [GROUP_W-1:0] hdr_group;
  logic [BEAT_COUNT_W-1:0] hdr_beats;
  logic hdr_invalid;
  logic [BEAT_COUNT_W-1:0] payload_beat;
  logic beat_fire;
  logic [FIELD_W-1:0] beat_first;
  logic [FIELD_W-1:0] beat_count;
  logic [CRC_W-1:0] beat_crc;
  logic crc_error;
  logic beam_error;
  logic range_error;
  logic [FIELD_W:0] beat_end;
  logic stop_request;

  // Classification, one cycle after the second header beat
  logic class_pending;
  class_e class_kind;
  logic [INDEX_W-1:0] class_index;
  logic [NUM_GROUPS-1:0] class_mask;
  logic class_dup;
  logic class_write_ok;
  logic class_invalid;
  logic class_empties;
  logic block_idle;
  logic empty_hold;
  logic commit_pending;
  logic abandon_pending;

  // Payload write stage
  logic write_pending;
  logic [GROUP_BITS-1:0] write_group;
  logic [AXIS_W-1:0] write_data;

  // Release and drain
  logic release_fire;
  logic release_data;
  logic [SLOT_W-1:0] head_slot;
  logic head_match;
  logic head_has_data;
  logic head_complete;
  logic [INDEX_W-1:0] head_ahead;
  logic [INDEX_W:0] base_gap;
  logic [INDEX_W:0] newest_gap;
  logic class_behind_base;
  logic class_beyond_newest;
  logic head_releasable;
  logic release_bank;
  logic drain_active;
  logic [SLOT_W-1:0] drain_slot;
  logic [GROUP_BITS-1:0] drain_group;
  logic [NUM_GROUPS-1:0] drain_present;
  logic [NUM_GROUPS-1:0] drain_invalid;
  spec_beat_t drain_meta;
  logic issue_fire;
  spec_beat_t stage_beat;
  logic stage_valid;
  logic stage_read;

  // Output FIFO
  spec_beat_t out_fifo[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_push;
  logic out_pop;
  logic issue_credit;

  // RAM ports
  logic ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [AXIS_W-1:0] ram_rd_data;

  logic [NUM_EVENTS-1:0] events_next;

  assign s_axis_tready = rst_n;
  assign beat_fire = s_axis_tvalid && s_axis_tready;

  // Decode the second header beat
  assign beat_first = s_axis_tdata[15:0];
  assign beat_count = s_axis_tdata[31:16];
  assign beat_crc = crc_update(hdr_crc, s_axis_tdata, HDR1_CRC_BYTES);
  assign beat_end = {1'b0, beat_first} + {1'b0, beat_count};
  assign crc_error = beat_crc != s_axis_tdata[63:48];
  assign beam_error = hdr_beam != cfg.beam_id;
  assign range_error = (beat_first[2:0] != '0) || (beat_count[2:0] != '0) ||
      (beat_count == '0) || (beat_end > (FIELD_W + 1)'(NUM_CHANNELS));

  // Stop intake at a packet boundary once enable is cleared
  assign stop_request = running && !stop_after && !cfg.enable && parse_state == PARSE_HDR0 &&
      !class_pending && !commit_pending;

  // Head of the window
  assign head_slot = head[SLOT_W-1:0];
  assign head_match = slot_used[head_slot] && slot_tag[head_slot] == head[TAG_MSB:TAG_LSB] &&
      (old_slot[head_slot] == completing);
  assign head_has_data = head_match && !(drain_active && drain_slot == head_slot);
  assign head_complete = head_has_data && present[head_slot] == ALL_GROUPS;
  assign head_ahead = INDEX_W'(index_difference(newest, head));
  assign head_releasable = running && (completing || head_complete ||
                                       (!head_ahead[INDEX_W-1] && head_ahead >= WINDOW_SPAN));

  // Hold the head at a block start while a packet is classified and while a restart packet
  // that empties the window is written. Its payload can overwrite data still held in its slot,
  // and a release would start the block or drain that slot.
  assign block_idle = !completing && head[BLOCK_W-1:0] == '0;
  assign empty_hold = class_empties || (class_pending && block_idle);

  // Release one spectrum when the drain is free. A release waits out a commit or a stop, so
  // that a jump or a completion never starts from a head that moves in the same cycle.
  assign issue_credit = (out_count + OUT_COUNT_W'(stage_valid)) < OUT_COUNT_W'(OUT_DEPTH);
  assign release_fire = head_releasable && !drain_active && issue_credit && !commit_pending &&
      !empty_hold && !stop_request;
  assign release_data = head_has_data;
  assign release_bank = (head[BLOCK_W-1:0] == '0) ? next_bank : block_bank;
  assign issue_fire = drain_active && issue_credit;
  assign block_start = release_fire && head[BLOCK_W-1:0] == '0;
  assign block_index = head;

  always_comb begin
    for (int s = 0; s < REORDER_SLOTS; s++) slot_used[s] = present[s] != '0;
  end

  // Parse packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse_state <= PARSE_HDR0;
      pkt_active <= 1'b0;
      hdr_index <= '0;
      hdr_beam <= '0;
      hdr_crc <= '0;
      hdr_group <= '0;
      hdr_beats <= '0;
      hdr_invalid <= 1'b0;
      payload_beat <= '0;
      class_pending <= 1'b0;
      commit_pending <= 1'b0;
      abandon_pending <= 1'b0;
      write_pending <= 1'b0;
      write_group <= '0;
      write_data <= '0;
    end else begin
      class_pending   <= 1'b0;
      commit_pending  <= 1'b0;
      abandon_pending <= 1'b0;
      write_pending   <= 1'b0;
      if (beat_fire) begin
        case (parse_state)
          PARSE_HDR0: begin
            pkt_active <= cfg.enable && !stop_after && !stop_request;
            hdr_index <= s_axis_tdata[HDR_INDEX_W-1:0];
            hdr_beam <= s_axis_tdata[63:48];
            hdr_crc <= crc_update(CRC_INIT, s_axis_tdata, AXIS_W / 8);
            parse_state <= s_axis_tlast ? PARSE_HDR0 : PARSE_HDR1;
          end
          PARSE_HDR1: begin
            hdr_group <= GROUP_W'(beat_first[FIELD_W-1:3]);
            hdr_beats <= BEAT_COUNT_W'(beat_count[FIELD_W-1:3]);
            hdr_invalid <= s_axis_tdata[32];
            payload_beat <= '0;
            if (s_axis_tlast) parse_state <= PARSE_HDR0;
            else if (crc_error || beam_error || range_error) parse_state <= PARSE_DISCARD;
            else begin
              parse_state   <= PARSE_PAYLOAD;
              class_pending <= pkt_active;
            end
          end
          PARSE_PAYLOAD: begin
            payload_beat <= payload_beat + 1'b1;
            write_pending <= pkt_active;
            write_group <= GROUP_BITS'(hdr_group + GROUP_W'(payload_beat));
            write_data <= s_axis_tdata;
            if (payload_beat == hdr_beats - 1'b1) begin
              parse_state <= s_axis_tlast ? PARSE_HDR0 : PARSE_DISCARD;
              commit_pending <= pkt_active && s_axis_tlast;
              abandon_pending <= pkt_active && !s_axis_tlast;
            end else if (s_axis_tlast) begin
              parse_state <= PARSE_HDR0;
              abandon_pending <= pkt_active;
            end
          end
          default: begin
            if (s_axis_tlast) parse_state <= PARSE_HDR0;
          end
        endcase
      end
    end
  end

  // Measure distances from the head as it will be once the spectra that the newest index
  // has passed are released. The release of a long gap runs one spectrum per cycle, and
  // packets that arrive meanwhile must not see the lagging head.
  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] reference;
    logic [INDEX_W-1:0] lead;
    logic [INDEX_W-1:0] ahead;
    logic borrow;
    if (!rst_n) begin
      window_base <= '0;
    end else begin
      reference = completing ? jump_head : head;
      lead = INDEX_W'(index_difference(newest, INDEX_W'(REORDER_DEPTH - 1)));
      {borrow, ahead} = index_difference(newest, reference);
      window_base <= (!borrow && ahead >= WINDOW_SPAN) ? lead : reference;
    end
  end

  // Classify a packet by its distance from the window head
  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] reference;
    logic [INDEX_W:0] difference;
    logic [HDR_INDEX_W-1:0] diff;
    logic borrow;
    logic [FIELD_W-1:0] upper;
    logic [FIELD_W-1:0] upper_up;
    logic [FIELD_W-1:0] upper_down;
    logic [NUM_GROUPS-1:0] mask;
    logic [SLOT_W-1:0] slot;
    logic held;
    logic in_window;
    if (!rst_n) begin
      class_kind <= CLASS_START;
      class_index <= '0;
      class_mask <= '0;
      class_dup <= 1'b0;
      class_write_ok <= 1'b0;
      class_invalid <= 1'b0;
      class_empties <= 1'b0;
    end else if (!class_pending) begin
      if (parse_state != PARSE_PAYLOAD) class_empties <= 1'b0;
    end else begin
      reference = window_base;
      difference = index_difference(INDEX_W'(hdr_index), INDEX_W'(reference[HDR_INDEX_W-1:0]));
      borrow = difference[INDEX_W];
      diff = difference[HDR_INDEX_W-1:0];
      upper = reference[INDEX_W-1:HDR_INDEX_W];

      // Step the upper bits by bytes, in parallel with the difference
      upper_up = {
        upper[FIELD_W-1:BYTE_W] + BYTE_W'(upper[BYTE_W-1:0] == '1), upper[BYTE_W-1:0] + 1'b1
      };
      upper_down = {
        upper[FIELD_W-1:BYTE_W] - BYTE_W'(upper[BYTE_W-1:0] == '0), upper[BYTE_W-1:0] - 1'b1
      };
      if (!diff[HDR_INDEX_W-1] && borrow) upper = upper_up;
      else if (diff[HDR_INDEX_W-1] && !borrow) upper = upper_down;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mask[g] = ((GROUP_W + 1)'(g) >= {1'b0, hdr_group}) &&
            ((GROUP_W + 1)'(g) < {1'b0, hdr_group} + (GROUP_W + 1)'(hdr_beats));
      end
      slot = hdr_index[SLOT_W-1:0];
      held = slot_used[slot] && (old_slot[slot] || slot_tag[slot] != hdr_index[TAG_MSB:TAG_LSB]);
      in_window = diff[HDR_INDEX_W-1:FIELD_W] == '0 && diff[FIELD_W-1:0] < cfg.resync_limit;
      class_empties <= 1'b0;
      class_mask <= mask;
      class_invalid <= hdr_invalid;
      class_dup <= !held && (present[slot] & mask) != '0;
      if (!running) begin
        class_kind <= CLASS_START;
        class_index <= {{(INDEX_W - HDR_INDEX_W) {1'b0}}, hdr_index};
        class_write_ok <= !slot_used[slot];
      end else begin
        class_index <= {upper, hdr_index};
        if (diff[HDR_INDEX_W-1]) begin
          class_kind <= CLASS_STALE;
          class_write_ok <= 1'b0;
        end else if (in_window) begin
          class_kind <= CLASS_WINDOW;
          class_write_ok <= !held && (present[slot] & mask) == '0;
        end else begin
          class_kind <= CLASS_RESTART;

          // Admit into a slot that the restart empties when no block is in progress
          class_empties <= block_idle;
          class_write_ok <= !slot_used[slot] ||
              (block_idle && !(drain_active && drain_slot == slot));
        end
      end
    end
  end

  // Compare the packet index with the window base and the newest index
  assign base_gap = index_difference(class_index, window_base);
  assign newest_gap = index_difference(newest, class_index);
  assign class_behind_base = base_gap[INDEX_W];
  assign class_beyond_newest = newest_gap[INDEX_W];

  // Write payload beats into the packet's slot
  assign ram_wr_en = write_pending && class_write_ok;
  assign ram_wr_addr = {class_index[SLOT_W-1:0], write_group};

  // Window, release and stream control
  always_ff @(posedge clk) begin
    logic [SLOT_W-1:0] slot;
    logic admit;
    logic restart;
    logic stale;
    logic [INDEX_W-1:0] base;
    logic [INDEX_W-1:0] base_plus;
    logic [INDEX_SEGMENTS-1:0] base_plus_full;
    logic [INDEX_W-1:0] class_plus;
    logic [INDEX_SEGMENTS-1:0] class_plus_full;
    logic [REORDER_SLOTS-1:0] keep;
    logic emptied;
    if (!rst_n) begin
      running <= 1'b0;
      completing <= 1'b0;
      stop_after <= 1'b0;
      restart_mark <= 1'b0;
      block_bank <= 1'b0;
      head <= '0;
      head_plus <= INDEX_W'(1);
      head_plus_full <= '0;
      jump_head <= '0;
      newest <= '0;
      newest_plus <= INDEX_W'(1);
      newest_plus_full <= '0;
      pace_count <= PACE_START;
      stale_run <= '0;
      old_slot <= '0;
      for (int s = 0; s < REORDER_SLOTS; s++) begin
        present[s]  <= '0;
        invalid[s]  <= '0;
        slot_tag[s] <= '0;
      end
      drain_active <= 1'b0;
      drain_slot <= '0;
      drain_group <= '0;
      drain_present <= '0;
      drain_invalid <= '0;
      drain_meta <= '0;
      events_next <= '0;
    end else begin
      events_next <= '0;
      slot = class_index[SLOT_W-1:0];
      base = {class_index[INDEX_W-1:BLOCK_W], BLOCK_W'(0)};
      base_plus = index_plus_one(base);
      base_plus_full = plus_one_full(base);
      class_plus = index_plus_one(class_index);
      class_plus_full = plus_one_full(class_index);
      admit = 1'b0;
      restart = 1'b0;
      stale = 1'b0;
      emptied = 1'b0;

      // Pace the newest index during an outage
      if (running && cfg.spectrum_period != '0) begin
        if (pace_count >= cfg.spectrum_period) begin
          pace_count <= PACE_START;
          newest <= newest_plus;
          newest_plus <= index_step(newest_plus, newest_plus_full);
          newest_plus_full <= segments_full_step(newest_plus, newest_plus_full);
        end else begin
          pace_count <= pace_count + 1'b1;
        end
      end

      // Drain one group per cycle
      if (issue_fire) begin
        drain_group   <= drain_group + 1'b1;
        drain_present <= drain_present >> 1;
        drain_invalid <= drain_invalid >> 1;
        if (drain_group == LAST_GROUP) begin
          drain_active <= 1'b0;
          present[drain_slot] <= '0;
          invalid[drain_slot] <= '0;
          old_slot[drain_slot] <= 1'b0;
        end
      end

      // Release the head
      if (release_fire) begin
        drain_meta.kind <= SPEC_GROUP;
        drain_meta.index <= head;
        drain_meta.restart <= restart_mark;
        drain_meta.bank <= release_bank;
        restart_mark <= 1'b0;
        block_bank <= release_bank;
        if (release_data) begin
          drain_active <= 1'b1;
          drain_slot <= head_slot;
          drain_group <= '0;
          drain_present <= present[head_slot];
          drain_invalid <= invalid[head_slot];
          events_next[int'(EV_INCOMPLETE)] <= !head_complete;
        end else begin
          events_next[int'(EV_MISSING)] <= 1'b1;
        end
        head <= head_plus;
        head_plus <= index_step(head_plus, head_plus_full);
        head_plus_full <= segments_full_step(head_plus, head_plus_full);

        // Finish the block in progress, then jump or stop
        if (completing && head[BLOCK_W-1:0] == BLOCK_LAST) begin
          completing <= 1'b0;
          stop_after <= 1'b0;
          keep = '0;
          if (release_data) keep[head_slot] = 1'b1;
          if (drain_active) keep[drain_slot] = 1'b1;
          for (int s = 0; s < REORDER_SLOTS; s++) begin
            if ((old_slot[s] || stop_after) && !keep[s]) begin
              present[s] <= '0;
              invalid[s] <= '0;
            end
          end
          old_slot <= old_slot & keep;
          if (stop_after) begin
            running <= 1'b0;
          end else begin
            head <= jump_head;
            head_plus <= index_plus_one(jump_head);
            head_plus_full <= plus_one_full(jump_head);
            restart_mark <= 1'b1;
          end
        end
      end

      // Commit a packet that ended correctly
      if (commit_pending) begin
        unique case (class_kind)
          CLASS_START: begin
            admit = class_write_ok;
            if (!class_write_ok) events_next[int'(EV_OVERFLOW)] <= 1'b1;
          end
          CLASS_WINDOW: begin
            if (class_behind_base) stale = 1'b1;
            else if (class_write_ok) admit = 1'b1;
            else if (class_dup) events_next[int'(EV_DUPLICATE)] <= 1'b1;
            else events_next[int'(EV_OVERFLOW)] <= 1'b1;
          end
          CLASS_STALE: stale = 1'b1;
          default: begin
            restart = 1'b1;
            admit   = class_write_ok;
            if (!class_write_ok) events_next[int'(EV_OVERFLOW)] <= 1'b1;
          end
        endcase

        if (stale) begin
          events_next[int'(EV_STALE)] <= 1'b1;
          if (stale_run >= cfg.stale_limit) begin
            restart = 1'b1;
            stale_run <= '0;
          end else begin
            stale_run <= stale_run + 1'b1;
          end
        end else begin
          stale_run <= '0;
        end

        if (class_kind == CLASS_START) begin
          running <= 1'b1;
          head <= base;
          head_plus <= base_plus;
          head_plus_full <= base_plus_full;
          newest <= class_index;
          newest_plus <= class_plus;
          newest_plus_full <= class_plus_full;
          pace_count <= PACE_START;
          restart_mark <= 1'b1;
        end

        if (restart) begin
          events_next[int'(EV_RESYNC)] <= 1'b1;
          pace_count <= PACE_START;

          // Start the newest index at the new head after a stale run. The stale packet does not
          // count as seen, and its index would release the spectra before it as fills and put
          // the new block in progress before any packet of it has arrived.
          if (stale) begin
            newest <= base;
            newest_plus <= base_plus;
            newest_plus_full <= base_plus_full;
          end else begin
            newest <= class_index;
            newest_plus <= class_plus;
            newest_plus_full <= class_plus_full;
          end
          if (!block_idle) begin
            completing <= 1'b1;
            jump_head  <= base;
            for (int s = 0; s < REORDER_SLOTS; s++) begin
              if (slot_used[s]) old_slot[s] <= 1'b1;
            end
          end else begin
            emptied = 1'b1;
            head <= base;
            head_plus <= base_plus;
            head_plus_full <= base_plus_full;
            restart_mark <= 1'b1;
            for (int s = 0; s < REORDER_SLOTS; s++) begin
              if (!(drain_active && drain_slot == SLOT_W'(s))) begin
                present[s] <= '0;
                invalid[s] <= '0;
              end else begin
                old_slot[s] <= 1'b1;
              end
            end
          end
        end

        if (admit) begin
          events_next[int'(EV_PACKETS)] <= 1'b1;
          if (emptied) begin
            present[slot] <= class_mask;
            invalid[slot] <= class_invalid ? class_mask : '0;
          end else begin
            present[slot] <= present[slot] | class_mask;
            invalid[slot] <= (invalid[slot] & ~class_mask) | (class_invalid ? class_mask : '0);
          end
          slot_tag[slot] <= class_index[TAG_MSB:TAG_LSB];
          old_slot[slot] <= 1'b0;
        end

        // Raise the newest index, also for a dropped duplicate or overflow
        if (class_kind == CLASS_WINDOW && !stale && class_beyond_newest) begin
          newest <= class_index;
          newest_plus <= class_plus;
          newest_plus_full <= class_plus_full;
          pace_count <= PACE_START;
        end
      end

      // Clear the groups that an abandoned restart packet wrote over
      // No spare slot kept the old samples, so these groups are released as missing. The
      // release is still held by class_empties in this cycle.
      if (abandon_pending && class_empties && class_write_ok) begin
        present[slot] <= present[slot] & ~class_mask;
        invalid[slot] <= invalid[slot] & ~class_mask;
      end

      // Stop intake, completing the block in progress
      if (stop_request) begin
        if (!block_idle) begin
          completing <= 1'b1;
          stop_after <= 1'b1;
          if (!completing) begin
            for (int s = 0; s < REORDER_SLOTS; s++) begin
              if (slot_used[s]) old_slot[s] <= 1'b1;
            end
          end
        end else begin
          running <= 1'b0;
          for (int s = 0; s < REORDER_SLOTS; s++) begin
            if (!(drain_active && drain_slot == SLOT_W'(s))) begin
              present[s] <= '0;
              invalid[s] <= '0;
            end else begin
              old_slot[s] <= 1'b1;
            end
          end
        end
      end

      // Count header and length errors
      if (beat_fire && pkt_active) begin
        if (parse_state == PARSE_HDR1) begin
          if (crc_error) events_next[int'(EV_CRC_ERROR)] <= 1'b1;
          else if (beam_error) events_next[int'(EV_BEAM_ERROR)] <= 1'b1;
          else if (range_error) events_next[int'(EV_RANGE_ERROR)] <= 1'b1;
          else if (s_axis_tlast) events_next[int'(EV_LENGTH_ERROR)] <= 1'b1;
        end else if (parse_state == PARSE_PAYLOAD) begin
          if (payload_beat == hdr_beats - 1'b1) begin
            if (!s_axis_tlast) events_next[int'(EV_LENGTH_ERROR)] <= 1'b1;
          end else if (s_axis_tlast) begin
            events_next[int'(EV_LENGTH_ERROR)] <= 1'b1;
          end
        end
      end
      if (beat_fire && parse_state == PARSE_HDR0 && s_axis_tlast && cfg.enable && !stop_after &&
          !stop_request) begin
        events_next[int'(EV_LENGTH_ERROR)] <= 1'b1;
      end
    end
  end

  assign events = events_next;

  // Read stage: one group or one fill marker per cycle
  assign ram_rd_en = issue_fire;
  assign ram_rd_addr = {drain_slot, drain_group};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_read  <= 1'b0;
      stage_beat  <= '0;
    end else begin
      stage_valid <= issue_fire || (release_fire && !release_data);
      stage_read  <= issue_fire;
      if (issue_fire) begin
        stage_beat <= drain_meta;
        stage_beat.kind <= SPEC_GROUP;
        stage_beat.group <= GROUP_W'(drain_group);
        stage_beat.present <= drain_present[0];
        stage_beat.invalid <= drain_invalid[0];
        stage_beat.last <= drain_group == LAST_GROUP;
        stage_beat.data <= '0;
      end else if (release_fire) begin
        stage_beat <= '0;
        stage_beat.kind <= SPEC_FILL;
        stage_beat.index <= head;
        stage_beat.restart <= restart_mark;
        stage_beat.bank <= release_bank;
        stage_beat.last <= 1'b1;
      end
    end
  end

  // Output FIFO
  assign out_push = stage_valid;
  assign out_pop = spec_out.valid && spec_out.ready;
  assign spec_out.valid = out_count != '0;
  assign spec_out.beat = out_fifo[out_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (out_push) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) out_rd_ptr <= out_rd_ptr + 1'b1;
      out_count <= out_count + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_fifo[out_wr_ptr] <= stage_beat;
      if (stage_read) out_fifo[out_wr_ptr].data <= ram_rd_data;
    end
  end

  assign idle = !running && !drain_active && !stage_valid && out_count == '0;

  chl_ram_1w1r #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXIS_W)
  ) u_window (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(write_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

endmodule

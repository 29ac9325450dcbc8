// Spectrum ingest and reorder window

module chl_ingest
  import chl_pkg::*;
  import chl_ingest_pkg::*;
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
  localparam int PERIOD_W = 24;
  // The pace counter counts the current cycle too, so it is compared with the period itself
  // and no decrement of the period lies on the path to the newest index.
  localparam logic [PERIOD_W-1:0] PACE_START = PERIOD_W'(1);
  localparam logic [BLOCK_W-1:0] BLOCK_LAST = '1;
  localparam logic [GROUP_BITS-1:0] LAST_GROUP = GROUP_BITS'(NUM_GROUPS - 1);
  localparam logic [NUM_GROUPS-1:0] ALL_GROUPS = '1;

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
  logic [PERIOD_W-1:0] pace_count;
  logic [FIELD_W-1:0] stale_run;
  logic stop_request;
  logic block_idle;
  logic empty_hold;

  // Window slots
  logic [NUM_GROUPS-1:0] present[REORDER_SLOTS];
  logic [NUM_GROUPS-1:0] invalid[REORDER_SLOTS];
  logic [TAG_BITS-1:0] slot_tag[REORDER_SLOTS];
  logic [REORDER_SLOTS-1:0] slot_used;
  logic [REORDER_SLOTS-1:0] old_slot;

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
  logic issue_credit;
  logic out_empty;

  // RAM ports
  logic ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [AXIS_W-1:0] ram_rd_data;

  logic [NUM_EVENTS-1:0] events_next;
  logic [NUM_EVENTS-1:0] header_events;

  assign s_axis_tready = rst_n;

  // Parse packets
  chl_ingest_pkt_if #(.NUM_CHANNELS(NUM_CHANNELS)) pkt ();

  chl_ingest_parse #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg.enable),
      .beam_id(cfg.beam_id),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .stop_after(stop_after),
      .stop_request(stop_request),
      .pkt(pkt.parser),
      .events(header_events)
  );

  // Classify each packet one cycle after its second header beat
  chl_ingest_class_if #(.NUM_CHANNELS(NUM_CHANNELS)) cls ();

  chl_ingest_class #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_class (
      .clk(clk),
      .rst_n(rst_n),
      .resync_limit(cfg.resync_limit),
      .running(running),
      .completing(completing),
      .block_idle(block_idle),
      .head(head),
      .jump_head(jump_head),
      .newest(newest),
      .present(present),
      .slot_tag(slot_tag),
      .slot_used(slot_used),
      .old_slot(old_slot),
      .drain_active(drain_active),
      .drain_slot(drain_slot),
      .pkt(pkt.classifier),
      .cls(cls.classifier)
  );

  // Stop intake at a packet boundary once enable is cleared
  assign stop_request = running && !stop_after && !cfg.enable && pkt.at_header &&
      !pkt.class_pending && !pkt.commit_pending;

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
  assign empty_hold = cls.empties || (pkt.class_pending && block_idle);

  // Release one spectrum when the drain is free. A release waits out a commit or a stop, so
  // that a jump or a completion never starts from a head that moves in the same cycle.
  assign release_fire = head_releasable && !drain_active && issue_credit && !pkt.commit_pending &&
      !empty_hold && !stop_request;
  assign release_data = head_has_data;
  assign release_bank = (head[BLOCK_W-1:0] == '0) ? next_bank : block_bank;
  assign issue_fire = drain_active && issue_credit;
  assign block_start = release_fire && head[BLOCK_W-1:0] == '0;
  assign block_index = head;

  always_comb begin
    for (int s = 0; s < REORDER_SLOTS; s++) slot_used[s] = present[s] != '0;
  end

  // Compare the packet index with the window base and the newest index
  assign base_gap = index_difference(cls.index, cls.window_base);
  assign newest_gap = index_difference(newest, cls.index);
  assign class_behind_base = base_gap[INDEX_W];
  assign class_beyond_newest = newest_gap[INDEX_W];

  // Write payload beats into the packet's slot
  assign ram_wr_en = pkt.write_pending && cls.write_ok;
  assign ram_wr_addr = {cls.index[SLOT_W-1:0], pkt.write_group};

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
      slot = cls.index[SLOT_W-1:0];
      base = {cls.index[INDEX_W-1:BLOCK_W], BLOCK_W'(0)};
      base_plus = index_plus_one(base);
      base_plus_full = plus_one_full(base);
      class_plus = index_plus_one(cls.index);
      class_plus_full = plus_one_full(cls.index);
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
      if (pkt.commit_pending) begin
        unique case (cls.kind)
          CLASS_START: begin
            admit = cls.write_ok;
            if (!cls.write_ok) events_next[int'(EV_OVERFLOW)] <= 1'b1;
          end
          CLASS_WINDOW: begin
            if (class_behind_base) stale = 1'b1;
            else if (cls.write_ok) admit = 1'b1;
            else if (cls.dup) events_next[int'(EV_DUPLICATE)] <= 1'b1;
            else events_next[int'(EV_OVERFLOW)] <= 1'b1;
          end
          CLASS_STALE: stale = 1'b1;
          default: begin
            restart = 1'b1;
            admit   = cls.write_ok;
            if (!cls.write_ok) events_next[int'(EV_OVERFLOW)] <= 1'b1;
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

        if (cls.kind == CLASS_START) begin
          running <= 1'b1;
          head <= base;
          head_plus <= base_plus;
          head_plus_full <= base_plus_full;
          newest <= cls.index;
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
            newest <= cls.index;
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
            present[slot] <= cls.mask;
            invalid[slot] <= cls.invalid ? cls.mask : '0;
          end else begin
            present[slot] <= present[slot] | cls.mask;
            invalid[slot] <= (invalid[slot] & ~cls.mask) | (cls.invalid ? cls.mask : '0);
          end
          slot_tag[slot] <= cls.index[TAG_MSB:TAG_LSB];
          old_slot[slot] <= 1'b0;
        end

        // Raise the newest index, also for a dropped duplicate or overflow
        if (cls.kind == CLASS_WINDOW && !stale && class_beyond_newest) begin
          newest <= cls.index;
          newest_plus <= class_plus;
          newest_plus_full <= class_plus_full;
          pace_count <= PACE_START;
        end
      end

      // Clear the groups that an abandoned restart packet wrote over
      // No spare slot kept the old samples, so these groups are released as missing. The
      // release is still held by cls.empties in this cycle.
      if (pkt.abandon_pending && cls.empties && cls.write_ok) begin
        present[slot] <= present[slot] & ~cls.mask;
        invalid[slot] <= invalid[slot] & ~cls.mask;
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

    end
  end

  assign events = events_next | header_events;

  // Read the drained groups and queue the output
  assign ram_rd_en = issue_fire;
  assign ram_rd_addr = {drain_slot, drain_group};

  chl_ingest_out #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .issue_fire(issue_fire),
      .release_fire(release_fire),
      .release_data(release_data),
      .drain_meta(drain_meta),
      .drain_group(drain_group),
      .drain_present(drain_present[0]),
      .drain_invalid(drain_invalid[0]),
      .head(head),
      .restart_mark(restart_mark),
      .release_bank(release_bank),
      .ram_rd_data(ram_rd_data),
      .spec_out(spec_out),
      .issue_credit(issue_credit),
      .empty(out_empty)
  );

  assign idle = !running && !drain_active && out_empty;

  chl_ram_1w1r #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXIS_W)
  ) u_window (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(pkt.write_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

endmodule

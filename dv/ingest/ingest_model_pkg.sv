// Reorder window reference model

package ingest_model_pkg;
  import chl_pkg::*;

  localparam int MAX_GROUPS_MODEL = 128;
  localparam longint unsigned INDEX48_MASK = (64'd1 << 48) - 1;

  typedef enum int {
    ERR_NONE,
    ERR_CRC,
    ERR_BEAM,
    ERR_TLAST_HDR0,
    ERR_TLAST_HDR1,
    ERR_TLAST_EARLY,
    ERR_TLAST_MISSING
  } packet_error_e;

  class packet;
    longint unsigned index48;
    bit [15:0] beam;
    int first;
    int count;
    bit invalid;
    packet_error_e error;
    bit [63:0] payload[$];

    function new(longint unsigned index48, bit [15:0] beam, int first, int count);
      this.index48 = index48 & INDEX48_MASK;
      this.beam = beam;
      this.first = first;
      this.count = count;
      this.invalid = 1'b0;
      this.error = ERR_NONE;
      for (int k = 0; k < count / 8; k++) payload.push_back({$urandom, $urandom});
    endfunction
  endclass

  class spectrum;
    longint unsigned index;
    bit fill;
    bit restart;
    bit [MAX_GROUPS_MODEL-1:0] present;
    bit [MAX_GROUPS_MODEL-1:0] invalid;
    bit [63:0] data[MAX_GROUPS_MODEL];

    function new(longint unsigned index);
      this.index = index;
      this.fill = 1'b1;
      this.restart = 1'b0;
      this.present = '0;
      this.invalid = '0;
    endfunction
  endclass

  // CRC-16/CCITT-FALSE over the header, bit by bit
  function automatic bit [15:0] header_crc(bit [63:0] beat0, bit [63:0] beat1);
    bit [15:0] crc = 16'hFFFF;
    bit [7:0] bytes[14];
    for (int b = 0; b < 8; b++) bytes[b] = beat0[8*b+:8];
    for (int b = 0; b < 6; b++) bytes[8+b] = beat1[8*b+:8];
    foreach (bytes[b]) begin
      for (int i = 7; i >= 0; i--) begin
        bit top;
        top = crc[15] ^ bytes[b][i];
        crc = {crc[14:0], 1'b0};
        if (top) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  class ingest_model;
    int num_groups;
    int num_channels;

    // Configuration
    bit [15:0] beam_id;
    int resync_limit;
    int stale_limit;
    int spectrum_period;

    // Stream state
    bit running;
    bit restart_mark;
    longint unsigned head;
    longint unsigned newest;
    int stale_run;
    int pace_count;
    spectrum store[longint unsigned];

    // Results
    spectrum expected[$];
    int unsigned counts[NUM_EVENTS];

    function new(int num_channels);
      this.num_channels = num_channels;
      this.num_groups = num_channels / 8;
      running = 1'b0;
      restart_mark = 1'b0;
      head = 0;
      newest = 0;
      stale_run = 0;
      pace_count = 0;
      foreach (counts[k]) counts[k] = 0;
    endfunction

    function bit [MAX_GROUPS_MODEL-1:0] all_groups();
      bit [MAX_GROUPS_MODEL-1:0] mask = '0;
      for (int g = 0; g < num_groups; g++) mask[g] = 1'b1;
      return mask;
    endfunction

    function bit slot_held(longint unsigned index, bit any_index);
      foreach (store[other]) begin
        if ((other % 16) == (index % 16) && (any_index || other != index)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void release_head();
      spectrum out;
      if (store.exists(head)) begin
        out = store[head];
        store.delete(head);
        out.fill = 1'b0;
        if (out.present != all_groups()) counts[int'(EV_INCOMPLETE)]++;
      end else begin
        out = new(head);
        counts[int'(EV_MISSING)]++;
      end
      out.restart  = restart_mark;
      restart_mark = 1'b0;
      expected.push_back(out);
      head++;
    endfunction

    function void release_ready();
      while (running) begin
        if (store.exists(head) && store[head].present == all_groups()) release_head();
        else if (newest >= head + 8) release_head();
        else break;
      end
    endfunction

    // Finish the block in progress and drop everything else in the window
    function void complete_block();
      if (head % 256 != 0) begin
        do release_head(); while (head % 256 != 0);
      end
      store.delete();
    endfunction

    function void admit(packet pkt, longint unsigned index);
      spectrum entry;
      if (!store.exists(index)) store[index] = new(index);
      entry = store[index];
      for (int k = 0; k < pkt.count / 8; k++) begin
        int group;
        group = pkt.first / 8 + k;
        entry.present[group] = 1'b1;
        entry.invalid[group] = pkt.invalid;
        entry.data[group] = pkt.payload[k];
      end
      counts[int'(EV_PACKETS)]++;
    endfunction

    function bit overlaps(packet pkt, longint unsigned index);
      if (!store.exists(index)) return 1'b0;
      for (int k = 0; k < pkt.count / 8; k++) begin
        if (store[index].present[pkt.first/8+k]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void restart(packet pkt, longint unsigned index, bit take_packet);
      bit free_slot;

      // Test the slot after the window is emptied when no block is in progress
      free_slot = head % 256 == 0 || !slot_held(index, 1'b1);
      counts[int'(EV_RESYNC)]++;
      complete_block();
      head = index - (index % 256);
      pace_count = 0;
      restart_mark = 1'b1;

      // Start the newest index at the head when the packet was stale, since a stale packet is
      // never seen
      newest = take_packet ? index : head;
      if (take_packet) begin
        if (free_slot) admit(pkt, index);
        else counts[int'(EV_OVERFLOW)]++;
      end
      release_ready();
    endfunction

    // Clear the groups that an abandoned restart packet wrote over the slot it would empty
    function void abandon(packet pkt);
      longint diff;
      longint unsigned index;
      longint unsigned held[$];
      if (!running || head % 256 != 0) return;
      diff = longint'((pkt.index48 - head) & INDEX48_MASK);
      if (diff >= (64'sd1 <<< 47)) diff -= (64'sd1 <<< 48);
      if (diff < resync_limit) return;
      index = head + longint'(diff);
      foreach (store[other]) if (other % 16 == index % 16) held.push_back(other);
      foreach (held[k]) begin
        for (int c = 0; c < pkt.count / 8; c++) begin
          store[held[k]].present[pkt.first/8+c] = 1'b0;
          store[held[k]].invalid[pkt.first/8+c] = 1'b0;
        end
        if (store[held[k]].present == '0) store.delete(held[k]);
      end
    endfunction

    // Outcome of a packet that has ended
    function void packet_end(packet pkt);
      longint diff;
      longint unsigned index;
      bit [63:0] beat0;
      bit [63:0] beat1;
      bit range_error;

      if (pkt.error == ERR_TLAST_HDR0) begin
        counts[int'(EV_LENGTH_ERROR)]++;
        return;
      end
      beat0 = {pkt.beam, pkt.index48[47:0]};
      beat1 = {16'h0, 15'h0, pkt.invalid, pkt.count[15:0], pkt.first[15:0]};
      range_error = (pkt.first % 8 != 0) || (pkt.count % 8 != 0) || pkt.count == 0 ||
          pkt.first + pkt.count > num_channels;
      if (pkt.error == ERR_CRC) counts[int'(EV_CRC_ERROR)]++;
      else if (pkt.beam != beam_id) counts[int'(EV_BEAM_ERROR)]++;
      else if (range_error) counts[int'(EV_RANGE_ERROR)]++;
      else if (pkt.error != ERR_NONE) counts[int'(EV_LENGTH_ERROR)]++;
      if ((pkt.error == ERR_TLAST_EARLY || pkt.error == ERR_TLAST_MISSING) &&
          pkt.beam == beam_id && !range_error)
        abandon(pkt);
      if (pkt.error != ERR_NONE || pkt.beam != beam_id || range_error) return;

      if (!running) begin
        running = 1'b1;
        index = pkt.index48;
        head = index - (index % 256);
        newest = index;
        pace_count = 0;
        restart_mark = 1'b1;
        stale_run = 0;
        admit(pkt, index);
        release_ready();
        return;
      end

      diff = longint'((pkt.index48 - head) & INDEX48_MASK);
      if (diff >= (64'sd1 <<< 47)) diff -= (64'sd1 <<< 48);
      index = head + longint'(diff);

      if (diff < 0) begin
        counts[int'(EV_STALE)]++;
        stale_run++;
        if (stale_run > stale_limit) begin
          stale_run = 0;
          restart(pkt, index, 1'b0);
        end
      end else if (diff < resync_limit) begin
        stale_run = 0;
        if (index > newest) begin
          newest = index;
          pace_count = 0;
        end
        if (slot_held(index, 1'b0)) counts[int'(EV_OVERFLOW)]++;
        else if (overlaps(pkt, index)) counts[int'(EV_DUPLICATE)]++;
        else admit(pkt, index);
        release_ready();
      end else begin
        stale_run = 0;
        restart(pkt, index, 1'b1);
      end
    endfunction

    // One clock cycle of the pacing counter
    function void clock();
      if (running && spectrum_period != 0) begin
        pace_count++;
        if (pace_count >= spectrum_period) begin
          pace_count = 0;
          newest++;
          release_ready();
        end
      end
    endfunction

    function void stop();
      if (running) begin
        complete_block();
        running = 1'b0;
      end
    endfunction
  endclass

endpackage

// Beamformer packet source

class chl_pulse;
  longint unsigned index_lowest;
  int dm;
  int width;
  real amplitude;
  int delays[];
endclass

class chl_packet;
  longint unsigned index;
  int first_channel;
  int count;
  logic [63:0] beats[$];
  bit lasts[$];
  bit good;
  bit range_error;
  bit length_error;
  longint key;
endclass

function automatic bit [15:0] chl_crc16(logic [7:0] data[$]);
  bit [15:0] crc = 16'hFFFF;
  foreach (data[i]) begin
    crc = crc ^ {data[i], 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
  end
  return crc;
endfunction

function automatic bit [15:0] chl_header_crc(logic [63:0] beat0, logic [63:0] beat1);
  logic [7:0] data[$];
  for (int k = 0; k < 8; k++) data.push_back(beat0[8*k+:8]);
  for (int k = 0; k < 6; k++) data.push_back(beat1[8*k+:8]);
  return chl_crc16(data);
endfunction

class chl_pkt_source;
  virtual chl_axis_bus vif;
  chl_rng rng;
  chl_tables tables;
  int num_channels;

  // Signal and interference
  int beam_id = 0;
  int packet_channels = 128;
  real mean[];
  real sigma[];
  chl_pulse pulses[$];
  int rfi_channels[$];
  real rfi_level = 20.0;
  real rfi_toggle = 1.0 / 32.0;
  bit rfi_on[];
  real impulse_rate = 0.0;
  real impulse_level = 6.0;
  real saturate_rate = 0.0;

  // Impairments
  real loss_rate = 0.0;
  real duplicate_rate = 0.0;
  int reorder_depth = 0;
  real crc_error_rate = 0.0;
  real beam_error_rate = 0.0;
  real range_error_rate = 0.0;
  real length_error_rate = 0.0;
  real first_error_rate = 0.0;
  real count_error_rate = 0.0;
  real zero_count_rate = 0.0;
  real header_last_rate = 0.0;
  real invalid_rate = 0.0;
  longint unsigned gap_first[$];
  int gap_length[$];
  int period = 0;
  real idle_rate = 0.0;
  bit abort;

  // Delivery record
  int packets_sent;
  int packets_lost;
  int duplicates_sent;
  int bad_packets;
  int range_errors_sent;
  int length_errors_sent;
  int invalid_sent;
  int spectra_generated;
  int impulse_spectra;
  bit delivered[longint unsigned];
  int delivered_groups[longint unsigned];
  bit swallow_next;
  longint unsigned first_index;
  longint unsigned next_index;

`ifndef CHL_NO_MODEL
  chl_dump dump;
`endif

  function new(virtual chl_axis_bus bus, chl_tables delay_tables, longint unsigned seed);
    vif = bus;
    tables = delay_tables;
    num_channels = tables.num_channels;
    rng = new(seed);
    mean = new[num_channels];
    sigma = new[num_channels];
    rfi_on = new[num_channels];
    foreach (mean[c]) begin
      mean[c] = 64.0;
      sigma[c] = 8.0;
    end
  endfunction

  function void add_pulse(longint unsigned index_lowest, int dm, int width, real amplitude);
    chl_pulse pulse = new();
    pulse.index_lowest = index_lowest;
    pulse.dm = dm;
    pulse.width = width;
    pulse.amplitude = amplitude;
    pulse.delays = new[num_channels];
    foreach (pulse.delays[c]) pulse.delays[c] = tables.delay(c, dm);
    pulses.push_back(pulse);
`ifndef CHL_NO_MODEL
    if (dump != null) dump.pulse(index_lowest, dm, width, amplitude);
`endif
  endfunction

  function void add_gap(longint unsigned first, int length);
    gap_first.push_back(first);
    gap_length.push_back(length);
  endfunction

  function bit in_gap(longint unsigned index);
    foreach (gap_first[i]) if (index >= gap_first[i] && index < gap_first[i] + gap_length[i]) return 1;
    return 0;
  endfunction

  // Draw one spectrum
  function void make_spectrum(longint unsigned index, ref byte unsigned samples[]);
    bit impulse = rng.chance(impulse_rate);

    if (impulse) impulse_spectra++;
    foreach (rfi_channels[i]) if (rng.chance(rfi_toggle)) rfi_on[rfi_channels[i]] ^= 1'b1;
    samples = new[num_channels];
    for (int c = 0; c < num_channels; c++) begin
      real value = mean[c] + sigma[c] * rng.gaussian();
      foreach (pulses[p]) begin
        longint start = longint'(pulses[p].index_lowest) - pulses[p].delays[c];
        if (longint'(index) >= start && longint'(index) < start + pulses[p].width)
          value += pulses[p].amplitude;
      end
      if (rfi_on[c]) value += rfi_level * sigma[c];
      if (impulse) value += impulse_level * sigma[c];
      if (rng.chance(saturate_rate)) value = 255.0;
      if (value < 0.0) value = 0.0;
      if (value > 255.0) value = 255.0;
      samples[c] = 8'(int'($floor(value + 0.5)));
    end
    spectra_generated++;
  endfunction

  function chl_packet make_packet(longint unsigned index, int first, int count, ref byte unsigned samples[]);
    chl_packet packet = new();
    logic [63:0] beat0 = {16'(beam_id), index[47:0]};
    logic [63:0] beat1 = {16'h0, 16'h0, 16'(count), 16'(first)};

    packet.index = index;
    packet.first_channel = first;
    packet.count = count;
    packet.good = 1;
    beat1[63:48] = chl_header_crc(beat0, beat1);
    packet.beats.push_back(beat0);
    packet.beats.push_back(beat1);
    for (int k = 0; k < count / GROUP_CHANNELS; k++) begin
      logic [63:0] beat;
      for (int j = 0; j < GROUP_CHANNELS; j++) beat[8*j+:8] = samples[first+8*k+j];
      packet.beats.push_back(beat);
    end
    foreach (packet.beats[i]) packet.lasts.push_back(i == packet.beats.size() - 1);
    return packet;
  endfunction

  // Damage one packet, keeping the header CRC right unless the CRC is the fault
  function void impair(chl_packet packet);
    logic [63:0] beat0 = packet.beats[0];
    logic [63:0] beat1 = packet.beats[1];

    // Mark the samples invalid, which keeps the packet
    if (rng.chance(invalid_rate)) begin
      beat1[32] = 1'b1;
      beat1[63:48] = chl_header_crc(beat0, beat1);
      packet.beats[1] = beat1;
      invalid_sent++;
    end

    if (rng.chance(crc_error_rate)) begin
      int position = 48 + rng.range(0, 15);
      packet.beats[1][position] = !packet.beats[1][position];
      packet.good = 0;
    end else if (rng.chance(beam_error_rate)) begin
      beat0[63:48] = 16'(beam_id + rng.range(1, 100));
      beat1[63:48] = chl_header_crc(beat0, beat1);
      packet.beats[0] = beat0;
      packet.beats[1] = beat1;
      packet.good = 0;
    end else if (rng.chance(range_error_rate)) begin
      beat1[15:0] = 16'(num_channels);
      beat1[63:48] = chl_header_crc(beat0, beat1);
      packet.beats[1] = beat1;
      packet.good = 0;
      packet.range_error = 1;
    end else if (rng.chance(length_error_rate)) begin
      if (rng.chance(0.5) && packet.beats.size() > 3) begin
        void'(packet.beats.pop_back());
        void'(packet.lasts.pop_back());
        packet.lasts[packet.lasts.size()-1] = 1;
      end else begin
        packet.lasts[packet.lasts.size()-1] = 0;
      end
      packet.good = 0;
      packet.length_error = 1;
    end else if (rng.chance(first_error_rate)) begin
      beat1[15:0] = 16'(packet.first_channel + rng.range(1, GROUP_CHANNELS - 1));
      damage_header(packet, beat0, beat1);
    end else if (rng.chance(count_error_rate)) begin
      beat1[31:16] = 16'(packet.count - rng.range(1, GROUP_CHANNELS - 1));
      damage_header(packet, beat0, beat1);
    end else if (rng.chance(zero_count_rate)) begin
      beat1[31:16] = 16'h0;
      damage_header(packet, beat0, beat1);
    end else if (rng.chance(header_last_rate)) begin
      int keep = rng.range(1, 2);
      while (packet.beats.size() > keep) begin
        void'(packet.beats.pop_back());
        void'(packet.lasts.pop_back());
      end
      packet.lasts[keep-1] = 1;
      packet.good = 0;
      packet.length_error = 1;
    end
  endfunction

  // Send a range error with the payload beats of the packet as built
  function void damage_header(chl_packet packet, logic [63:0] beat0, logic [63:0] beat1);
    beat1[63:48] = chl_header_crc(beat0, beat1);
    packet.beats[1] = beat1;
    packet.good = 0;
    packet.range_error = 1;
  endfunction

  function chl_packet copy(chl_packet packet);
    chl_packet twin = new();
    twin.index = packet.index;
    twin.first_channel = packet.first_channel;
    twin.count = packet.count;
    twin.beats = packet.beats;
    twin.lasts = packet.lasts;
    twin.good = packet.good;
    twin.range_error = packet.range_error;
    twin.length_error = packet.length_error;
    return twin;
  endfunction

  function void enqueue(ref chl_packet pool[$], input chl_packet packet);
    int i = 0;
    while (i < pool.size() && pool[i].key <= packet.key) i++;
    pool.insert(i, packet);
  endfunction

  // Drive one packet beat by beat
  task send(chl_packet packet);
    longint unsigned tag = packet.index * MAX_CHANNELS + longint'(packet.first_channel);
    bit missing_last = !packet.lasts[packet.lasts.size()-1];

    foreach (packet.beats[i]) begin
      while (idle_rate > 0.0 && rng.chance(idle_rate)) begin
        vif.tvalid <= 1'b0;
        @(vif.cb);
      end
      vif.tvalid <= 1'b1;
      vif.tdata <= packet.beats[i];
      vif.tlast <= packet.lasts[i];
      @(vif.cb);
      while (!(vif.cb.tready && vif.cb.rst_n) && !abort) @(vif.cb);
      if (abort) break;
    end
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
    if (abort) return;

    packets_sent++;
    if (packet.good && !swallow_next) begin
      if (delivered.exists(tag)) duplicates_sent++;
      else begin
        delivered[tag] = 1;
        if (!delivered_groups.exists(packet.index)) delivered_groups[packet.index] = 0;
        delivered_groups[packet.index] += packet.count / GROUP_CHANNELS;
      end
    end else bad_packets++;

    // Count the drop reasons that the header checks give after CRC and beam
    if (!swallow_next && packet.range_error) range_errors_sent++;
    else if (!swallow_next && packet.length_error) length_errors_sent++;
    swallow_next = missing_last;
  endtask

  // Generate, impair and send spectra first .. first + count - 1
  task run(longint unsigned first, int count);
    chl_packet pool[$];
    longint position = 0;
    longint unsigned start_cycle = vif.cycles;
    byte unsigned samples[];

    first_index = first;
    @(vif.cb);
    for (int k = 0; k < count && !abort; k++) begin
      longint unsigned index = first + k;

      make_spectrum(index, samples);
`ifndef CHL_NO_MODEL
      if (dump != null) dump.spectrum(index, samples);
`endif
      if (!in_gap(index)) begin
        for (int channel = 0; channel < num_channels; channel += packet_channels) begin
          int size = packet_channels;
          chl_packet packet;

          if (channel + size > num_channels) size = num_channels - channel;
          packet = make_packet(index, channel, size, samples);
          position++;
          if (rng.chance(loss_rate)) begin
            packets_lost++;
            continue;
          end
          impair(packet);
          packet.key = position + (reorder_depth > 1 ? rng.range(0, reorder_depth - 1) : 0);
          enqueue(pool, packet);
          if (rng.chance(duplicate_rate)) begin
            chl_packet twin = copy(packet);
            twin.key = position + rng.range(1, reorder_depth > 1 ? reorder_depth : 1);
            enqueue(pool, twin);
          end
        end
      end

      // Hold to the spectrum period
      if (period > 0) while (vif.cycles < start_cycle + longint'(k) * period && !abort) @(vif.cb);

      while (pool.size() > 0 && pool[0].key <= position && !abort) send(pool.pop_front());
      next_index = index + 1;
      if (k % 256 == 255) $display("[%0d] source: %0d spectra, %0d packets sent", vif.cycles, k + 1, packets_sent);
    end
    while (pool.size() > 0 && !abort) send(pool.pop_front());
  endtask

  // Spectra from first_index to next_index - 1 with some or all groups absent
  function void delivery_counts(output int incomplete, output int missing);
    int groups = num_channels / GROUP_CHANNELS;
    incomplete = 0;
    missing = 0;
    for (longint unsigned index = first_index; index < next_index; index++) begin
      int present = delivered_groups.exists(index) ? delivered_groups[index] : 0;
      if (present == 0) missing++;
      else if (present < groups) incomplete++;
    end
  endfunction
endclass

// Normalizer unit testbench

module tb_chl_norm;
  import chl_pkg::*;
  import norm_model_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_SPECTRA = 288;
  localparam int CLAMP_SPECTRA = 96;
  localparam int SLOW_SPECTRA = 3584;
  localparam int SLOW_SETTLED = 3072;
  localparam int MAX_CYCLES = 1000000;
  localparam longint unsigned FIRST_INDEX = 64'h0000_0003_0000_0000;
  localparam int RESEED_CHANNEL = 5;
  localparam int HEAVY_CHANNEL = 7;
  localparam int BIMODAL_CHANNEL = 9;
  localparam int NOISY_CHANNEL = 12;
  localparam int HALF_CHANNEL = 14;
  localparam int RESTART_SPECTRUM = 256;
  localparam int SLOW_CHANNEL = 16;
  localparam int TOP_CHANNEL = 17;
  localparam int ZERO_CHANNEL = 18;
  localparam int STEADY_GROUP = 2;
  localparam int WARM_FULL = 64;
  localparam longint VAR_ACC_TOP = 64'd1 << 36;
  localparam longint VAR_NEAR_TOP = VAR_ACC_TOP - (64'd1 << 30);
  localparam int SLOW_PATTERN[4] = '{100, 101, 101, 101};
  localparam int SLOW_TRUE_MEAN = 25792;

  // Tiles of fills. Each output entry is allocated at issue and freed PIPELINE + 2 cycles later,
  // after its commit at the end of the pipeline and its pop, so OUT_DEPTH fills leave per such
  // round. The fills of a tile, behind at most a full buffer, leave within one round more than
  // the tile needs, the last of them PIPELINE + 1 cycles after its issue.
  localparam int TILE_SPECTRA = 1 << TILE_W;
  localparam int OUT_DEPTH = 8;
  localparam int PIPELINE = 13;
  localparam int FILL_TILE_LIMIT = (TILE_SPECTRA / OUT_DEPTH + 1) * (PIPELINE + 2) + PIPELINE + 1;
  localparam int EVENT_DRAIN = NUM_CHANNELS + 4 * PIPELINE;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_CLAMP,
    PHASE_SLOW,
    PHASE_FILL
  } phase_e;

  typedef enum int {
    TILE_DATA,
    TILE_FILLS,
    TILE_LAST_FILL,
    TILE_LATE_DATA,
    TILE_EARLY_DATA
  } tile_kind_e;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events;
  logic fill_tile;

  chl_spec_if spec ();
  chl_norm_if norm ();
  chl_tbl_rd_if #(
      .ADDR_W(GROUP_W),
      .DATA_W(GROUP_CHANNELS)
  ) chmask_rd ();

  chl_norm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .spec_in(spec),
      .norm_out(norm),
      .chmask_rd(chmask_rd),
      .events(events),
      .fill_tile(fill_tile)
  );

  norm_model model;
  int unsigned seed;
  int passed;
  int failed;
  longint unsigned cycle;
  int ready_percent;
  int unsigned dut_counts[NUM_EVENTS];
  int channel_mean[NUM_CHANNELS];
  int channel_sigma[NUM_CHANNELS];
  logic [GROUP_CHANNELS-1:0] mask_table[2][NUM_GROUPS];
  logic [GROUP_CHANNELS-1:0] mask_read;
  int received;
  phase_e phase;
  int spectra_sent;
  longint unsigned slow_settled_index;
  int states_compared;
  bit warm_seen[WARM_FULL+1];
  longint top_var_max;
  bit zero_var_reached;
  int slow_checked;
  int slow_worst;
  tile_kind_e tile_kind;
  int fill_tile_pulses;
  int tile_flags;
  int tiles_ended;
  int fill_tiles_timed;
  int fill_tile_worst;
  bit fill_timing;
  int phase_first;
  longint unsigned tile_taken[longint unsigned];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Channel mask table, data two cycles after the request
  always @(posedge clk) begin
    if (chmask_rd.en) mask_read <= mask_table[chmask_rd.bank][chmask_rd.addr[4:0]];
    chmask_rd.data <= mask_read;
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) for (int k = 0; k < NUM_EVENTS; k++) if (events[k]) dut_counts[k]++;
  end

  // Count the tile-of-fills flags since the last tile end
  always @(posedge clk) begin
    if (rst_n && fill_tile) begin
      fill_tile_pulses++;
      tile_flags++;
    end
  end

  // Note the cycle at which the first beat of each tile is taken
  always @(posedge clk) begin
    longint unsigned tile;
    tile = spec.beat.index >> TILE_W;
    if (rst_n && spec.valid && spec.ready && spec.beat.index[TILE_W-1:0] == '0) begin
      if (!tile_taken.exists(tile)) tile_taken[tile] = cycle;
    end
  end

  // Back-pressure from the corner turn
  always @(negedge clk) norm.ready <= $urandom_range(99, 0) < ready_percent;

  // Compare every output beat with the model
  always @(posedge clk) begin
    if (rst_n && norm.valid && norm.ready) begin
      norm_beat_t want;
      if (model.expected.size() == 0) begin
        check(0, $sformatf("unexpected beat kind %0d index %0h", norm.beat.kind, norm.beat.index));
      end else begin
        want = model.expected.pop_front();
        if (norm.beat.kind != NORM_GROUP && norm.beat.index[TILE_W-1:0] == '1)
          end_tile(norm.beat.index);
        check(norm.beat == want, $sformatf(
              "beat kind %0d index %0h group %0d data %h tile %b mask %0d, expected kind %0d index %0h group %0d data %h tile %b mask %0d",
              norm.beat.kind,
              norm.beat.index,
              norm.beat.group,
              norm.beat.data,
              norm.beat.tile_mask,
              norm.beat.spectrum_mask,
              want.kind,
              want.index,
              want.group,
              want.data,
              want.tile_mask,
              want.spectrum_mask
              ));
      end
      received++;
    end
  end

  // At the last beat of a tile, check the flag of a tile of fills and the time its fills took
  task automatic end_tile(longint unsigned index);
    bit fills_only;
    longint unsigned taken;
    int span;
    if (model.tile_ends.size() == 0) begin
      check(0, $sformatf("tile end at index %0h with no tile end in the model", index));
      return;
    end
    fills_only = model.tile_ends.pop_front();
    tiles_ended++;
    check(tile_flags == int'(fills_only), $sformatf(
          "tile ending at index %0h: %0d fill_tile pulses, expected %0d",
          index,
          tile_flags,
          int'(fills_only)
          ));
    tile_flags = 0;
    if (fills_only && fill_timing && tile_taken.exists(index >> TILE_W)) begin
      taken = tile_taken[index>>TILE_W];
      span  = int'(cycle - taken);
      fill_tiles_timed++;
      if (span > fill_tile_worst) fill_tile_worst = span;
      check(span <= FILL_TILE_LIMIT, $sformatf(
            "tile of fills ending at index %0h took %0d cycles, limit %0d",
            index,
            span,
            FILL_TILE_LIMIT
            ));
    end
    tile_taken.delete(index >> TILE_W);
  endtask

  // Compare the state one lane writes back with the model's state after that sample. The state
  // of a channel that was never seeded is whatever the RAM held, so only its seeded bit counts.
  task automatic check_state(int lane, logic [27:0] mean_acc, logic [35:0] var_acc,
                             logic [GAIN_W-1:0] gain, logic [6:0] warm, logic seeded);
    state_entry_t want;
    longint error;
    if (model.states.size() == 0) begin
      check(0, $sformatf("lane %0d wrote state with no sample in the model", lane));
      return;
    end
    want = model.states.pop_front();
    states_compared++;
    check(
        want.channel % 2 == lane && seeded == want.seeded &&
          (!want.seeded || (longint'(mean_acc) == want.mean_acc &&
          longint'(var_acc) == want.var_acc && longint'(gain) == want.gain &&
          int'(warm) == want.warm)),
        $sformatf(
        "channel %0d index %0h state M %0h V %0h g %0h w %0d seeded %0d, expected M %0h V %0h g %0h w %0d seeded %0d",
        want.channel,
        want.index,
        mean_acc,
        var_acc,
        gain,
        warm,
        seeded,
        want.mean_acc,
        want.var_acc,
        want.gain,
        want.warm,
        want.seeded
        ));

    // Record the warm-up steps and the variance extremes
    if (phase != PHASE_CLAMP && seeded) warm_seen[warm] = 1'b1;
    if (phase == PHASE_CLAMP && want.channel == TOP_CHANNEL && warm >= 7'd2) begin
      if (longint'(var_acc) > top_var_max) top_var_max = longint'(var_acc);
    end
    if (phase == PHASE_CLAMP && want.channel == ZERO_CHANNEL && warm >= 7'd2 &&
        var_acc[35:12] == '0)
      zero_var_reached = 1'b1;

    // Hold the slow channel within one Q8.8 step of its true mean once settled
    if (phase == PHASE_SLOW && want.channel == SLOW_CHANNEL && want.index >= slow_settled_index) begin
      error = longint'(mean_acc[27:12]) - SLOW_TRUE_MEAN;
      if (error < 0) error = -error;
      if (int'(error) > slow_worst) slow_worst = int'(error);
      slow_checked++;
      check(error <= 1, $sformatf(
            "slow channel mean %0d at index %0h, true mean %0d",
            mean_acc[27:12],
            want.index,
            SLOW_TRUE_MEAN
            ));
    end
  endtask

  // Both lanes write back in the same cycle, the even channel first in the model
  always @(posedge clk) begin
    if (rst_n && dut.g_lane[0].u_lane.out_valid) begin
      check_state(0, dut.g_lane[0].u_lane.out_mean, dut.g_lane[0].u_lane.out_var,
                  dut.g_lane[0].u_lane.out_gain, dut.g_lane[0].u_lane.out_warm,
                  dut.g_lane[0].u_lane.out_seeded);
      check_state(1, dut.g_lane[1].u_lane.out_mean, dut.g_lane[1].u_lane.out_var,
                  dut.g_lane[1].u_lane.out_gain, dut.g_lane[1].u_lane.out_warm,
                  dut.g_lane[1].u_lane.out_seeded);
    end
  end

  // Approximately normal power with the channel's mean and sigma
  function automatic int draw(int channel, int spectrum);
    int sum = 0;
    int value;
    if (channel == SLOW_CHANNEL) return SLOW_PATTERN[spectrum%4];
    if (channel == TOP_CHANNEL) return (spectrum % 2) ? 254 : 0;
    if (channel == ZERO_CHANNEL) return 80;
    for (int i = 0; i < 4; i++) sum += $urandom_range(1000, 0);
    value = channel_mean[channel] + (channel_sigma[channel] * (sum - 2000)) / 577;
    if (channel == RESEED_CHANNEL && spectrum >= 100 && spectrum < 170) value += 150;
    if (channel == HEAVY_CHANNEL && $urandom_range(99, 0) < 4) value += 120;
    if (channel == BIMODAL_CHANNEL) value = channel_mean[channel] + ((spectrum % 2) ? 12 : -12);
    if (channel == NOISY_CHANNEL && $urandom_range(99, 0) < 10) value += 90;
    if (channel >= HALF_CHANNEL && channel < HALF_CHANNEL + 2 &&
        spectrum % 32 < 16 - (channel - HALF_CHANNEL))
      value = 255;
    if ($urandom_range(999, 0) < 3 && channel / 8 != STEADY_GROUP) value = 255;
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return value;
  endfunction

  // Whether a spectrum at a tile position is a fill in a tile of the given kind
  function automatic bit planned_fill(tile_kind_e kind, int position);
    case (kind)
      TILE_DATA: return 1'b0;
      TILE_FILLS: return 1'b1;
      TILE_LAST_FILL: return position == TILE_SPECTRA - 1 || position % 7 == 3;
      TILE_LATE_DATA: return position != TILE_SPECTRA - 2;
      default: return position != 0;
    endcase
  endfunction

  // Spectrum of the phase's own number, indexed after every spectrum sent before it
  function automatic spectrum_in make_spectrum(int number);
    spectrum_in spectrum = new();
    bit impulse = $urandom_range(99, 0) < 3;
    spectrum.index = FIRST_INDEX + longint'(spectra_sent);
    spectrum.restart = number == 0 || (phase == PHASE_RANDOM && number == RESTART_SPECTRUM);
    spectrum.bank = spectrum.index[8];
    // Send no fills in the slow phase, so the slow channel sees its whole pattern
    spectrum.fill = (phase == PHASE_RANDOM &&
                     (number == 31 || number == 70 || number == 191 || number == 192)) ||
        ($urandom_range(99, 0) < 2 && spectra_sent % 32 != 0 && phase != PHASE_SLOW);
    if (phase == PHASE_FILL) spectrum.fill = planned_fill(tile_kind, spectra_sent % TILE_SPECTRA);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      spectrum.present[g] = $urandom_range(99, 0) >= 2 || g == STEADY_GROUP;
      spectrum.invalid[g] = $urandom_range(99, 0) < 1 && g != STEADY_GROUP;
      for (int j = 0; j < 8; j++) begin
        int value;
        value = draw(8 * g + j, number);
        if (impulse && g != STEADY_GROUP) value = value + 60 > 255 ? 255 : value + 60;
        spectrum.data[g][8*j+:8] = 8'(value);
      end
    end
    return spectrum;
  endfunction

  // Send a spectrum as the ingest unit would
  task automatic send(spectrum_in spectrum);
    int beats = spectrum.fill ? 1 : NUM_GROUPS;
    for (int g = 0; g < beats; g++) begin
      spec_beat_t beat;
      beat = '0;
      beat.kind = spectrum.fill ? SPEC_FILL : SPEC_GROUP;
      beat.index = spectrum.index;
      beat.group = GROUP_W'(g);
      beat.restart = spectrum.restart;
      beat.bank = spectrum.bank;
      beat.last = spectrum.fill || g == NUM_GROUPS - 1;
      if (!spectrum.fill) begin
        beat.present = spectrum.present[g];
        beat.invalid = spectrum.invalid[g];
        beat.data = spectrum.present[g] ? spectrum.data[g] : 64'h0;
      end
      spec.valid = 1'b1;
      spec.beat  = beat;
      #1;
      while (!spec.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    spec.valid = 1'b0;
  endtask

  // Set the normalizer fields of the configuration and the model together
  task automatic configure(int alpha, longint seed_var, int sat_level);
    if (alpha < 1 || alpha > 12) $fatal(1, "ALPHA_SHIFT %0d is outside 1 to 12", alpha);
    cfg.norm_alpha_shift = 4'(alpha);
    cfg.norm_seed_var = 24'(seed_var);
    cfg.sat_level = 8'(sat_level);
    model.alpha = alpha;
    model.seed_var = seed_var;
    model.sat_level = longint'(sat_level);
    $display("[%0d] ALPHA_SHIFT %0d, SEED_VAR %0d, SAT_LEVEL %0d", cycle, alpha, seed_var,
             sat_level);
  endtask

  // Drop the enable and raise it again, which unseeds every channel
  task automatic reenable();
    while (model.expected.size() != 0) @(negedge clk);
    cfg.enable = 1'b0;
    repeat (4) @(negedge clk);
    cfg.enable = 1'b1;
    model.enable();
  endtask

  // Send the spectra of one phase
  task automatic run_phase(phase_e which, int count);
    spectrum_in spectrum;
    phase = which;
    $display("[%0d] phase %s, %0d spectra", cycle, which.name(), count);
    for (int number = 0; number < count; number++) begin
      if (which == PHASE_RANDOM && number == NUM_SPECTRA / 2) begin
        $display("[%0d] %0d spectra sent, back-pressure on", cycle, number);
        ready_percent = 60;
      end else if (number % 512 == 0 || (which == PHASE_RANDOM && number % 64 == 0)) begin
        $display("[%0d] %0d spectra sent", cycle, number);
      end
      if (which == PHASE_RANDOM && number == RESTART_SPECTRUM) begin
        $display("[%0d] disable and enable again", cycle);
        reenable();
      end
      if (which == PHASE_SLOW && number == SLOW_SETTLED) begin
        slow_settled_index = FIRST_INDEX + longint'(spectra_sent);
      end
      spectrum = make_spectrum(number);
      model.process(spectrum);
      send(spectrum);
      spectra_sent++;
    end
    while (model.expected.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    ready_percent = 100;
  endtask

  // Send a whole tile of the given kind, timing it only without back-pressure
  task automatic send_tile(tile_kind_e kind);
    spectrum_in spectrum;
    tile_kind   = kind;
    fill_timing = ready_percent == 100;
    $display("[%0d] tile %0h: %s, %0d%% ready", cycle,
             (FIRST_INDEX + longint'(spectra_sent)) >> TILE_W, kind.name(), ready_percent);
    for (int position = 0; position < TILE_SPECTRA; position++) begin
      spectrum = make_spectrum(spectra_sent - phase_first);
      model.process(spectrum);
      send(spectrum);
      spectra_sent++;
    end
  endtask

  // Wait until every beat has left and the paced events are out
  task automatic drain();
    while (model.expected.size() != 0) @(negedge clk);
    repeat (EVENT_DRAIN) @(negedge clk);
  endtask

  // Tiles of fills after data tiles, several in a row, and tiles with data that end in a fill
  task automatic run_fill_phase();
    int unsigned kurtosis_before;
    int pulses_before;
    phase = PHASE_FILL;
    phase_first = spectra_sent;
    $display("[%0d] phase %s", cycle, phase.name());
    if (spectra_sent % TILE_SPECTRA != 0) $fatal(1, "fill phase starts inside a tile");
    send_tile(TILE_DATA);
    send_tile(TILE_LAST_FILL);
    drain();

    // A run of tiles of fills brings no kurtosis event and one flag per tile
    kurtosis_before = dut_counts[int'(EV_KURTOSIS)];
    pulses_before   = fill_tile_pulses;
    repeat (3) send_tile(TILE_FILLS);
    drain();
    check(dut_counts[int'(EV_KURTOSIS)] == kurtosis_before, $sformatf(
          "%0d kurtosis events over three tiles of fills, expected none",
          dut_counts[int'(EV_KURTOSIS)] - kurtosis_before
          ));
    check(fill_tile_pulses - pulses_before == 3, $sformatf(
          "%0d fill_tile pulses over three tiles of fills, expected 3",
          fill_tile_pulses - pulses_before
          ));

    // Tiles of fills straight after data, and tiles whose only data is at one end
    send_tile(TILE_DATA);
    send_tile(TILE_FILLS);
    send_tile(TILE_LATE_DATA);
    send_tile(TILE_EARLY_DATA);
    send_tile(TILE_FILLS);
    send_tile(TILE_DATA);

    // The same under back-pressure, untimed
    ready_percent = 60;
    send_tile(TILE_FILLS);
    send_tile(TILE_LAST_FILL);
    send_tile(TILE_FILLS);
    send_tile(TILE_FILLS);
    send_tile(TILE_LATE_DATA);
    drain();
    ready_percent = 100;
    $display("  %0d tile ends, %0d tiles of fills timed, worst %0d cycles, limit %0d", tiles_ended,
             fill_tiles_timed, fill_tile_worst, FILL_TILE_LIMIT);
    check(fill_tiles_timed == 5, $sformatf("%0d tiles of fills timed, not 5", fill_tiles_timed));
    for (int k = 0; k < NUM_EVENTS; k++) begin
      event_e name;
      name = event_e'(k);
      check(dut_counts[k] == model.counts[k], $sformatf(
            "after the fill phase, counter %s: %0d, expected %0d",
            name.name(),
            dut_counts[k],
            model.counts[k]
            ));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_chl_norm: seed %0d, %0d channels", seed, NUM_CHANNELS);
    model = new(NUM_CHANNELS);
    passed = 0;
    failed = 0;
    cycle = 0;
    received = 0;
    ready_percent = 100;
    spectra_sent = 0;
    states_compared = 0;
    top_var_max = 0;
    zero_var_reached = 1'b0;
    slow_checked = 0;
    slow_worst = 0;
    slow_settled_index = '1;
    tile_kind = TILE_DATA;
    fill_tile_pulses = 0;
    tile_flags = 0;
    tiles_ended = 0;
    fill_tiles_timed = 0;
    fill_tile_worst = 0;
    fill_timing = 1'b0;
    phase_first = 0;
    phase = PHASE_RANDOM;
    foreach (dut_counts[k]) dut_counts[k] = 0;
    foreach (warm_seen[w]) warm_seen[w] = 1'b0;

    // Configuration and tables
    cfg = '0;
    cfg.norm_clip_sq = 8'h40;
    cfg.kurt_low = 8'h18;
    cfg.kurt_high = 8'h60;
    cfg.zero_dm_sq = 8'h40;
    model.clip_sq = longint'(cfg.norm_clip_sq);
    model.kurt_low = longint'(cfg.kurt_low);
    model.kurt_high = longint'(cfg.kurt_high);
    model.zero_dm_sq = longint'(cfg.zero_dm_sq);
    configure(12, 25600, 250);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      channel_mean[c]  = $urandom_range(150, 40);
      channel_sigma[c] = $urandom_range(12, 2);
    end
    channel_mean[RESEED_CHANNEL]  = 60;
    channel_sigma[RESEED_CHANNEL] = 4;
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mask_table[b][g] = '0;
        for (int j = 0; j < 8; j++) begin
          mask_table[b][g][j] = $urandom_range(99, 0) < 4 && g != STEADY_GROUP &&
              8 * g + j != RESEED_CHANNEL;
          model.chmask[b][8*g+j] = mask_table[b][g][j];
        end
      end
    end

    spec.valid = 1'b0;
    spec.beat = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cfg.enable = 1'b1;
    model.enable();
    @(negedge clk);

    // Random channels at the reset step shift, with back-pressure in the second half
    run_phase(PHASE_RANDOM, NUM_SPECTRA);
    for (int w = 1; w <= WARM_FULL; w++) begin
      check(warm_seen[w], $sformatf("no sample written back with warm-up count %0d", w));
    end

    // Fastest step from the largest seed variance, towards both ends of the variance
    configure(1, (64'd1 << 24) - 1, 255);
    reenable();
    run_phase(PHASE_CLAMP, CLAMP_SPECTRA);
    $display("  top channel variance reached %0h, limit %0h", top_var_max, VAR_ACC_TOP - 1);
    check(top_var_max >= VAR_NEAR_TOP && top_var_max < VAR_ACC_TOP, $sformatf(
          "top channel variance %0h, expected at least %0h", top_var_max, VAR_NEAR_TOP));
    check(zero_var_reached, "constant channel variance never reached zero");

    // Slowest step, where a rounded step would leave the mean low
    configure(12, 25600, 250);
    reenable();
    run_phase(PHASE_SLOW, SLOW_SPECTRA);
    $display("  slow channel: %0d means checked, worst %0d from the true mean", slow_checked,
             slow_worst);
    check(slow_checked > 0, "slow channel mean never checked");

    run_fill_phase();

    // Drain and compare
    repeat (2000) @(negedge clk);
    check(model.expected.size() == 0, $sformatf("%0d beats not received", model.expected.size()));
    check(model.states.size() == 0, $sformatf("%0d states not written back", model.states.size()));
    check(model.tile_ends.size() == 0, $sformatf("%0d tile ends not seen", model.tile_ends.size()));
    check(fill_tile_pulses == int'(model.fill_tiles), $sformatf(
          "%0d fill_tile pulses, expected %0d", fill_tile_pulses, model.fill_tiles));
    for (int k = 0; k < NUM_EVENTS; k++) begin
      event_e name;
      name = event_e'(k);
      check(dut_counts[k] == model.counts[k], $sformatf(
            "counter %s: %0d, expected %0d", name.name(), dut_counts[k], model.counts[k]));
      if (model.counts[k] != 0) $display("  counter %s %0d", name.name(), model.counts[k]);
    end
    $display("%0d beats and %0d states compared", received, states_compared);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_chl_norm failed");
    $finish;
  end

endmodule

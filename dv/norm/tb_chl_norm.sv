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

  typedef enum int {
    PHASE_RANDOM,
    PHASE_CLAMP,
    PHASE_SLOW
  } phase_e;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events;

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
      .events(events)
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

    // Drain and compare
    repeat (2000) @(negedge clk);
    check(model.expected.size() == 0, $sformatf("%0d beats not received", model.expected.size()));
    check(model.states.size() == 0, $sformatf("%0d states not written back", model.states.size()));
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

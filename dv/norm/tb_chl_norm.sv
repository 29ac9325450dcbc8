// Normalizer unit testbench

module tb_chl_norm;
  import chl_pkg::*;
  import norm_model_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_SPECTRA = 288;
  localparam int MAX_CYCLES = 200000;
  localparam longint unsigned FIRST_INDEX = 64'h0000_0003_0000_0000;
  localparam int RESEED_CHANNEL = 5;
  localparam int HEAVY_CHANNEL = 7;
  localparam int BIMODAL_CHANNEL = 9;
  localparam int NOISY_CHANNEL = 12;
  localparam int HALF_CHANNEL = 14;
  localparam int RESTART_SPECTRUM = 256;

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

  // Approximately normal power with the channel's mean and sigma
  function automatic int draw(int channel, int spectrum);
    int sum = 0;
    int value;
    for (int i = 0; i < 4; i++) sum += $urandom_range(1000, 0);
    value = channel_mean[channel] + (channel_sigma[channel] * (sum - 2000)) / 577;
    if (channel == RESEED_CHANNEL && spectrum >= 100 && spectrum < 170) value += 150;
    if (channel == HEAVY_CHANNEL && $urandom_range(99, 0) < 4) value += 120;
    if (channel == BIMODAL_CHANNEL) value = channel_mean[channel] + ((spectrum % 2) ? 12 : -12);
    if (channel == NOISY_CHANNEL && $urandom_range(99, 0) < 10) value += 90;
    if (channel >= HALF_CHANNEL && channel < HALF_CHANNEL + 2 &&
        spectrum % 32 < 16 - (channel - HALF_CHANNEL))
      value = 255;
    if ($urandom_range(999, 0) < 3) value = 255;
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return value;
  endfunction

  function automatic spectrum_in make_spectrum(int number);
    spectrum_in spectrum = new();
    bit impulse = $urandom_range(99, 0) < 3;
    spectrum.index = FIRST_INDEX + longint'(number);
    spectrum.restart = number == 0 || number == RESTART_SPECTRUM;
    spectrum.bank = spectrum.index[8];
    spectrum.fill = number == 31 || number == 70 || number == 191 || number == 192 ||
        ($urandom_range(99, 0) < 2 && number % 32 != 0);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      spectrum.present[g] = $urandom_range(99, 0) >= 2;
      spectrum.invalid[g] = $urandom_range(99, 0) < 1;
      for (int j = 0; j < 8; j++) begin
        int value;
        value = draw(8 * g + j, number);
        if (impulse) value = value + 60 > 255 ? 255 : value + 60;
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

  initial begin
    spectrum_in spectrum;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_chl_norm: seed %0d, %0d channels, %0d spectra", seed, NUM_CHANNELS, NUM_SPECTRA);
    model = new(NUM_CHANNELS);
    passed = 0;
    failed = 0;
    cycle = 0;
    received = 0;
    ready_percent = 100;
    foreach (dut_counts[k]) dut_counts[k] = 0;

    // Configuration and tables
    cfg = '0;
    cfg.norm_alpha_shift = 4'd6;
    cfg.norm_clip_sq = 8'h40;
    cfg.sat_level = 8'd250;
    cfg.norm_seed_var = 24'd25600;
    cfg.kurt_low = 8'h18;
    cfg.kurt_high = 8'h60;
    cfg.zero_dm_sq = 8'h40;
    model.alpha = int'(cfg.norm_alpha_shift);
    model.clip_sq = longint'(cfg.norm_clip_sq);
    model.sat_level = longint'(cfg.sat_level);
    model.seed_var = longint'(cfg.norm_seed_var);
    model.kurt_low = longint'(cfg.kurt_low);
    model.kurt_high = longint'(cfg.kurt_high);
    model.zero_dm_sq = longint'(cfg.zero_dm_sq);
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
          mask_table[b][g][j] = $urandom_range(99, 0) < 4;
          model.chmask[b][8*g+j] = mask_table[b][g][j];
        end
      end
    end
    mask_table[0][RESEED_CHANNEL/8][RESEED_CHANNEL%8] = 1'b0;
    model.chmask[0][RESEED_CHANNEL] = 1'b0;
    mask_table[1][RESEED_CHANNEL/8][RESEED_CHANNEL%8] = 1'b0;
    model.chmask[1][RESEED_CHANNEL] = 1'b0;

    spec.valid = 1'b0;
    spec.beat = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cfg.enable = 1'b1;
    model.enable();
    @(negedge clk);

    // Spectra back to back, then with back-pressure
    for (int number = 0; number < NUM_SPECTRA; number++) begin
      if (number == NUM_SPECTRA / 2) begin
        $display("[%0d] %0d spectra sent, back-pressure on", cycle, number);
        ready_percent = 60;
      end else if (number % 64 == 0) begin
        $display("[%0d] %0d spectra sent", cycle, number);
      end
      if (number == RESTART_SPECTRUM) begin
        $display("[%0d] disable and enable again", cycle);
        while (model.expected.size() != 0) @(negedge clk);
        cfg.enable = 1'b0;
        repeat (4) @(negedge clk);
        cfg.enable = 1'b1;
        model.enable();
      end
      spectrum = make_spectrum(number);
      model.process(spectrum);
      send(spectrum);
    end

    // Drain and compare
    repeat (2000) @(negedge clk);
    check(model.expected.size() == 0, $sformatf("%0d beats not received", model.expected.size()));
    for (int k = 0; k < NUM_EVENTS; k++) begin
      event_e name;
      name = event_e'(k);
      check(dut_counts[k] == model.counts[k], $sformatf(
            "counter %s: %0d, expected %0d", name.name(), dut_counts[k], model.counts[k]));
      if (model.counts[k] != 0) $display("  counter %s %0d", name.name(), model.counts[k]);
    end
    $display("%0d beats compared", received);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_chl_norm failed");
    $finish;
  end

endmodule

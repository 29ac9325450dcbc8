// Boxcar search testbench

module tb_chl_bxs #(
    parameter int NUM_COARSE = 8
);
  import chl_pkg::*;

  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam int NUM_BLOCKS = 8;
  localparam int RESTART_BLOCK = 6;
  localparam int SAMPLES = NUM_BLOCKS * BLOCK_SPECTRA;
  localparam longint WATCHDOG_CYCLES = 3_000_000 * longint'(NUM_COARSE) / 8;
  localparam int WRITE_WAIT_CYCLES = 400;
  localparam int MAX_X = (1 << (S2_SUM_W - 1)) - 1;
  localparam int RULE_BLOCK = 2;
  localparam int RULE_TRIALS = 7;
  localparam int RULE_FIRST_DM = 40;
  localparam int OUTLIER = 1000;
  localparam int MEAN_TRIALS = 10;
  localparam int MEAN_FIRST_DM = 50;
  localparam int ANY = -(1 << 30);
  localparam int MEAN_MU_W = 27;
  localparam int MEAN_SIGMA_W = 26;
  localparam int SPAN_TRIALS = 7;
  localparam int SPAN_FIRST_DM = 60;
  localparam int SPAN_AMPLITUDE = 50;
  localparam int SPAN_STEP = 40;
  localparam int SPAN_SIGMA = 12800;
  localparam int SPAN_HELD = 3200;

  // Runs of the test, each with its own blocks and span schedule
  typedef enum int {
    RUN_MAIN,
    RUN_RESET,
    RUN_TIMED,
    RUN_LAST
  } run_e;

  `include "bxs_model.svh"

  // One pass of a block as stage 2 sends it, lead-in first in a tier pass
  class bxs_pass;
    int tier;
    int block;
    longint index;
    bit bank;
    bit fault;
    bit flush;
    bit enabled[NUM_TIERS];
    int trials;
    int samples;
    int value[][];
    bit flag[][];
    int sweep[];
    bit veto;
    int records_through;
    int states_through;
    longint first_cycle;
    longint last_cycle;
  endclass

  bxs_pass passes[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;

  chl_dd_if dd ();
  chl_hit_if hit ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + WIDTH_CODE_W),
      .DATA_W(THRESH_W)
  ) thresh_rd ();

  logic block_start;
  logic block_bank;
  logic [NUM_EVENTS-1:0] events;
  logic span_set = 1'b0;
  logic [TIER_W-1:0] span_tier = '0;
  logic [INDEX_W-1:0] span_index = '0;
  logic [NUM_TIERS-1:0] tier_hits;
  logic [NUM_TIERS-1:0] tier_passes;

  chl_bxs #(
      .NUM_COARSE(NUM_COARSE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .dd_in(dd),
      .hit_out(hit),
      .thresh_rd(thresh_rd),
      .span_set(span_set),
      .span_tier(span_tier),
      .span_index(span_index),
      .tier_hits(tier_hits),
      .tier_passes(tier_passes),
      .block_start(block_start),
      .block_bank(block_bank),
      .events(events)
  );

  always #8 clk = !clk;

  // Seeded generator
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int draw(int low, int high);
    longint unsigned value = next_random();
    return low + int'(value[63:32] % longint'(high - low + 1));
  endfunction

  // Approximately normal deviate with unit sigma in 1/65536
  function automatic longint gaussian();
    longint sum = 0;
    for (int i = 0; i < 12; i++) sum += longint'(draw(0, 65535));
    return sum - 12 * 32768;
  endfunction

  // Results
  longint cycle = 0;
  `include "chl_tb_results.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      stop_at_watchdog();
    end
  end

  // Stimulus
  int value[NUM_BLOCKS][][];
  bit flag[NUM_BLOCKS][][];
  int sweep[NUM_BLOCKS][];
  int series[NUM_DMS][SAMPLES];
  bit series_flag[NUM_DMS][SAMPLES];
  longint block_index[NUM_BLOCKS];
  bit block_bank_of[NUM_BLOCKS];
  bit block_fault[NUM_BLOCKS];
  bit block_flush[NUM_BLOCKS];
  logic [THRESH_W-1:0] threshold_table[2][NUM_WIDTHS];
  logic [THRESH_W-1:0] tier_table[2][NUM_TIERS][NUM_WIDTHS];

  // Outliers below and above the clip, flagged samples and the expected clip of the next block in
  // the trials that test the noise-step rule
  typedef struct {
    string name;
    int low;
    int high;
    int flagged;
    bit contiguous;
    bit clip_off;
  } rule_case_t;

  // Alternating samples of +-50 give mu 0 and sigma 50, so the clip passes |x| <= 150. Of 256
  // unflagged samples more than 26 must lie outside the clip, of 200 more than 20.
  rule_case_t rule_cases[RULE_TRIALS] = '{
      '{"one-sided dip", 60, 0, 0, 1, 1},
      '{"two-sided step", 30, 30, 0, 0, 1},
      '{"outliers at the share", 13, 13, 0, 0, 0},
      '{"outliers one above the share", 14, 13, 0, 0, 1},
      '{"one side one above the share", 27, 0, 0, 1, 1},
      '{"outliers above the share with flags", 11, 10, 56, 0, 1},
      '{"outliers at the share with flags", 10, 10, 56, 0, 0}
  };
  // Trials for the limit on the mean. Every block alternates amplitude + high and -amplitude + low,
  // so its mean is 128 (high + low) and its sigma 128 (2 amplitude + high - low) in Q.8. The
  // expected mean and sigma written after each block keep the mean within the range from zero to
  // the mean in use, widened by a quarter of sigma in use (ANY is not checked). Block 6 restarts
  // the stream. The sweep of these trials is zero, so no span reaches them.
  typedef struct {
    string name;
    int amplitude[NUM_BLOCKS];
    int high[NUM_BLOCKS];
    int low[NUM_BLOCKS];
    bit flagged[NUM_BLOCKS];
    int mu[NUM_BLOCKS];
    int sigma[NUM_BLOCKS];
  } mean_case_t;

  mean_case_t mean_cases[MEAN_TRIALS] = '{
      '{
          "one-sigma dip limited to a quarter",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{0, 0, -50, 0, 0, 0, 0, 0},
          '{0, 0, -50, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, -3200, 0, 0, 0, 0, ANY},
          '{12800, 12800, 12800, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "noise step followed in one block",
          '{50, 50, 120, 120, 120, 120, 120, 120},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, ANY, ANY, ANY, ANY},
          '{12800, 12800, 30720, 30720, ANY, ANY, ANY, ANY}
      },
      '{
          "mean step followed over two blocks",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{0, 0, 20, 20, 20, 20, 20, 20},
          '{0, 0, 20, 20, 20, 20, 20, 20},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 3200, 5120, ANY, ANY, ANY, ANY},
          '{12800, 12800, 12800, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "step up equal to the limit",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{0, 0, 13, 0, 0, 0, 0, 0},
          '{0, 0, 12, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 3200, 0, ANY, ANY, ANY, ANY},
          '{12800, 12800, 12928, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "step down one past the limit",
          '{49, 49, 49, 49, 49, 49, 49, 49},
          '{0, 0, -12, 0, 0, 0, 0, 0},
          '{0, 0, -13, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, -3136, 0, ANY, ANY, ANY, ANY},
          '{12544, 12544, 12672, 12544, ANY, ANY, ANY, ANY}
      },
      '{
          "step down equal to the limit",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{0, 0, -12, 0, 0, 0, 0, 0},
          '{0, 0, -13, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, -3200, 0, ANY, ANY, ANY, ANY},
          '{12800, 12800, 12928, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "first valid block taken whole",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{100, 100, 100, 100, 100, 100, 100, 100},
          '{100, 100, 100, 100, 100, 100, 100, 100},
          '{1, 1, 0, 0, 0, 0, 0, 0},
          '{0, 0, 25600, 25600, ANY, ANY, ANY, ANY},
          '{0, 0, 12800, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "return to zero taken whole",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{100, 0, 0, 0, 0, 0, 0, 0},
          '{100, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{25600, 0, 0, 0, ANY, ANY, ANY, ANY},
          '{12800, 12800, 12800, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "step past zero limited",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{50, -20, 0, 0, 0, 0, 0, 0},
          '{50, -20, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{12800, -3200, 0, 0, ANY, ANY, ANY, ANY},
          '{12800, 12800, 12800, 12800, ANY, ANY, ANY, ANY}
      },
      '{
          "block after a restart taken whole",
          '{50, 50, 50, 50, 50, 50, 50, 50},
          '{0, 0, 0, 0, 0, 0, 100, 100},
          '{0, 0, 0, 0, 0, 0, 100, 100},
          '{0, 0, 0, 0, 0, 0, 0, 0},
          '{0, 0, 0, 0, ANY, ANY, 25600, ANY},
          '{12800, 12800, 12800, 12800, ANY, ANY, 12800, ANY}
      }
  };
  // Trials for the unheld mean after a storm veto. Every block alternates offset +-50 with an
  // offset of +40 in odd blocks and -40 in even ones, so its mean is +-10240 and its sigma 12800.
  // A held mean stops at +-3200, a quarter sigma past zero. The sweep of each trial is fixed, and
  // the masks give, for each run, the blocks whose next mean is taken unheld under that run's
  // span schedule.
  typedef struct {
    int sweep;
    logic [NUM_BLOCKS-1:0] unheld[4];
  } span_case_t;

  span_case_t span_cases[SPAN_TRIALS] = '{
      '{0, '{8'h00, 8'h00, 8'h00, 8'h00}},
      '{1, '{8'h0A, 8'h02, 8'h10, 8'h00}},
      '{256, '{8'h0A, 8'h02, 8'h10, 8'h00}},
      '{257, '{8'h1E, 8'h02, 8'h30, 8'h00}},
      '{512, '{8'h1E, 8'h02, 8'h30, 8'h00}},
      '{513, '{8'h3E, 8'h02, 8'h30, 8'h00}},
      '{1025, '{8'h3E, 8'h02, 8'h30, 8'h00}}
  };

  // Blocks after which the span is set, as if clustering had released them as storm vetoes
  logic [NUM_BLOCKS-1:0] span_schedule[4] = '{8'h25, 8'h01, 8'h28, 8'h00};
  run_e run;
  int span_writes[SPAN_TRIALS];
  int span_checked = 0;
  int records_through[NUM_BLOCKS];
  int states_through[NUM_BLOCKS];
  bit span_pulses = 0;
  int gap_pct;
  int ready_pct;

  function automatic int mean_expected_checks();
    int count = 0;
    foreach (mean_cases[c]) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (mean_cases[c].mu[b] != ANY) count++;
        if (mean_cases[c].sigma[b] != ANY) count++;
      end
    end
    return count;
  endfunction

  function automatic int clamp_x(longint v);
    if (v > MAX_X) return MAX_X;
    if (v < -MAX_X - 1) return -MAX_X - 1;
    return int'(v);
  endfunction

  task automatic build_stimulus();
    for (int d = 0; d < NUM_DMS; d++) begin
      longint mean = draw(-300, 300);
      longint sigma = draw(20, 800);
      for (int i = 0; i < SAMPLES; i++) begin
        longint level = sigma;
        // Step the noise up in a group of trials
        if (d >= 20 && d < 30 && i >= 3 * BLOCK_SPECTRA) level = 5 * sigma;
        series[d][i] = clamp_x(mean + (gaussian() * level) / 65536);
        series_flag[d][i] = 0;
      end

      // Pulses of every width, some across block boundaries
      for (int p = 0; p < 4; p++) begin
        int width = draw(1, 64);
        int start = draw(0, SAMPLES - width);
        longint snr = draw(5, 40);
        if (p == 0) start = draw(1, NUM_BLOCKS - 1) * BLOCK_SPECTRA - draw(1, width);
        if (start < 0) start = 0;
        for (int i = start; i < start + width && i < SAMPLES; i++) begin
          series[d][i] =
              clamp_x(series[d][i] + (snr * sigma * 4) / (4 * longint'($sqrt(real'(width)) + 0.5)));
        end
      end

      // Bright pulses that the clip must take out
      if (d % 3 == 0) begin
        for (int p = 0; p < 3; p++) begin
          int start = draw(0, SAMPLES - 8);
          int width = draw(1, 8);
          for (int i = start; i < start + width; i++)
          series[d][i] = clamp_x(series[d][i] + 60 * sigma);
        end
      end

      // Short runs of flagged samples
      if (d % 4 == 1) begin
        for (int r = 0; r < 12; r++) begin
          int start = draw(0, SAMPLES - 16);
          int length = draw(1, 12);
          for (int i = start; i < start + length; i++) begin
            series_flag[d][i] = 1;
            series[d][i] = 0;
          end
        end
      end
    end

    // Special trials
    for (int i = 0; i < SAMPLES; i++) begin
      series[5][i] = 0;
      if (i < 2 * BLOCK_SPECTRA) begin
        series_flag[6][i] = 1;
        series[6][i] = 0;
      end
      if (i % BLOCK_SPECTRA >= 40) begin
        series_flag[7][i] = 1;
        series[7][i] = 0;
      end
      if (i % 97 == 0) series[8][i] = MAX_X;
      if (i % 89 == 0) series[9][i] = -MAX_X - 1;
    end
    for (int i = 2 * BLOCK_SPECTRA; i < 2 * BLOCK_SPECTRA + 4; i++) series[10][i] = MAX_X;

    // Zero-mean trial with width ties and samples on the clip edge in blocks 2 and 4
    for (int i = 0; i < SAMPLES; i++) begin
      series[11][i] = i % 2 == 0 ? 50 : -50;
      series_flag[11][i] = 0;
    end
    for (int b = 2; b <= 4; b += 2) begin
      for (int p = 0; p < 6; p++) begin
        int t0 = b * BLOCK_SPECTRA + 20 + 36 * p;
        series[11][t0-3] = 0;
        series[11][t0-2] = 1000 + 2 * p;
        series[11][t0-1] = 0;
        series[11][t0] = 1000 + 2 * p;
        series[11][t0+10] = 150;
        series[11][t0+11] = -150;
      end
    end

    // Trials for the noise-step rule, outliers placed from sample 60 of the rule block
    for (int c = 0; c < RULE_TRIALS; c++) begin
      int d = RULE_FIRST_DM + c;
      int low_left = rule_cases[c].low;
      int high_left = rule_cases[c].high;
      for (int i = 0; i < SAMPLES; i++) begin
        series[d][i] = i % 2 == 0 ? 50 : -50;
        series_flag[d][i] = 0;
      end
      for (int i = 0; i < rule_cases[c].flagged; i++) begin
        series_flag[d][RULE_BLOCK*BLOCK_SPECTRA+i] = 1;
        series[d][RULE_BLOCK*BLOCK_SPECTRA+i] = 0;
      end
      for (int t = 60; low_left > 0 || high_left > 0; t++) begin
        int i = RULE_BLOCK * BLOCK_SPECTRA + t;
        if (low_left > 0 && (rule_cases[c].contiguous || t % 2 == 0 || high_left == 0)) begin
          series[d][i] = -OUTLIER;
          low_left--;
        end else begin
          series[d][i] = OUTLIER;
          high_left--;
        end
      end
    end

    // Trials for the limit on the mean
    for (int c = 0; c < MEAN_TRIALS; c++) begin
      int d = MEAN_FIRST_DM + c;
      for (int i = 0; i < SAMPLES; i++) begin
        int b = i / BLOCK_SPECTRA;
        series_flag[d][i] = mean_cases[c].flagged[b];
        if (series_flag[d][i]) series[d][i] = 0;
        else if (i % 2 == 0) series[d][i] = mean_cases[c].amplitude[b] + mean_cases[c].high[b];
        else series[d][i] = -mean_cases[c].amplitude[b] + mean_cases[c].low[b];
      end
    end

    // Trials for the unheld mean after a storm veto
    for (int c = 0; c < SPAN_TRIALS; c++) begin
      int d = SPAN_FIRST_DM + c;
      for (int i = 0; i < SAMPLES; i++) begin
        int offset = (i / BLOCK_SPECTRA) % 2 == 1 ? SPAN_STEP : -SPAN_STEP;
        series_flag[d][i] = 0;
        series[d][i] = offset + (i % 2 == 0 ? SPAN_AMPLITUDE : -SPAN_AMPLITUDE);
      end
    end

    // Exactly the minimum count of unflagged samples in the first block
    for (int i = 0; i < SAMPLES; i++) begin
      series_flag[13][i] = i % BLOCK_SPECTRA >= 128;
      if (series_flag[13][i]) series[13][i] = 0;
    end

    // Blocks, banks, a flushed switch block and a restart before the last block
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      block_index[b] = 64'h0000_0123_4567_0000 + longint'(b) * BLOCK_SPECTRA;
      if (b >= RESTART_BLOCK) block_index[b] += BLOCK_SPECTRA;
      block_bank_of[b] = b % 3 == 2;
      block_fault[b] = b == 4;
      block_flush[b] = b == 3;
      value[b] = new[NUM_DMS];
      flag[b] = new[NUM_DMS];
      sweep[b] = new[NUM_DMS];
      for (int d = 0; d < NUM_DMS; d++) begin
        // Draw a new sweep for every trial in some blocks, over the whole field
        if (b == 0 || draw(0, 3) == 0) sweep[b][d] = d == 0 ? 0 : draw(1, (1 << SWEEP_W) - 1);
        else sweep[b][d] = sweep[b-1][d];
        if (d == NUM_DMS - 1) sweep[b][d] = (1 << SWEEP_W) - 1;
        if (d >= RULE_FIRST_DM && d < RULE_FIRST_DM + RULE_TRIALS) sweep[b][d] = 0;
        if (d >= MEAN_FIRST_DM && d < MEAN_FIRST_DM + MEAN_TRIALS) sweep[b][d] = 0;
        if (d >= SPAN_FIRST_DM && d < SPAN_FIRST_DM + SPAN_TRIALS)
          sweep[b][d] = span_cases[d-SPAN_FIRST_DM].sweep;
        value[b][d] = new[BLOCK_SPECTRA];
        flag[b][d]  = new[BLOCK_SPECTRA];
        for (int t = 0; t < BLOCK_SPECTRA; t++) begin
          value[b][d][t] = series[d][b*BLOCK_SPECTRA+t];
          flag[b][d][t]  = series_flag[d][b*BLOCK_SPECTRA+t];
        end
      end
    end
    for (int k = 0; k < NUM_WIDTHS; k++) begin
      threshold_table[0][k] = 16'h0600;
      threshold_table[1][k] = THRESH_W'(draw(16'h0500, 16'h0800));
    end
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NUM_TIERS; t++) begin
        for (int k = 0; k < NUM_WIDTHS; k++)
        tier_table[b][t][k] = THRESH_W'(draw(16'h0480, 16'h0900));
      end
    end
  endtask

  // Threshold table, data two cycles after the request
  logic [THRESH_W-1:0] table_stage;

  always @(posedge clk) begin
    if (thresh_rd.en) begin
      if (thresh_rd.addr[WIDTH_CODE_W+:TIER_W] == '0) begin
        table_stage <= threshold_table[thresh_rd.bank][thresh_rd.addr[WIDTH_CODE_W-1:0]];
      end else begin
        table_stage <= tier_table[thresh_rd.bank][thresh_rd.addr[WIDTH_CODE_W+:TIER_W]-1]
            [thresh_rd.addr[WIDTH_CODE_W-1:0]];
      end
    end
    thresh_rd.data <= table_stage;
  end

  // Drive the samples
  bit abort_drive = 0;
  bit driving = 0;
  bit meet_writes = 0;

  // Statistics write due in the next cycle
  function automatic bit write_due();
    return u_dut.u_fin.pop && dd.ready;
  endfunction

  // Hold a trial's first sample until a statistics write is due in the next cycle, so that the
  // write meets the prefetch that the sample starts. Return at the falling edge that places the
  // sample, or after the rising edge when the wait runs out.
  task automatic hold_for_write(output bit placed);
    int waited = 0;
    dd.valid <= 1'b0;
    @(negedge clk);
    while (!write_due() && waited < WRITE_WAIT_CYCLES && !abort_drive) begin
      @(negedge clk);
      waited++;
    end
    placed = write_due() && !abort_drive;
    if (!placed) @(posedge clk);
  endtask

  task automatic drive(input int first, input int blocks);
    driving = 1;
    for (int b = first; b < first + blocks; b++) begin
      $display("[%0d] block %0d at index 0x%0h, bank %0d, flush %0d", cycle, b, block_index[b],
               block_bank_of[b], block_flush[b]);
      for (int d = 0; d < NUM_DMS; d++) begin
        for (int t = 0; t < BLOCK_SPECTRA; t++) begin
          bit placed = 0;
          if (meet_writes && t == 0 && d % 4 == 1) begin
            hold_for_write(placed);
          end else begin
            while (draw(
                0, 99
            ) < gap_pct) begin
              dd.valid <= 1'b0;
              @(posedge clk);
            end
          end
          dd.valid <= 1'b1;
          dd.sample.dm <= DM_W'(d);
          dd.sample.sweep <= SWEEP_W'(sweep[b][d]);
          dd.sample.time_offset <= BLOCK_W'(t);
          dd.sample.value <= S2_SUM_W'(value[b][d][t]);
          dd.sample.flag <= flag[b][d][t];
          dd.sample.dm_first <= t == 0;
          dd.sample.dm_last <= t == BLOCK_SPECTRA - 1;
          dd.sample.block_last <= t == BLOCK_SPECTRA - 1 && d == NUM_DMS - 1;
          dd.sample.block_index <= block_index[b];
          dd.sample.bank <= block_bank_of[b];
          dd.sample.fault <= block_fault[b];
          dd.sample.flush <= block_flush[b];
          if (!placed) begin
            @(negedge clk);
            while (!dd.ready && !abort_drive) @(negedge clk);
          end
          if (abort_drive) begin
            dd.valid <= 1'b0;
            driving = 0;
            return;
          end
          @(posedge clk);
        end
      end
      if (span_pulses && span_schedule[run][b]) pulse_span(b);
    end
    dd.valid <= 1'b0;
    driving = 0;
  endtask

  // Compare the hit stream
  bxs_model model = new(NUM_DMS);
  int expected_records = 0;
  int expected_states = 0;
  int record_index = 0;
  int state_index = 0;
  int block_starts = 0;
  int hit_events = 0;
  int block_events = 0;
  bit checking = 1;
  bit tier_run = 0;
  int tier_hit_events[NUM_TIERS];
  int tier_pass_events[NUM_TIERS];
  int first_block = 0;
  bit ready_bursts = 0;
  int rule_writes[RULE_TRIALS];
  int rule_checked = 0;
  int mean_writes[MEAN_TRIALS];
  int mean_checked = 0;
  int ready_hold = 0;

  // Set the span once the block's last record and statistics are out, as clustering would
  // after releasing the block, and before the next block starts
  task automatic pulse_span(input int b);
    dd.valid <= 1'b0;
    wait (record_index >= records_through[b] && state_index >= states_through[b]);
    @(posedge clk);
    span_set   <= 1'b1;
    span_index <= block_index[b];
    @(posedge clk);
    span_set   <= 1'b0;
    span_index <= '0;
    $display("[%0d] span set after block %0d", cycle, b);
  endtask

  // Hold the hit stream off for a while in some trials, as their tail samples arrive
  always @(posedge clk) begin
    if (rst_n) begin
      if (ready_hold > 0) begin
        hit.ready <= 1'b0;
        ready_hold--;
      end else begin
        hit.ready <= draw(0, 99) < ready_pct;
        if (ready_bursts && dd.valid && dd.sample.time_offset == 8'd190 && draw(0, 3) == 0) begin
          ready_hold = draw(50, 600);
        end
      end
    end
  end

  // Count the meetings on the prefetch RAMs
  int held_fetches = 0;
  int close_tail_turns = 0;
  int tail_stalls = 0;
  longint last_tail_write = -100;

  always @(posedge clk) begin
    if (rst_n) begin
      // The fetch count is zero only while a prefetch waits to start
      if (u_dut.u_prep.state_wr_en && u_dut.u_prep.fetch_count == '0) held_fetches++;
      if (u_dut.u_prep.tail_rd_en && cycle - last_tail_write == 1) close_tail_turns++;
      if (u_dut.u_prep.tail_wr_en) last_tail_write = cycle;
      if (dd.valid && !dd.ready && dd.sample.time_offset >= 8'(BLOCK_SPECTRA - MAX_WIDTH))
        tail_stalls++;
    end
  end

  always @(posedge clk) begin
    hit_t expected;
    if (rst_n && checking && hit.valid && hit.ready) begin
      if (record_index < model.records.size()) begin
        expected = model.records[record_index];
        check(hit.hit == expected, $sformatf(
              "record %0d: got kind %0d dm %0d sweep %0d t %0d code %0d snr %0d index 0x%0h fault %0d flush %0d, expected kind %0d dm %0d sweep %0d t %0d code %0d snr %0d index 0x%0h fault %0d flush %0d",
              record_index,
              hit.hit.kind,
              hit.hit.dm,
              hit.hit.sweep,
              hit.hit.time_offset,
              hit.hit.width_code,
              hit.hit.snr,
              hit.hit.block_index,
              hit.hit.fault,
              hit.hit.flush,
              expected.kind,
              expected.dm,
              expected.sweep,
              expected.time_offset,
              expected.width_code,
              expected.snr,
              expected.block_index,
              expected.fault,
              expected.flush
              ));
        if (expected.kind == HIT_BLOCK_END)
          $display("[%0d] block end %0d seen", cycle, block_events);
      end else begin
        check(0, "record beyond the expected stream");
      end
      record_index++;
    end
    if (rst_n && checking && u_dut.state_wr_en) begin
      if (state_index < model.state_dm.size()) begin
        check(
            longint'(u_dut.state_wr_addr) == model.state_dm[state_index] &&
              longint'(u_dut.state_wr_data) == model.state_word[state_index],
            $sformatf(
            "statistics %0d: got dm %0d word 0x%0h, expected dm %0d word 0x%0h",
            state_index,
            u_dut.state_wr_addr,
            u_dut.state_wr_data,
            model.state_dm[state_index],
            model.state_word[state_index]
            ));
      end else begin
        check(0, "statistics write beyond the expected stream");
      end
      state_index++;
    end
    if (rst_n && checking && !tier_run && u_dut.state_wr_en) begin
      int d;
      d = int'(u_dut.state_wr_addr);
      if (d >= RULE_FIRST_DM && d < RULE_FIRST_DM + RULE_TRIALS) begin
        // Check only runs that search the block before with valid statistics
        if (first_block == 0 && rule_writes[d-RULE_FIRST_DM] == RULE_BLOCK) begin
          rule_case_t rule;
          rule = rule_cases[d-RULE_FIRST_DM];
          check(u_dut.state_wr_data[$bits(u_dut.state_wr_data)-1] == rule.clip_off, $sformatf(
                "%s (%0d below, %0d above, %0d flagged): clip off %0d, expected %0d",
                rule.name,
                rule.low,
                rule.high,
                rule.flagged,
                u_dut.state_wr_data[$bits(
                    u_dut.state_wr_data
                )-1],
                rule.clip_off
                ));
          rule_checked++;
        end
        rule_writes[d-RULE_FIRST_DM]++;
      end
      if (d >= MEAN_FIRST_DM && d < MEAN_FIRST_DM + MEAN_TRIALS && first_block == 0 &&
          mean_writes[d-MEAN_FIRST_DM] < NUM_BLOCKS) begin
        mean_case_t mean_case;
        int b;
        longint mu;
        longint sigma;
        mean_case = mean_cases[d-MEAN_FIRST_DM];
        b = mean_writes[d-MEAN_FIRST_DM];
        mu = longint'(signed'(u_dut.state_wr_data[MEAN_MU_W-1:0]));
        sigma = longint'(u_dut.state_wr_data[MEAN_MU_W+:MEAN_SIGMA_W]);
        if (mean_case.mu[b] != ANY) begin
          check(mu == mean_case.mu[b], $sformatf(
                "%s: mean after block %0d is %0d, expected %0d",
                mean_case.name,
                b,
                mu,
                mean_case.mu[b]
                ));
          mean_checked++;
        end
        if (mean_case.sigma[b] != ANY) begin
          check(sigma == mean_case.sigma[b], $sformatf(
                "%s: sigma after block %0d is %0d, expected %0d",
                mean_case.name,
                b,
                sigma,
                mean_case.sigma[b]
                ));
          mean_checked++;
        end
        mean_writes[d-MEAN_FIRST_DM]++;
      end
    end
    if (rst_n && checking && !tier_run && u_dut.state_wr_en) begin
      int d;
      d = int'(u_dut.state_wr_addr);
      if (d >= SPAN_FIRST_DM && d < SPAN_FIRST_DM + SPAN_TRIALS) begin
        span_case_t span_case;
        int b;
        longint mu;
        longint sigma;
        longint expected_mu;
        span_case = span_cases[d-SPAN_FIRST_DM];
        b = first_block + span_writes[d-SPAN_FIRST_DM];
        mu = longint'(signed'(u_dut.state_wr_data[MEAN_MU_W-1:0]));
        sigma = longint'(u_dut.state_wr_data[MEAN_MU_W+:MEAN_SIGMA_W]);
        expected_mu = b % 2 == 1 ? SPAN_HELD : -SPAN_HELD;
        if (b == first_block || b == RESTART_BLOCK || span_case.unheld[run][b])
          expected_mu = 256 * (b % 2 == 1 ? SPAN_STEP : -SPAN_STEP);
        check(mu == expected_mu && sigma == SPAN_SIGMA, $sformatf(
              "%s run, trial with sweep %0d: mean after block %0d is %0d sigma %0d, expected %0d sigma %0d",
              run.name(),
              span_case.sweep,
              b,
              mu,
              sigma,
              expected_mu,
              SPAN_SIGMA
              ));
        span_checked++;
        span_writes[d-SPAN_FIRST_DM]++;
      end
    end
    if (rst_n && checking && !tier_run && block_start) begin
      check(block_bank == block_bank_of[first_block+block_starts], $sformatf(
            "bank of block %0d", first_block + block_starts));
      block_starts++;
    end
    // Note the first and last accepted sample of each pass
    if (rst_n && checking && tier_run && block_start) begin
      if (block_starts < passes.size()) begin
        check(block_bank == passes[block_starts].bank, $sformatf("bank of pass %0d", block_starts));
        passes[block_starts].first_cycle = cycle;
      end
      block_starts++;
    end
    if (rst_n && checking && tier_run && dd.valid && dd.ready && dd.sample.block_last &&
        block_starts > 0 && block_starts <= passes.size()) begin
      passes[block_starts-1].last_cycle = cycle;
    end
    for (int k = 0; k < NUM_TIERS; k++) begin
      if (rst_n && checking && tier_hits[k]) tier_hit_events[k]++;
      if (rst_n && checking && tier_passes[k]) tier_pass_events[k]++;
    end
    if (rst_n && checking && events[EV_HITS]) hit_events++;
    if (rst_n && checking && events[EV_BLOCKS]) block_events++;
  end

  // Expected output for the first blocks
  task automatic run_model(input int first, input int blocks);
    int threshold[NUM_WIDTHS];
    model = new(NUM_DMS);
    model.min_count = cfg.bxs_min_count;
    model.clip = cfg.bxs_clip;
    model.out_frac = cfg.bxs_out_frac;
    first_block = first;
    for (int b = first; b < first + blocks; b++) begin
      for (int k = 0; k < NUM_WIDTHS; k++) threshold[k] = threshold_table[block_bank_of[b]][k];
      model.run_block(block_index[b], block_fault[b], block_flush[b], threshold, value[b], flag[b],
                      sweep[b]);
      records_through[b] = model.records.size();
      states_through[b]  = model.state_dm.size();
      if (span_schedule[run][b]) model.set_span(block_index[b]);
    end
    expected_records = model.records.size();
    expected_states  = model.state_dm.size();
    $display(
        "Model: %0d records, %0d hits, %0d saturated, %0d outliers, %0d valid DM blocks, %0d hits in the flushed block",
        model.records.size(), model.hits, model.saturated, model.outliers, model.valid_blocks,
        model.flush_hits);
    $display("Model: %0d means taken unheld in a span, %0d held outside it", model.span_unheld,
             model.span_outside_held);
  endtask

  // Span checks that a run must make: one per block of every span trial
  function automatic int span_expected_checks(input int blocks);
    return blocks * SPAN_TRIALS;
  endfunction

  // Hits of the flushed block when it is searched without the flush
  function automatic int unflushed_hits();
    bxs_model plain = new(NUM_DMS);
    int threshold[NUM_WIDTHS];
    int count = 0;
    plain.min_count = cfg.bxs_min_count;
    plain.clip = cfg.bxs_clip;
    plain.out_frac = cfg.bxs_out_frac;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int k = 0; k < NUM_WIDTHS; k++) threshold[k] = threshold_table[block_bank_of[b]][k];
      plain.run_block(block_index[b], block_fault[b], 1'b0, threshold, value[b], flag[b], sweep[b]);
      if (span_schedule[RUN_MAIN][b]) plain.set_span(block_index[b]);
    end
    foreach (plain.records[i]) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (block_flush[b] && plain.records[i].kind == HIT_HIT &&
            plain.records[i].block_index == block_index[b])
          count++;
      end
    end
    $display("Model: %0d hits in the flushed block without the flush", count);
    return count;
  endfunction

  task automatic clear_counts();
    foreach (rule_writes[c]) rule_writes[c] = 0;
    foreach (mean_writes[c]) mean_writes[c] = 0;
    foreach (span_writes[c]) span_writes[c] = 0;
    span_checked = 0;
    record_index = 0;
    state_index  = 0;
    block_starts = 0;
    hit_events   = 0;
    block_events = 0;
    foreach (tier_hit_events[k]) tier_hit_events[k] = 0;
    foreach (tier_pass_events[k]) tier_pass_events[k] = 0;
  endtask

  // Reset between phases, with nothing in flight
  task automatic restart_quietly();
    checking = 0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Wait for the last record, then check the totals
  task automatic settle(input int blocks);
    wait (record_index >= expected_records && state_index >= expected_states);
    repeat (100) @(posedge clk);
    check(record_index == expected_records, $sformatf(
          "record count %0d, expected %0d", record_index, expected_records));
    check(state_index == expected_states, "statistics count");
    check(hit_events == model.hits, $sformatf("hit events %0d, expected %0d", hit_events, model.hits
          ));
    check(block_events == blocks, "block events");
    check(block_starts == blocks, "block starts");
  endtask

  `include "bxs_tier_test.svh"

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    repeat (4) void'(next_random());

    cfg = '0;
    cfg.bxs_min_count = 9'd128;
    cfg.bxs_clip = 8'h30;
    cfg.bxs_out_frac = 8'h1A;
    dd.valid = 1'b0;
    dd.sample = '0;
    hit.ready = 1'b0;
    gap_pct = draw(0, 30);
    ready_pct = draw(20, 100);

    $display(
        "Boxcar search test, seed %0d, %0d DM trials, %0d blocks, %0d%% input gaps, %0d%% output ready",
        seed, NUM_DMS, NUM_BLOCKS, gap_pct, ready_pct);
    build_stimulus();

    run = RUN_MAIN;
    run_model(0, NUM_BLOCKS);

    // Check the stimulus reaches the cases it is meant to
    check(model.hits > 200, "stimulus raises hits");
    check(model.saturated > 0, "stimulus saturates an S/N");
    check(model.outliers > 0, "stimulus clips samples");
    check(model.limited_up > 0, "stimulus limits a rise of the mean");
    check(model.limited_down > 0, "stimulus limits a fall of the mean");
    check(model.flush_hits > 0, "statistics stay in use at the flushed block");
    check(unflushed_hits() > model.flush_hits, "the flush removes hits across the block start");
    check(model.span_unheld > 0, "stimulus takes a mean unheld in a span");
    check(model.span_outside_held > 0, "stimulus holds a mean outside a valid span");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    span_pulses = 1;
    drive(0, NUM_BLOCKS);
    $display("[%0d] all samples sent", cycle);
    settle(NUM_BLOCKS);
    check(span_checked == span_expected_checks(NUM_BLOCKS), $sformatf(
          "%0d span means checked, expected %0d", span_checked, span_expected_checks(NUM_BLOCKS)));
    check(rule_checked == RULE_TRIALS, $sformatf(
          "%0d noise-step rule trials checked, expected %0d", rule_checked, RULE_TRIALS));
    check(mean_checked == mean_expected_checks(), $sformatf(
          "%0d mean-limit values checked, expected %0d", mean_checked, mean_expected_checks()));

    // Reset in the middle of traffic, then start again
    checking = 0;
    span_pulses = 0;
    fork
      drive(0, 3);
    join_none
    repeat (draw(5000, 60000)) @(posedge clk);
    $display("[%0d] reset during traffic", cycle);
    abort_drive = 1;
    rst_n <= 1'b0;
    wait (!driving);
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      check(!hit.valid && !dd.ready, "quiet in reset");
    end
    abort_drive = 0;
    run = RUN_RESET;
    run_model(0, 2);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    span_pulses = 1;
    drive(0, 2);
    $display("[%0d] all samples sent after reset", cycle);
    settle(2);
    check(span_checked == span_expected_checks(2), "span means checked after reset");

    // Set a span that the reset must clear, since the first block after it is the one after
    // the span's block
    pulse_span(1);

    // Start again without input gaps, with statistics writes on prefetch starts and the hit
    // stream held off in mid-trial, over the flushed block and the restart
    restart_quietly();
    gap_pct = 0;
    meet_writes = 1;
    ready_bursts = 1;
    held_fetches = 0;
    close_tail_turns = 0;
    tail_stalls = 0;
    run = RUN_TIMED;
    run_model(2, NUM_BLOCKS - 2);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    drive(2, NUM_BLOCKS - 2);
    $display("[%0d] all samples sent with directed timing", cycle);
    settle(NUM_BLOCKS - 2);
    check(span_checked == span_expected_checks(NUM_BLOCKS - 2), "span means checked with timing");
    $display("%0d prefetch starts met a statistics write, %0d tail reads followed a tail write",
             held_fetches, close_tail_turns);
    $display("%0d stalled cycles on tail samples", tail_stalls);
    check(held_fetches > 0, "a statistics write meets a prefetch start");
    check(close_tail_turns > 0, "a tail read follows a tail write by one cycle");
    check(tail_stalls > 0, "the hit stream stalls tail samples");
    meet_writes = 0;
    ready_bursts = 0;

    // Reset in the cycle a tail word is written, then start again
    checking = 0;
    span_pulses = 0;
    fork
      drive(0, 3);
    join_none
    repeat (draw(BLOCK_SPECTRA * NUM_DMS, 2 * BLOCK_SPECTRA * NUM_DMS)) @(posedge clk);
    @(negedge clk iff u_dut.u_prep.tail_wr_en);
    $display("[%0d] reset at a tail word write", cycle);
    abort_drive = 1;
    rst_n <= 1'b0;
    wait (!driving);
    @(posedge clk);
    abort_drive = 0;
    run = RUN_LAST;
    run_model(0, 2);
    clear_counts();
    checking = 1;
    rst_n <= 1'b1;
    span_pulses = 1;
    drive(0, 2);
    $display("[%0d] all samples sent after the second reset", cycle);
    settle(2);
    check(span_checked == span_expected_checks(2), "span means checked after the second reset");

    // Tier passes between base passes, with input gaps and output back-pressure
    run_tier_test();
    finish_test("boxcar search test");
  end

endmodule

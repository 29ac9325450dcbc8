// RAM wrapper testbench

module tb_chl_ram;

  localparam int CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20 * CYCLES;
  localparam int NUM_CASES = 18;

  logic clk = 1'b0;
  logic start = 1'b0;
  int unsigned seed;
  int passed[NUM_CASES];
  int failed[NUM_CASES];
  logic [NUM_CASES-1:0] done;
  int total_passed;
  int total_failed;

  always #5 clk = ~clk;

  // Two-port shapes: flops, depth and width tiling, padding, macros without masks
  tb_chl_ram_1w1r_case #(
      .DEPTH (16),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_1w1r_16x8 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[0]),
      .failed(failed[0]),
      .done(done[0])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(2048),
      .WIDTH(64),
      .ROWS(2),
      .COLUMNS(2),
      .CYCLES(CYCLES)
  ) u_1w1r_2048x64 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[1]),
      .failed(failed[1]),
      .done(done[1])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(2048),
      .WIDTH(8),
      .ROWS(4),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1w1r_2048x8 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[2]),
      .failed(failed[2]),
      .done(done[2])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(512),
      .WIDTH(120),
      .ROWS(1),
      .COLUMNS(4),
      .CYCLES(CYCLES)
  ) u_1w1r_512x120 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[3]),
      .failed(failed[3]),
      .done(done[3])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(65536),
      .WIDTH(19),
      .ROWS(64),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1w1r_65536x19 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[4]),
      .failed(failed[4]),
      .done(done[4])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(32),
      .WIDTH(169),
      .ROWS(1),
      .COLUMNS(8),
      .CYCLES(CYCLES)
  ) u_1w1r_32x169 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[5]),
      .failed(failed[5]),
      .done(done[5])
  );

  tb_chl_ram_1w1r_case #(
      .DEPTH(1000),
      .WIDTH(20),
      .ROWS(1),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1w1r_1000x20 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[6]),
      .failed(failed[6]),
      .done(done[6])
  );

  // Single-port shapes
  tb_chl_ram_1p_case #(
      .DEPTH (16),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_1p_16x8 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[7]),
      .failed(failed[7]),
      .done(done[7])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(2048),
      .WIDTH(64),
      .ROWS(1),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_2048x64 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[8]),
      .failed(failed[8]),
      .done(done[8])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(2048),
      .WIDTH(8),
      .ROWS(2),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_2048x8 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[9]),
      .failed(failed[9]),
      .done(done[9])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(512),
      .WIDTH(120),
      .ROWS(1),
      .COLUMNS(2),
      .CYCLES(CYCLES)
  ) u_1p_512x120 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[10]),
      .failed(failed[10]),
      .done(done[10])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(65536),
      .WIDTH(19),
      .ROWS(16),
      .COLUMNS(3),
      .CYCLES(CYCLES)
  ) u_1p_65536x19 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[11]),
      .failed(failed[11]),
      .done(done[11])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(3000),
      .WIDTH(24),
      .ROWS(3),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_3000x24 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[12]),
      .failed(failed[12]),
      .done(done[12])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(16384),
      .WIDTH(32),
      .ROWS(2),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_16384x32 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[13]),
      .failed(failed[13]),
      .done(done[13])
  );

  // Flops of a depth that is not a power of two, addressed past the last entry
  tb_chl_ram_1w1r_case #(
      .DEPTH (100),
      .WIDTH (12),
      .CYCLES(CYCLES)
  ) u_1w1r_100x12 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[14]),
      .failed(failed[14]),
      .done(done[14])
  );

  tb_chl_ram_1p_case #(
      .DEPTH (100),
      .WIDTH (12),
      .CYCLES(CYCLES)
  ) u_1p_100x12 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[15]),
      .failed(failed[15]),
      .done(done[15])
  );

  // Corner-turn halves and table banks at full size
  tb_chl_ram_1p_case #(
      .DEPTH(1024),
      .WIDTH(8),
      .ROWS(1),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_1024x8 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[16]),
      .failed(failed[16]),
      .done(done[16])
  );

  tb_chl_ram_1p_case #(
      .DEPTH(1024),
      .WIDTH(16),
      .ROWS(1),
      .COLUMNS(1),
      .CYCLES(CYCLES)
  ) u_1p_1024x16 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .passed(passed[17]),
      .failed(failed[17]),
      .done(done[17])
  );

  // Fail if any case stalls
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: cases done %b after %0d cycles", done, WATCHDOG_CYCLES);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog expired");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("RAM wrapper test, seed %0d, %0d cases of %0d cycles", seed, NUM_CASES, CYCLES);
    repeat (3) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < NUM_CASES; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "RAM wrapper test failed");
    $finish;
  end

endmodule

// One-write one-read RAM wrapper case

module tb_chl_ram_1w1r_case #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int ROWS = 0,
    parameter int COLUMNS = 0,
    parameter int CYCLES = 4000,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic start,
    input int unsigned seed,
    output int passed,
    output int failed,
    output logic done
);

  localparam int HOT_ADDRESSES = 16;
  localparam string KIND = "1w1r";
  localparam int MAX_FLOP_BITS = 4096;
  localparam bit PAST_END = DEPTH * WIDTH <= MAX_FLOP_BITS && DEPTH < 2 ** ADDR_W;

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int unsigned state;
  logic [ADDR_W-1:0] hot[HOT_ADDRESSES];
  logic [ADDR_W-1:0] last_write;
  string name;

  chl_ram_1w1r #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] data = '0;
    for (int word = 0; word * 32 < WIDTH; word++) data[word*32+:32] = next_random();
    return data[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'(next_random() % DEPTH);
  endfunction

  // Flop arrays of odd depth also see words past the last entry
  function automatic logic [ADDR_W-1:0] past_end_address();
    return ADDR_W'(DEPTH + next_random() % (2 ** ADDR_W - DEPTH));
  endfunction

  // Mix a small set of addresses around macro boundaries with the whole range
  function automatic logic [ADDR_W-1:0] write_address();
    if (next_random() % 8 < 5) return hot[next_random()%HOT_ADDRESSES];
    if (PAST_END && next_random() % 4 == 0) return past_end_address();
    return random_address();
  endfunction

  function automatic logic [ADDR_W-1:0] read_address();
    case (next_random() % 8)
      0, 1: return wr_addr;
      2: return last_write;
      3, 4, 5: return hot[next_random()%HOT_ADDRESSES];
      6: return PAST_END ? past_end_address() : random_address();
      default: return random_address();
    endcase
  endfunction

  // Check the tiling chosen for the macro build
`ifdef CHL_SRAM_MACROS
  if (ROWS > 0) begin : g_tiling
    initial begin
      wait (start);
      if (u_dut.g_macros.u_array.ROWS != ROWS || u_dut.g_macros.u_array.COLUMNS != COLUMNS) begin
        $display("ERROR %s: macro tiling %0dx%0d, expected %0dx%0d", name,
                 u_dut.g_macros.u_array.ROWS, u_dut.g_macros.u_array.COLUMNS, ROWS, COLUMNS);
        failed++;
      end else begin
        $display("%s: %0dx%0d macros", name, ROWS, COLUMNS);
        passed++;
      end
    end
  end
`endif

  // Drive on the falling edge and check what the last rising edge returned
  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected = '0;
    expected_known = 0;
    name = $sformatf("%s %0dx%0d", KIND, DEPTH, WIDTH);
    wait (start);
    state = seed * 32'h9e37_79b9 ^ DEPTH * 32'h85eb_ca6b ^ WIDTH;
    if (state == 0) state = 1;
    last_write = '0;
    hot[0] = '0;
    hot[1] = ADDR_W'(DEPTH - 1);
    for (int index = 2; index < HOT_ADDRESSES; index++) begin
      automatic int boundary = 64 << (index % 6);
      if (index % 2 == 0 && boundary < DEPTH) hot[index] = ADDR_W'(boundary - index % 3 + 1);
      else hot[index] = random_address();
    end

    repeat (CYCLES) begin
      @(negedge clk);
      if (expected_known) begin
        if (rd_data === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) $display("ERROR %s: read data %h, expected %h", name, rd_data, expected);
        end
      end

      wr_en   = next_random() % 2 == 0;
      wr_addr = write_address();
      wr_data = random_data();
      rd_en   = next_random() % 8 < 5;
      rd_addr = read_address();

      // Expect a read past the end to give zero and a write there to be dropped
      if (rd_en) begin
        expected_known = int'(rd_addr) >= DEPTH || model.exists(int'(rd_addr));
        if (int'(rd_addr) >= DEPTH) expected = '0;
        else if (expected_known) expected = model[int'(rd_addr)];
      end
      if (wr_en && int'(wr_addr) < DEPTH) begin
        model[int'(wr_addr)] = wr_data;
        last_write = wr_addr;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    $display("%s: %0d checks passed, %0d failed", name, passed, failed);
    done = 1'b1;
  end

endmodule

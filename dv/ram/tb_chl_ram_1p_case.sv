// Single-port RAM wrapper case

module tb_chl_ram_1p_case #(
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
  localparam string KIND = "1p";
  localparam int MAX_FLOP_BITS = 4096;
  localparam bit PAST_END = DEPTH * WIDTH <= MAX_FLOP_BITS && DEPTH < 2 ** ADDR_W;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int unsigned state;
  logic [ADDR_W-1:0] hot[HOT_ADDRESSES];
  logic [ADDR_W-1:0] last_write;
  string name;

  chl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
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

  // Revisit the last write and a small set of addresses around macro boundaries
  function automatic logic [ADDR_W-1:0] next_address();
    case (next_random() % 8)
      0, 1: return last_write;
      2, 3, 4, 5: return hot[next_random()%HOT_ADDRESSES];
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 0;
    name = $sformatf("%s %0dx%0d", KIND, DEPTH, WIDTH);
    wait (start);
    state = seed * 32'h9e37_79b9 ^ DEPTH * 32'hc2b2_ae35 ^ WIDTH;
    if (state == 0) state = 1;
    last_write = '0;
    hot[0] = '0;
    hot[1] = ADDR_W'(DEPTH - 1);
    for (int index = 2; index < HOT_ADDRESSES; index++) begin
      automatic int boundary = 64 << (index % 8);
      if (index % 2 == 0 && boundary < DEPTH) hot[index] = ADDR_W'(boundary - index % 3 + 1);
      else hot[index] = random_address();
    end

    repeat (CYCLES) begin
      @(negedge clk);
      if (expected_known) begin
        if (rdata === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) $display("ERROR %s: read data %h, expected %h", name, rdata, expected);
        end
      end

      en = next_random() % 8 < 6;
      we = next_random() % 2 == 0;
      addr = next_address();
      wdata = random_data();

      // Expect a write past the end to be dropped and a read there to give zero
      if (en && we) begin
        if (int'(addr) < DEPTH) begin
          model[int'(addr)] = wdata;
          last_write = addr;
        end
      end else if (en) begin
        expected_known = int'(addr) >= DEPTH || model.exists(int'(addr));
        if (int'(addr) >= DEPTH) expected = '0;
        else if (expected_known) expected = model[int'(addr)];
      end
    end

    @(negedge clk);
    en = 1'b0;
    $display("%s: %0d checks passed, %0d failed", name, passed, failed);
    done = 1'b1;
  end

endmodule

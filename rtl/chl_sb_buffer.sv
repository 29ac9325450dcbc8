// Dedispersion double buffer

module chl_sb_buffer #(
    parameter  int ENTRIES = 192,
    parameter  int WIDTH   = 256,
    localparam int ADDR_W  = $clog2(ENTRIES),
    localparam int PARTS   = 4
) (
    input logic clk,

    // Load side, one part of one word
    input logic write_valid,
    input logic write_buffer,
    input logic [1:0] write_part,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,

    // Compute side, one word from each bank
    input logic read_valid,
    input logic read_buffer,
    input logic [ADDR_W-1:0] even_addr,
    input logic [ADDR_W-1:0] odd_addr,
    output logic [WIDTH-1:0] read_data[PARTS]
);

  localparam int BUFFERS = 2;
  localparam int RAMS = BUFFERS * PARTS;

  // RAM enables, index {buffer, bank, half}
  logic [RAMS-1:0] ram_write;
  logic [RAMS-1:0] ram_read;
  logic [WIDTH-1:0] ram_rdata[BUFFERS][PARTS];
  logic read_buffer_q;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int RAM = buffer * PARTS + part;

      logic [ADDR_W-1:0] read_addr;

      assign ram_write[RAM] = write_valid && write_buffer == 1'(buffer) && write_part == 2'(part);
      assign ram_read[RAM] = read_valid && read_buffer == 1'(buffer);
      assign read_addr = part < 2 ? even_addr : odd_addr;

      // Give a write the port. A buffer is read only after its load has finished, and the
      // checker asserts that a write and a read never meet.
      chl_ram_1p #(
          .DEPTH(ENTRIES),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk(clk),
          .en(ram_write[RAM] || ram_read[RAM]),
          .we(ram_write[RAM]),
          .addr(ram_write[RAM] ? write_addr : read_addr),
          .wdata(write_data),
          .rdata(ram_rdata[buffer][part])
      );
    end
  end

  // Register the words of the buffer read
  always_ff @(posedge clk) begin
    if (read_valid) read_buffer_q <= read_buffer;
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) read_data[part] <= ram_rdata[read_buffer_q][part];
  end

endmodule

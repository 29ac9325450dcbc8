// Memory engine flop FIFO

module chl_mem_fifo #(
    parameter  int DEPTH   = 8,
    parameter  int WIDTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic [WIDTH-1:0] head,
    output logic empty,
    output logic full,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  assign head  = entries[read_ptr];
  assign empty = count == '0;
  assign full  = count == COUNT_W'(DEPTH);

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= push_data;
  end

endmodule

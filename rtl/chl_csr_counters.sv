// Saturating event counters

module chl_csr_counters
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [NUM_EVENTS-1:0] events,
    input logic [$clog2(NUM_EVENTS)-1:0] rd_index,
    output logic [31:0] rd_value
);

  localparam int SELECT_W = $clog2(NUM_EVENTS);
  localparam logic [SELECT_W:0] SELECT_LIMIT = (SELECT_W + 1)'(NUM_EVENTS);

  logic [31:0] values[NUM_EVENTS];
  logic [31:0] selected_value;
  logic reset_q;

  // Take the counter reset from a flop, a cycle late, so that rst_n drives one flop here and
  // bit 0 of each counter but never the saturating sum. Reads return 0 in the late cycle, and an
  // event in the first cycle after reset is kept in bit 0, so the late cycle cannot be seen.
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  for (genvar k = 0; k < NUM_EVENTS; k++) begin : g_counter
    logic [31:0] value;

    // Clear wins over an increment in the same cycle
    always_ff @(posedge clk) begin
      if (reset_q || clear) value <= {31'b0, rst_n && !clear && events[k]};
      else if (events[k] && value != '1) value <= value + 1'b1;
    end

    assign values[k] = value;
  end

  assign selected_value = ({1'b0, rd_index} < SELECT_LIMIT) ? values[rd_index] : '0;
  assign rd_value = reset_q ? '0 : selected_value;

endmodule

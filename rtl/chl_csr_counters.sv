// Saturating event counters

module chl_csr_counters
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [NUM_EVENTS-1:0] events,
    input logic fill_tile,
    input logic [$clog2(NUM_EVENTS)-1:0] rd_index,
    output logic [31:0] rd_value
);

  localparam int SELECT_W = $clog2(NUM_EVENTS);
  localparam logic [SELECT_W:0] SELECT_LIMIT = (SELECT_W + 1)'(NUM_EVENTS);
  localparam logic [31:0] TILE_MASKS = 32'(NUM_CHANNELS);

  logic [31:0] values[NUM_EVENTS];
  logic [31:0] selected_value;
  logic reset_q;

  // Take the counter reset from a flop, a cycle late, so that rst_n drives one flop here and
  // bit 0 of each counter but never the saturating sum. Reads return 0 in the late cycle, and an
  // event in the first cycle after reset is kept in bit 0, so the late cycle cannot be seen.
  // A tile of fills in the late cycle would be lost, but the normalizer flags none before the
  // third cycle after reset.
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  for (genvar k = 0; k < NUM_EVENTS; k++) begin : g_counter
    logic [31:0] value;
    logic [31:0] next_value;
    logic increment;

    if (k == int'(EV_KURTOSIS)) begin : g_bulk
      logic [31:0] step;
      logic [32:0] sum;

      // Add the masks of every channel for a tile of fills at once
      assign step = (fill_tile ? TILE_MASKS : '0) + 32'(events[k]);
      assign sum = {1'b0, value} + {1'b0, step};
      assign increment = fill_tile || events[k];
      assign next_value = sum[32] ? '1 : sum[31:0];
    end else begin : g_single
      assign increment  = events[k] && value != '1;
      assign next_value = value + 1'b1;
    end

    // Clear wins over an increment in the same cycle
    always_ff @(posedge clk) begin
      if (reset_q || clear) value <= {31'b0, rst_n && !clear && events[k]};
      else if (increment) value <= next_value;
    end

    assign values[k] = value;
  end

  assign selected_value = ({1'b0, rd_index} < SELECT_LIMIT) ? values[rd_index] : '0;
  assign rd_value = reset_q ? '0 : selected_value;

endmodule

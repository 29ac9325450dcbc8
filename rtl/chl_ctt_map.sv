// Corner turn bank map

module chl_ctt_map #(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_BANKS = 32,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int ADDR_W = CHANNEL_W + 1
) (
    input logic half,
    input logic [BANK_W-1:0] spectrum,
    input logic [CHANNEL_W-1:0] channel,
    output logic [BANK_W-1:0] bank,
    output logic [ADDR_W-1:0] address
);

  // Skew each spectrum by one bank, wrapping at the bank count
  assign bank = BANK_W'(channel) + spectrum;

  // Place the second half above the first, also for sizes that are not a power of two
  assign address = ADDR_W'(channel) + (half ? ADDR_W'(NUM_CHANNELS) : '0);

endmodule

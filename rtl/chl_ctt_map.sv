// Corner turn bank map

module chl_ctt_map #(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_BANKS = 32,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS)
) (
    input logic [BANK_W-1:0] spectrum,
    input logic [CHANNEL_W-1:0] channel,
    output logic [BANK_W-1:0] bank,
    output logic [CHANNEL_W-1:0] address
);

  // Skew each spectrum by one bank, wrapping at the bank count
  assign bank = BANK_W'(channel) + spectrum;

  // Keep one word per channel in each bank of a tile half
  assign address = channel;

endmodule

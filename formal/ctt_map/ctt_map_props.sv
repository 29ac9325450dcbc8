// Corner turn map properties

module ctt_map_props #(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_BANKS = 32,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int CHANNEL_W = $clog2(NUM_CHANNELS),
    localparam int LANES = 8,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic clk,
    input logic [BANK_W-1:0] spectrum_a,
    input logic [BANK_W-1:0] spectrum_b,
    input logic [CHANNEL_W-1:0] channel_a,
    input logic [CHANNEL_W-1:0] channel_b,
    input logic [CHANNEL_W-LANE_W-1:0] group,
    input logic [LANE_W-1:0] lane_a,
    input logic [LANE_W-1:0] lane_b
);

  logic [BANK_W-1:0] bank_a;
  logic [BANK_W-1:0] bank_b;
  logic [CHANNEL_W-1:0] address_a;
  logic [CHANNEL_W-1:0] address_b;
  logic [BANK_W-1:0] write_bank_a;
  logic [BANK_W-1:0] write_bank_b;
  logic [CHANNEL_W-1:0] write_address_a;
  logic [CHANNEL_W-1:0] write_address_b;
  logic [BANK_W-1:0] read_bank_a;
  logic [BANK_W-1:0] read_bank_b;
  logic [CHANNEL_W-1:0] read_address_a;
  logic [CHANNEL_W-1:0] read_address_b;
  logic [BANK_W-1:0] rotation;
  logic [CHANNEL_W-1:0] rotation_address;

  // Two arbitrary samples
  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_sample_a (
      .spectrum(spectrum_a),
      .channel(channel_a),
      .bank(bank_a),
      .address(address_a)
  );

  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_sample_b (
      .spectrum(spectrum_b),
      .channel(channel_b),
      .bank(bank_b),
      .address(address_b)
  );

  // Two lanes of one group write
  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_write_a (
      .spectrum(spectrum_a),
      .channel({group, lane_a}),
      .bank(write_bank_a),
      .address(write_address_a)
  );

  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_write_b (
      .spectrum(spectrum_a),
      .channel({group, lane_b}),
      .bank(write_bank_b),
      .address(write_address_b)
  );

  // Two spectra of one channel read
  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_read_a (
      .spectrum(spectrum_a),
      .channel(channel_a),
      .bank(read_bank_a),
      .address(read_address_a)
  );

  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_read_b (
      .spectrum(spectrum_b),
      .channel(channel_a),
      .bank(read_bank_b),
      .address(read_address_b)
  );

  // Rotation the readout applies to a channel
  chl_ctt_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS)
  ) u_rotation (
      .spectrum('0),
      .channel(channel_a),
      .bank(rotation),
      .address(rotation_address)
  );

  // Check each property on every channel in range
  always_comb begin
    channel_a_in_range : assume ((CHANNEL_W + 1)'(channel_a) < (CHANNEL_W + 1)'(NUM_CHANNELS));
    channel_b_in_range : assume ((CHANNEL_W + 1)'(channel_b) < (CHANNEL_W + 1)'(NUM_CHANNELS));
    group_in_range : assume ((CHANNEL_W + 1)'({group, lane_a}) < (CHANNEL_W + 1)'(NUM_CHANNELS));

    if (spectrum_a != spectrum_b || channel_a != channel_b) begin
      bijection : assert ({bank_a, address_a} != {bank_b, address_b});
    end

    address_in_range : assert ((CHANNEL_W + 1)'(address_a) < (CHANNEL_W + 1)'(NUM_CHANNELS));

    if (lane_a != lane_b) begin
      write_banks_distinct : assert (write_bank_a != write_bank_b);
    end

    if (spectrum_a != spectrum_b) begin
      read_banks_distinct : assert (read_bank_a != read_bank_b);
    end

    read_one_address : assert (read_address_a == read_address_b);

    read_rotation : assert (read_bank_a == BANK_W'(rotation + spectrum_a));
  end

endmodule

// Corner-turn readout to the tier unit

interface chl_tier_beat_if;
  import chl_pkg::*;
  import chl_tier_pkg::*;

  logic valid;
  logic ready;
  logic [CHAN_W-1:0] channel;
  logic [PLACE_W-1:0] place;
  logic [NUM_TIERS-1:0] enable;
  logic [RING_POS_W-1:0] tier_pos[NUM_TIERS];
  logic [AXI_DATA_W-1:0] data;
  // The tile is empty: this one beat, at channel 0 with zero data, stands for all its channels
  logic empty;

  modport ctt(
      output valid,
      output channel,
      output place,
      output enable,
      output tier_pos,
      output data,
      output empty,
      input ready
  );
  modport tier(
      input valid,
      input channel,
      input place,
      input enable,
      input tier_pos,
      input data,
      input empty,
      output ready
  );
  modport monitor(
      input valid,
      input channel,
      input place,
      input enable,
      input tier_pos,
      input data,
      input empty,
      input ready
  );
endinterface

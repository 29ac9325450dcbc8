// Tile slot accounting between the corner turn and the sequencer

interface chl_tile_if;
  import chl_pkg::*;

  // Slot claim
  logic space;
  logic claim;

  // Written and acknowledged tile
  logic done;
  logic [INDEX_W-1:0] index;
  logic [RING_POS_W-1:0] tile_pos;
  logic restart;
  logic bank;
  logic fault;
  logic empty;
  logic [TILE_W:0] masked;
  logic [TILE_SPECTRA-1:0] spectrum_mask;

  modport ctt(
      input space,
      output claim,
      output done,
      output index,
      output tile_pos,
      output restart,
      output bank,
      output fault,
      output empty,
      output masked,
      output spectrum_mask
  );
  modport seq(
      output space,
      input claim,
      input done,
      input index,
      input tile_pos,
      input restart,
      input bank,
      input fault,
      input empty,
      input masked,
      input spectrum_mask
  );
  modport monitor(
      input space,
      input claim,
      input done,
      input index,
      input tile_pos,
      input restart,
      input bank,
      input fault,
      input empty,
      input masked,
      input spectrum_mask
  );
endinterface

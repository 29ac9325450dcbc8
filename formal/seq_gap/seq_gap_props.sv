// Sequencer gap flag, with its reset value as written and flipped

module seq_gap_props
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tile_done,
    input logic tile_masked
);

  localparam int TILE_IN_BLOCK_W = $clog2(TILES_PER_BLOCK);
  localparam logic [TILE_IN_BLOCK_W-1:0] LAST_TILE = TILE_IN_BLOCK_W'(TILES_PER_BLOCK - 1);

  logic [TILE_IN_BLOCK_W-1:0] tile_in_block;
  logic written_gap;
  logic flipped_gap;
  logic form_block;
  logic initial_cycle = 1'b1;

  // Tile count and gap flag of the block being formed, as the sequencer keeps them, and the same
  // flag with the reset value of mutant m041
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_in_block <= '0;
      written_gap <= 1'b0;
      flipped_gap <= 1'b1;
    end else if (tile_done) begin
      tile_in_block <= tile_in_block + 1'b1;
      if (tile_in_block == '0) begin
        written_gap <= tile_masked;
        flipped_gap <= tile_masked;
      end else begin
        written_gap <= written_gap || tile_masked;
        flipped_gap <= flipped_gap || tile_masked;
      end
    end
  end

  // The descriptor takes the flag only when the block's last tile is done
  assign form_block = tile_done && tile_in_block == LAST_TILE;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    if (!initial_cycle && form_block) same_descriptor_gap : assert (written_gap == flipped_gap);
    if (!initial_cycle && tile_in_block != '0) same_after_first_tile : assert (written_gap == flipped_gap);
  end

endmodule

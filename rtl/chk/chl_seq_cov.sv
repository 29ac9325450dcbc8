// Sequencer cover points

module chl_seq_cov
  import chl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RING_POS_W-1:0] tm_tiles,
    input logic [RING_POS_W-1:0] s1_blocks,
    input logic tile_done,
    input logic [RING_POS_W-1:0] tile_pos,
    input logic sb1_start,
    input blk_desc_t sb1_desc,
    input logic sb2_start,
    input blk_desc_t sb2_desc,
    input logic swap_busy,
    input logic bxs_block_start
);

  logic tm_last_seen;
  logic s1_last_seen;
  logic sb1_history;
  logic sb2_history;

  // Note the last slot of each ring, so that the next slot 0 is a wrap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tm_last_seen <= 1'b0;
      s1_last_seen <= 1'b0;
    end else begin
      if (tile_done && tile_pos == tm_tiles - 1'b1) tm_last_seen <= 1'b1;
      if (sb1_start && sb1_desc.s1_block == s1_blocks - 1'b1) s1_last_seen <= 1'b1;
    end
  end

  assign sb1_history = sb1_desc.history_start == sb1_desc.index;
  assign sb2_history = sb2_desc.history_start == sb2_desc.index;

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // Ring wraps
  time_major_ring_wrap :
  cover property (tile_done && tile_pos == '0 && tm_last_seen);
  stage1_ring_wrap :
  cover property (sb1_start && sb1_desc.s1_block == '0 && s1_last_seen);

  // History start
  history_start_by_restart :
  cover property (sb1_start && sb1_desc.restart && sb1_history);
  history_start_by_swap :
  cover property (sb1_start && !sb1_desc.restart && sb1_history);

  // Flushed switch block
  flush_block :
  cover property (sb2_start && sb2_desc.flush);
  flush_with_history_start :
  cover property (sb2_start && sb2_desc.flush && sb2_history);

  // Blocks with masked spectra or a memory fault
  block_with_gap :
  cover property (sb2_start && sb2_desc.gap);
  block_with_fault :
  cover property (sb2_start && sb2_desc.fault);

  // Tier passes that read an empty tier tile as zeros without a fault
  empty_tier_tile_stage1 :
  cover property (sb1_start && sb1_desc.tier != '0 && sb1_desc.tile_fault != '0 && !sb1_desc.fault);
  empty_tier_tile_stage2 :
  cover property (sb2_start && sb2_desc.tier != '0 && sb2_desc.tile_fault != '0 && !sb2_desc.fault);

  // End of a swap
  swap_done_at_search :
  cover property ($past(rst_n) && $fell(swap_busy) && $past(bxs_block_start));
  swap_done_empty_pipeline :
  cover property ($past(rst_n) && $fell(swap_busy) && !$past(bxs_block_start));

endmodule

bind chl_seq chl_seq_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .tm_tiles(cfg.tm_tiles),
    .s1_blocks(cfg.s1_blocks),
    .tile_done(tile.done),
    .tile_pos(tile.tile_pos),
    .sb1_start(sb1_stage.start),
    .sb1_desc(sb1_stage.desc),
    .sb2_start(sb2_stage.start),
    .sb2_desc(sb2_stage.desc),
    .swap_busy(swap_busy),
    .bxs_block_start(bxs_block_start)
);

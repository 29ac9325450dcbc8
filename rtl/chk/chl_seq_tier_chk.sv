// Sequencer tier checker

module chl_seq_tier_chk
  import chl_pkg::*;
#(
    parameter int TIER = 0,
    parameter int DESC_DEPTH = 8,
    localparam int DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int TILE_IN_BLOCK_W = $clog2(TILES_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,
    input logic [RING_POS_W-1:0] tm_tiles,
    input logic claim,
    input logic claim_enable,
    input logic take_slot,
    input logic release_slots,
    input logic [RING_POS_W-1:0] slots_in_use,
    input logic [RING_POS_W-1:0] tile_pos,
    input logic report_done,
    input logic space,

    // Tier tile reports and the pass fields they feed
    input logic [TILE_IN_BLOCK_W-1:0] claim_tile,
    input logic [DESC_PTR_W-1:0] claim_slot,
    input logic report_fault,
    input logic report_empty,
    input logic [DESC_PTR_W-1:0] report_slot,
    input logic [TILE_IN_BLOCK_W-1:0] report_tile,
    input logic [DESC_DEPTH-1:0] read_fault,
    input logic [DESC_PTR_W-1:0] s1_slot,
    input logic [DESC_PTR_W-1:0] s2_slot,
    input blk_desc_t s1_fields,
    input blk_desc_t s2_fields
);

  localparam logic [RING_POS_W-1:0] TIER_TILES = RING_POS_W'(TILES_PER_BLOCK >> (TIER + 1));

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it; properties that look back skip the edge after
  // reset too, because $past there still holds the state from before the reset
  default disable iff (!$sampled(
      rst_n
  ));

  // Tier tiles claimed and reported, counted here from the pulses themselves
  logic [RING_POS_W-1:0] tiles_claimed;
  logic [RING_POS_W-1:0] tiles_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_claimed  <= '0;
      tiles_reported <= '0;
    end else begin
      tiles_claimed  <= tiles_claimed + RING_POS_W'(take_slot);
      tiles_reported <= tiles_reported + RING_POS_W'(report_done);
    end
  end

  // A claim needs a free tier slot
  claim_needs_tier_slot :
  assert property (take_slot |-> space && slots_in_use < tm_tiles);
  tier_slots_bounded :
  assert property ($past(rst_n) && $stable(tm_tiles) |-> slots_in_use <= tm_tiles);
  release_no_underflow :
  assert property (release_slots |-> slots_in_use >= TIER_TILES);
  tier_slot_in_ring :
  assert property ($stable(tm_tiles) && tm_tiles != '0 |-> tile_pos < tm_tiles);
  claim_for_enabled_tier :
  assert property (take_slot |-> claim && claim_enable);

  // Reports come only for claimed tier tiles
  report_for_claimed_block :
  assert property (report_done |-> tiles_reported != tiles_claimed);

  // Failed and empty tier tiles of each block, taken here from the reports
  logic [TILES_PER_BLOCK-1:0] failed_model[DESC_DEPTH];
  logic [TILES_PER_BLOCK-1:0] empty_model[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] claimed_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_model  <= '{default: '0};
      empty_model   <= '{default: '0};
      claimed_model <= '0;
    end else begin
      if (claim && claim_tile == '0) begin
        failed_model[claim_slot]  <= '0;
        empty_model[claim_slot]   <= '0;
        claimed_model[claim_slot] <= 1'b1;
      end
      if (report_done) begin
        failed_model[report_slot][report_tile] <= report_fault;
        empty_model[report_slot][report_tile]  <= report_empty;
      end
    end
  end

  // An empty tier tile is read as zeros without a fault, a failed one as zeros with the fault
  empty_report_no_fault :
  assert property (report_done && report_empty |-> !report_fault);
  s1_zero_tiles :
  assert property (claimed_model[s1_slot] |->
      s1_fields.tile_fault == (failed_model[s1_slot] | empty_model[s1_slot]));
  s1_fault_from_failed_tiles :
  assert property (claimed_model[s1_slot] |->
      s1_fields.fault == (failed_model[s1_slot] != '0 || read_fault[s1_slot]));
  s2_zero_tiles :
  assert property (claimed_model[s2_slot] |->
      s2_fields.tile_fault == (failed_model[s2_slot] | empty_model[s2_slot]));
  s2_fault_from_failed_tiles :
  assert property (claimed_model[s2_slot] |->
      s2_fields.fault == (failed_model[s2_slot] != '0 || read_fault[s2_slot]));

endmodule

bind chl_seq_tier chl_seq_tier_chk #(
    .TIER(TIER),
    .DESC_DEPTH(DESC_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tm_tiles(tm_tiles),
    .claim(claim),
    .claim_enable(claim_enable),
    .take_slot(take_slot),
    .release_slots(release_slots),
    .slots_in_use(slots_in_use),
    .tile_pos(tile_pos),
    .report_done(report_done),
    .space(space),
    .claim_tile(claim_tile),
    .claim_slot(claim_slot),
    .report_fault(report_fault),
    .report_empty(report_empty),
    .report_slot(report_slot),
    .report_tile(report_tile),
    .read_fault(read_fault),
    .s1_slot(s1_slot),
    .s2_slot(s2_slot),
    .s1_fields(s1_fields),
    .s2_fields(s2_fields)
);

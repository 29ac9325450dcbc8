// Memory engine tier write request

module chl_mem_tier
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    // Index t stands for tier t + 1
    parameter int TIER = 0
) (
    input logic [OFFSET_W-1:0] offset,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tiers 1 and 2 have fewer parts than the fields can name.
    input logic [PLACE_W-1:0] first,
    input logic [PLACE_W-1:0] part,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TAG_W-1:0] tag,
    output mem_req_t req,
    output logic [AXI_STRB_W-1:0] strobe
);

  localparam int PARTS = tier_factor(TIER);
  localparam int PART_W = $clog2(PARTS);
  localparam int PART_BYTES = AXI_STRB_W / PARTS;

  // One burst of eight lines in the tier's time-major ring
  assign req.ring = RING_TM;
  assign req.tier = TIER_W'(TIER + 1);
  assign req.stream = '0;
  assign req.offset = offset;
  assign req.beats = RUN_W'(TIER_BURST);
  assign req.tag = tag;

  // Set the byte lanes of parts first to part
  always_comb begin
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      strobe[lane] = PART_W'(lane / PART_BYTES) >= first[PART_W-1:0] &&
          PART_W'(lane / PART_BYTES) <= part[PART_W-1:0];
    end
  end

endmodule

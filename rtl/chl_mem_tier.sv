// Memory engine tier write request

module chl_mem_tier
  import chl_pkg::*;
  import chl_tier_pkg::*;
#(
    // Index t stands for tier t + 1
    parameter int TIER = 0
) (
    input logic [OFFSET_W-1:0] offset,
    input logic [PLACE_W-1:0] first,
    input logic [PLACE_W-1:0] part,
    input logic [TAG_W-1:0] tag,
    output mem_req_t req,
    output logic [AXI_STRB_W-1:0] strobe
);

  // One burst of eight lines in the tier's time-major ring
  assign req.ring = RING_TM;
  assign req.tier = TIER_W'(TIER + 1);
  assign req.stream = '0;
  assign req.offset = offset;
  assign req.beats = RUN_W'(TIER_BURST);
  assign req.tag = tag;

  // Set the byte lanes of parts first to part
  assign strobe = part_strobe(TIER, first, part);

endmodule

// Register map

package chl_csr_pkg;
  import chl_pkg::*;

  // Fixed addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 16'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULTS = 16'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAND_WRITE_INDEX = 16'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAND_SEQUENCE = 16'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_ADDR = 16'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_DATA = 16'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 16'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_END = APB_ADDR_W'(16'h100 + 4 * NUM_EVENTS);

  localparam logic [31:0] BLOCK_ID = 32'h43484C31;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SWAP = 1;
  localparam int CTRL_CLEAR_COUNTERS = 2;
  localparam int IRQ_CAND = 0;
  localparam int IRQ_FAULT = 1;
  localparam int IRQ_SWAP_DONE = 2;
  localparam int IRQ_VETO = 3;
  localparam int IRQ_W = 4;
  localparam int FAULT_BITS = 6;
  localparam int TBL_ADDR_W = 10;
  localparam int TBL_SEL_LSB = 0;
  localparam int TBL_TIER_LSB = 4;
  localparam int TIER_ACTIVE_LSB = 8;
  localparam int CONFIG_TIERS = 24;
  localparam int CONFIG_COARSE_LSB = 16;
  localparam int BASE_LO_LSB = 12;
  localparam int BASE_HI_W = AXI_ADDR_W - 32;

  // Read-write registers
  typedef enum int {
    RW_CTRL,
    RW_IRQ_ENABLE,
    RW_BEAM_ID,
    RW_RESYNC_LIMIT,
    RW_STALE_LIMIT,
    RW_SPECTRUM_PERIOD,
    RW_NORM_CTRL,
    RW_SEED_VAR,
    RW_RFI_CTRL,
    RW_TM_BASE_LO,
    RW_TM_BASE_HI,
    RW_TM_TILES,
    RW_S1_BASE_LO,
    RW_S1_BASE_HI,
    RW_S1_BLOCKS,
    RW_CAND_BASE_LO,
    RW_CAND_BASE_HI,
    RW_CAND_RECORDS,
    RW_CAND_READ_INDEX,
    RW_STARVE_LIMIT,
    RW_MEM_TIMEOUT,
    RW_BXS_CTRL,
    RW_BXS_CTRL2,
    RW_CLU_CTRL,
    RW_IRQ_COAL,
    RW_TBL_SEL,
    RW_TIER_CTRL,
    RW_TIER1_TM_BASE_LO,
    RW_TIER1_TM_BASE_HI,
    RW_TIER1_TM_TILES,
    RW_TIER1_S1_BASE_LO,
    RW_TIER1_S1_BASE_HI,
    RW_TIER1_S1_BLOCKS,
    RW_TIER2_TM_BASE_LO,
    RW_TIER2_TM_BASE_HI,
    RW_TIER2_TM_TILES,
    RW_TIER2_S1_BASE_LO,
    RW_TIER2_S1_BASE_HI,
    RW_TIER2_S1_BLOCKS,
    RW_TIER3_TM_BASE_LO,
    RW_TIER3_TM_BASE_HI,
    RW_TIER3_TM_TILES,
    RW_TIER3_S1_BASE_LO,
    RW_TIER3_S1_BASE_HI,
    RW_TIER3_S1_BLOCKS,
    RW_LAST
  } rw_e;

  // Ring registers of a tier, in address order from TIERk_TM_BASE_LO
  localparam int TIER_RING_REGS = 6;
  localparam int TIER_TM_BASE_LO = 0;
  localparam int TIER_TM_BASE_HI = 1;
  localparam int TIER_TM_TILES = 2;
  localparam int TIER_S1_BASE_LO = 3;
  localparam int TIER_S1_BASE_HI = 4;
  localparam int TIER_S1_BLOCKS = 5;

  localparam int NUM_RW = int'(RW_LAST);

  localparam logic [APB_ADDR_W-1:0] RW_ADDR[NUM_RW] = '{
      16'h008,
      16'h014,
      16'h01C,
      16'h020,
      16'h024,
      16'h028,
      16'h02C,
      16'h030,
      16'h034,
      16'h038,
      16'h03C,
      16'h040,
      16'h044,
      16'h048,
      16'h04C,
      16'h050,
      16'h054,
      16'h058,
      16'h05C,
      16'h068,
      16'h06C,
      16'h070,
      16'h074,
      16'h078,
      16'h07C,
      16'h080,
      16'h08C,
      16'h090,
      16'h094,
      16'h098,
      16'h09C,
      16'h0A0,
      16'h0A4,
      16'h0A8,
      16'h0AC,
      16'h0B0,
      16'h0B4,
      16'h0B8,
      16'h0BC,
      16'h0C0,
      16'h0C4,
      16'h0C8,
      16'h0CC,
      16'h0D0,
      16'h0D4
  };

  localparam logic [31:0] RW_MASK[NUM_RW] = '{
      32'h0000_0001,
      32'h0000_000F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FF0F,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h00FF_01FF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0037,
      32'h0000_0007,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'h0000_FFFF
  };

  localparam logic [31:0] RW_RESET[NUM_RW] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'd1024,
      32'd64,
      32'h0000_0000,
      32'h00FF_4006,
      32'd25600,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'd64,
      32'h0000_0000,
      32'h0000_0000,
      32'd36,
      32'h0000_0000,
      32'h0000_0000,
      32'd16,
      32'h0000_0000,
      32'd64,
      32'd65535,
      32'h0030_0080,
      32'h0000_801A,
      32'h0010_1008,
      32'h0000_0001,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'd40,
      32'h0000_0000,
      32'h0000_0000,
      32'd36,
      32'h0000_0000,
      32'h0000_0000,
      32'd28,
      32'h0000_0000,
      32'h0000_0000,
      32'd36,
      32'h0000_0000,
      32'h0000_0000,
      32'd22,
      32'h0000_0000,
      32'h0000_0000,
      32'd36
  };


  // Mark ring and size registers, the six of each tier included
  localparam logic [NUM_RW-1:0] RW_ONE = NUM_RW'(1);
  localparam logic [NUM_RW-1:0] RW_RING =
      (RW_ONE << RW_TM_BASE_LO) | (RW_ONE << RW_TM_BASE_HI) | (RW_ONE << RW_TM_TILES) |
      (RW_ONE << RW_S1_BASE_LO) | (RW_ONE << RW_S1_BASE_HI) | (RW_ONE << RW_S1_BLOCKS) |
      (RW_ONE << RW_CAND_BASE_LO) | (RW_ONE << RW_CAND_BASE_HI) | (RW_ONE << RW_CAND_RECORDS) |
      (((RW_ONE << (NUM_TIERS * TIER_RING_REGS)) - RW_ONE) << RW_TIER1_TM_BASE_LO);

  // Join the two halves of a ring base address, each register taken whole
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXI_ADDR_W-1:0] ring_base(input logic [31:0] high,
                                                      input logic [31:0] low);
    return {high[BASE_HI_W-1:0], low[31:BASE_LO_LSB], BASE_LO_LSB'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

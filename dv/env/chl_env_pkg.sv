// Chilwa-SPS testbench models

package chl_env_pkg;
  import chl_pkg::*;
`ifndef CHL_NO_MODEL
  import chl_model_pkg::*;
`endif

  // Register map
  localparam bit [15:0] REG_ID = 16'h000;
  localparam bit [15:0] REG_CONFIG = 16'h004;
  localparam bit [15:0] REG_CTRL = 16'h008;
  localparam bit [15:0] REG_STATUS = 16'h00C;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h010;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam bit [15:0] REG_FAULTS = 16'h018;
  localparam bit [15:0] REG_BEAM_ID = 16'h01C;
  localparam bit [15:0] REG_RESYNC_LIMIT = 16'h020;
  localparam bit [15:0] REG_STALE_LIMIT = 16'h024;
  localparam bit [15:0] REG_SPECTRUM_PERIOD = 16'h028;
  localparam bit [15:0] REG_NORM_CTRL = 16'h02C;
  localparam bit [15:0] REG_SEED_VAR = 16'h030;
  localparam bit [15:0] REG_RFI_CTRL = 16'h034;
  localparam bit [15:0] REG_TM_BASE_LO = 16'h038;
  localparam bit [15:0] REG_TM_BASE_HI = 16'h03C;
  localparam bit [15:0] REG_TM_TILES = 16'h040;
  localparam bit [15:0] REG_S1_BASE_LO = 16'h044;
  localparam bit [15:0] REG_S1_BASE_HI = 16'h048;
  localparam bit [15:0] REG_S1_BLOCKS = 16'h04C;
  localparam bit [15:0] REG_CAND_BASE_LO = 16'h050;
  localparam bit [15:0] REG_CAND_BASE_HI = 16'h054;
  localparam bit [15:0] REG_CAND_RECORDS = 16'h058;
  localparam bit [15:0] REG_CAND_READ_INDEX = 16'h05C;
  localparam bit [15:0] REG_CAND_WRITE_INDEX = 16'h060;
  localparam bit [15:0] REG_CAND_SEQUENCE = 16'h064;
  localparam bit [15:0] REG_STARVE_LIMIT = 16'h068;
  localparam bit [15:0] REG_MEM_TIMEOUT = 16'h06C;
  localparam bit [15:0] REG_BXS_CTRL = 16'h070;
  localparam bit [15:0] REG_BXS_CTRL2 = 16'h074;
  localparam bit [15:0] REG_CLU_CTRL = 16'h078;
  localparam bit [15:0] REG_IRQ_COAL = 16'h07C;
  localparam bit [15:0] REG_TBL_SEL = 16'h080;
  localparam bit [15:0] REG_TBL_ADDR = 16'h084;
  localparam bit [15:0] REG_TBL_DATA = 16'h088;
  localparam bit [15:0] REG_COUNT = 16'h100;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_SWAP = 32'h2;
  localparam bit [31:0] CTRL_CLEAR_COUNTERS = 32'h4;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_SWAP_BUSY = 1;
  localparam int STATUS_ACTIVE_BANK = 2;
  localparam int STATUS_RUNNING = 3;
  localparam int IRQ_CAND = 0;
  localparam int IRQ_FAULT = 1;
  localparam int IRQ_SWAP_DONE = 2;
  localparam int IRQ_VETO = 3;

  localparam int AXI_RESP_OKAY = 0;
  localparam int AXI_RESP_SLVERR = 2;
  localparam int CLOCK_HZ = 64_000_000;

  `include "chl_rng.svh"
  `include "chl_tables.svh"
  `include "chl_settings.svh"
  `include "chl_mem_store.svh"
  `include "chl_pkt_source.svh"
  `include "chl_apb_host.svh"
  `include "chl_vbc.svh"

endpackage

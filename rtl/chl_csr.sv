// Control and status registers

module chl_csr
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE   = 64,
    parameter bit TIERS_BUILT  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    output logic irq,

    // Configuration and status
    output cfg_t cfg,
    input logic [NUM_EVENTS-1:0] events,
    input logic [FAULT_W-1:0] faults,
    input logic ingest_idle,
    input logic mem_idle,
    input logic seq_idle,
    input logic [RING_POS_W-1:0] cand_write_index,
    input logic [31:0] cand_sequence,
    input logic cand_irq,
    input logic [NUM_TIERS-1:0] tier_active,

    // Table swap
    output logic swap_req,
    output logic swap_history,
    output logic swap_flush,
    output logic [NUM_TIERS-1:0] swap_tier_history,
    output logic [NUM_TIERS-1:0] swap_tier_flush,
    input logic swap_busy,

    // Table reads
    chl_tbl_rd_if.table_side chmask_rd,
    chl_tbl_rd_if.table_side k1_rd,
    chl_tbl_rd_if.table_side dmc_rd,
    chl_tbl_rd_if.table_side k2_rd,
    chl_tbl_rd_if.table_side dmf_rd,
    chl_tbl_rd_if.table_side thresh_rd,

    // Sweep of each DM trial
    chl_tbl_rd_if.table_side dmc_sweep_rd,
    output logic [FACTOR_W-1:0] k1_top[2]
);

  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_DMS = NUM_COARSE * FINE_PER_COARSE;
  localparam int NUM_TIER_COARSE = NUM_COARSE / 2;
  localparam int NUM_TIER_DMS = NUM_TIER_COARSE * FINE_PER_COARSE;
  localparam int COUNT_W = $clog2(NUM_EVENTS);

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
  localparam logic [31:0] CONFIG_WORD = 32'(NUM_CHANNELS) |
      (32'(NUM_COARSE) << CONFIG_COARSE_LSB) | (32'(TIERS_BUILT) << CONFIG_TIERS);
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

  // Decode the access
  logic access;
  logic start;
  logic [NUM_RW-1:0] rw_hit;
  logic rw_any;
  logic ro_any;
  logic count_hit;
  logic tbl_addr_hit;
  logic tbl_data_hit;
  logic defined;
  logic ring_refused;
  logic tbl_range_error;
  logic tbl_busy_error;
  logic error;
  logic write_accept;
  logic tbl_read_start;

  assign access = psel && penable;

  for (genvar i = 0; i < NUM_RW; i++) begin : g_hit
    assign rw_hit[i] = paddr == RW_ADDR[i];
  end

  assign rw_any = |rw_hit;
  assign ro_any = paddr inside {ADDR_ID, ADDR_CONFIG, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_FAULTS,
                                ADDR_CAND_WRITE_INDEX, ADDR_CAND_SEQUENCE};
  assign count_hit = paddr >= ADDR_COUNT && paddr < ADDR_COUNT_END;
  assign tbl_addr_hit = paddr == ADDR_TBL_ADDR;
  assign tbl_data_hit = paddr == ADDR_TBL_DATA;
  assign defined = paddr[1:0] == 2'b00 && (rw_any || ro_any || count_hit || tbl_addr_hit ||
      tbl_data_hit);

  // Check the table range
  table_e tbl_sel;
  logic [TIER_W-1:0] tbl_tier;
  logic [TBL_ADDR_W-1:0] tbl_addr;
  logic [TBL_ADDR_W:0] tbl_entries;
  logic [TBL_ADDR_W:0] base_entries;
  logic [TBL_ADDR_W:0] tier_entries;
  logic swap_busy_status;
  logic status_idle;

  always_comb begin
    case (tbl_sel)
      TBL_CHMASK: base_entries = (TBL_ADDR_W + 1)'(NUM_CHANNELS);
      TBL_K1: base_entries = (TBL_ADDR_W + 1)'(NUM_CHANNELS);
      TBL_K2: base_entries = (TBL_ADDR_W + 1)'(NUM_SUBBANDS);
      TBL_DMC: base_entries = (TBL_ADDR_W + 1)'(NUM_COARSE);
      TBL_DMF: base_entries = (TBL_ADDR_W + 1)'(NUM_DMS);
      TBL_THRESH: base_entries = (TBL_ADDR_W + 1)'(NUM_WIDTHS);
      default: base_entries = '0;
    endcase
  end

  // A tier has its own DMC, DMF and thresholds only, so the other tables have no entry
  always_comb begin
    case (tbl_sel)
      TBL_DMC: tier_entries = (TBL_ADDR_W + 1)'(NUM_TIER_COARSE);
      TBL_DMF: tier_entries = (TBL_ADDR_W + 1)'(NUM_TIER_DMS);
      TBL_THRESH: tier_entries = (TBL_ADDR_W + 1)'(NUM_WIDTHS);
      TBL_CHMASK, TBL_K1, TBL_K2: tier_entries = '0;
      default: tier_entries = '0;
    endcase
  end

  assign tbl_entries = (tbl_tier == '0) ? base_entries : tier_entries;

  // Every table access is refused while a swap is pending, because the inactive bank may
  // already be read by stages that have switched.
  assign tbl_range_error = tbl_data_hit && {1'b0, tbl_addr} >= tbl_entries;
  assign tbl_busy_error = tbl_data_hit && swap_busy_status;
  assign ring_refused = pwrite && |(rw_hit & RW_RING) && !status_idle;
  assign error = !defined || tbl_range_error || tbl_busy_error || ring_refused;

  // Take each access in its first access cycle and answer from flops in a later one, so that no
  // path runs from an input port to an output port.
  logic taken;
  logic ready_q;
  logic slverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic tbl_reading;
  logic tbl_access_q;
  logic tbl_read_done;
  logic [FACTOR_W-1:0] tbl_rd_data;
  logic [APB_DATA_W-1:0] read_word;

  assign start = access && !taken;
  assign write_accept = start && pwrite && !error;
  assign tbl_read_start = start && tbl_data_hit && !pwrite && !error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
      ready_q <= 1'b0;
      slverr_q <= 1'b0;
      prdata_q <= '0;
      tbl_reading <= 1'b0;
      tbl_access_q <= 1'b0;
    end else begin
      if (start) taken <= 1'b1;
      else if (ready_q) taken <= 1'b0;
      ready_q  <= (start && !tbl_read_start) || (tbl_reading && tbl_read_done);
      slverr_q <= start && error;
      if (start && !pwrite && !error && !tbl_data_hit) prdata_q <= read_word;
      else if (tbl_reading && tbl_read_done) prdata_q <= APB_DATA_W'(tbl_rd_data);
      else prdata_q <= '0;
      if (tbl_read_start) tbl_reading <= 1'b1;
      else if (tbl_read_done) tbl_reading <= 1'b0;
      if (start) tbl_access_q <= tbl_data_hit && !error;
      else if (ready_q) tbl_access_q <= 1'b0;
    end
  end

  assign pready  = ready_q;
  assign pslverr = slverr_q;
  assign prdata  = prdata_q;

  // Register the write before it is decoded
  localparam int STROBES = APB_DATA_W / 8;

  logic [NUM_RW-1:0] rw_write_q;
  logic ctrl_write_q;
  logic tbl_addr_write_q;
  logic tbl_write_q;
  logic [IRQ_W-1:0] irq_clear_q;
  logic [FAULT_BITS-1:0] fault_clear_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [STROBES-1:0] wstrb_q;
  logic [31:0] strobe_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rw_write_q <= '0;
      ctrl_write_q <= 1'b0;
      tbl_addr_write_q <= 1'b0;
      tbl_write_q <= 1'b0;
      irq_clear_q <= '0;
      fault_clear_q <= '0;
    end else begin
      rw_write_q <= write_accept ? rw_hit : '0;
      ctrl_write_q <= write_accept && paddr == ADDR_CTRL && pstrb[0];
      tbl_addr_write_q <= write_accept && tbl_addr_hit;
      tbl_write_q <= write_accept && tbl_data_hit;
      irq_clear_q <= (write_accept && paddr == ADDR_IRQ_STATUS && pstrb[0]) ? pwdata[IRQ_W-1:0] : '0;
      fault_clear_q <= (write_accept && paddr == ADDR_FAULTS && pstrb[0]) ?
          pwdata[FAULT_BITS-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      wdata_q <= pwdata;
      wstrb_q <= pstrb;
    end
  end

  assign strobe_mask = {{8{wstrb_q[3]}}, {8{wstrb_q[2]}}, {8{wstrb_q[1]}}, {8{wstrb_q[0]}}};

  // Write the registers
  logic [31:0] rw_q[NUM_RW];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_RW; i++) begin
      if (!rst_n) rw_q[i] <= RW_RESET[i];
      else if (rw_write_q[i]) begin
        rw_q[i] <= (rw_q[i] & ~(RW_MASK[i] & strobe_mask)) | (wdata_q & RW_MASK[i] & strobe_mask);
      end
    end
  end

  // Step the table address
  logic tbl_step;

  assign tbl_sel  = table_e'(rw_q[RW_TBL_SEL][TBL_SEL_LSB+:3]);
  assign tbl_tier = rw_q[RW_TBL_SEL][TBL_TIER_LSB+:TIER_W];
  assign tbl_step = ready_q && tbl_access_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_addr <= '0;
    end else if (tbl_addr_write_q) begin
      if (wstrb_q[0]) tbl_addr[7:0] <= wdata_q[7:0];
      if (wstrb_q[1]) tbl_addr[TBL_ADDR_W-1:8] <= wdata_q[TBL_ADDR_W-1:8];
    end else if (tbl_step) begin
      tbl_addr <= tbl_addr + 1'b1;
    end
  end

  // Decode control actions
  logic swap_request;
  logic clear_counters;

  assign swap_request   = ctrl_write_q && wdata_q[CTRL_SWAP] && !swap_busy_status;
  assign clear_counters = ctrl_write_q && wdata_q[CTRL_CLEAR_COUNTERS];

  // Track the table swap
  logic swap_wait;
  logic swap_done;
  logic active_bank;
  logic tbl_write;

  assign tbl_write = tbl_write_q;
  assign swap_done = swap_wait && !swap_busy;
  assign swap_busy_status = swap_req || swap_wait || swap_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_req <= 1'b0;
      swap_wait <= 1'b0;
      active_bank <= 1'b0;
    end else begin
      swap_req <= swap_request;
      if (swap_req) swap_wait <= 1'b1;
      else if (swap_done) swap_wait <= 1'b0;
      if (swap_done) active_bank <= !active_bank;
    end
  end

  // Note the writes that move a history start or flush a pass, per pass tier. K1 and K2 are
  // shared, so they mark every tier, while a tier's DMC and DMF entries mark that tier alone.
  logic [NUM_PASSES-1:0] history_write;
  logic [NUM_PASSES-1:0] flush_write;
  logic [NUM_PASSES-1:0] history_pending;
  logic [NUM_PASSES-1:0] flush_pending;

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_swap_note
    localparam logic [TIER_W-1:0] PASS_TIER = TIER_W'(pass);

    assign history_write[pass] = tbl_write &&
        (tbl_sel == TBL_K1 || (tbl_sel == TBL_DMC && tbl_tier == PASS_TIER));
    assign flush_write[pass] = tbl_write &&
        (tbl_sel == TBL_K2 || (tbl_sel == TBL_DMF && tbl_tier == PASS_TIER));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        history_pending[pass] <= 1'b0;
        flush_pending[pass]   <= 1'b0;
      end else if (swap_request) begin
        history_pending[pass] <= 1'b0;
        flush_pending[pass]   <= 1'b0;
      end else begin
        if (history_write[pass]) history_pending[pass] <= 1'b1;
        if (flush_write[pass]) flush_pending[pass] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_history <= 1'b0;
      swap_flush <= 1'b0;
      swap_tier_history <= '0;
      swap_tier_flush <= '0;
    end else if (swap_request) begin
      swap_history <= history_pending[0];
      swap_flush <= flush_pending[0];
      swap_tier_history <= history_pending[NUM_PASSES-1:1];
      swap_tier_flush <= flush_pending[NUM_PASSES-1:1];
    end
  end

  // Collect interrupts and faults
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [FAULT_BITS-1:0] fault_status;
  logic [FAULT_BITS-1:0] fault_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CAND] = cand_irq;
    irq_set[IRQ_FAULT] = |faults[FAULT_BITS-1:0];
    irq_set[IRQ_SWAP_DONE] = swap_done;
    irq_set[IRQ_VETO] = events[int'(EV_VETO)];
  end

  assign irq_clear   = irq_clear_q;
  assign fault_clear = fault_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status   <= '0;
      fault_status <= '0;
    end else begin
      irq_status   <= (irq_status & ~irq_clear) | irq_set;
      fault_status <= (fault_status & ~fault_clear) | faults[FAULT_BITS-1:0];
    end
  end

  assign irq = |(irq_status & rw_q[RW_IRQ_ENABLE][IRQ_W-1:0]);

  // Count events
  logic [31:0] count_value;

  chl_csr_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_counters),
      .events(events),
      .rd_index(paddr[2+:COUNT_W]),
      .rd_value(count_value)
  );

  // Register the table read request, so that the decode of paddr reaches no table RAM or flop
  // array in the cycle of the access that it decodes
  logic tbl_read_req;
  table_e tbl_read_table;
  logic [TIER_W-1:0] tbl_read_tier;
  logic tbl_read_bank;
  logic [TBL_ADDR_W-1:0] tbl_read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) tbl_read_req <= 1'b0;
    else tbl_read_req <= tbl_read_start;
  end

  always_ff @(posedge clk) begin
    if (tbl_read_start) begin
      tbl_read_table <= tbl_sel;
      tbl_read_tier  <= tbl_tier;
      tbl_read_bank  <= !active_bank;
      tbl_read_addr  <= tbl_addr;
    end
  end

  // Hold the tables

  chl_csr_tables #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .host_wr_en(tbl_write),
      .host_wr_table(tbl_sel),
      .host_wr_tier(tbl_tier),
      .host_wr_bank(!active_bank),
      .host_wr_addr(tbl_addr),
      .host_wr_data(wdata_q[FACTOR_W-1:0]),
      .host_rd_en(tbl_read_req),
      .host_rd_table(tbl_read_table),
      .host_rd_tier(tbl_read_tier),
      .host_rd_bank(tbl_read_bank),
      .host_rd_addr(tbl_read_addr),
      .host_rd_valid(tbl_read_done),
      .host_rd_data(tbl_rd_data),
      .chmask_rd(chmask_rd),
      .k1_rd(k1_rd),
      .dmc_rd(dmc_rd),
      .k2_rd(k2_rd),
      .dmf_rd(dmf_rd),
      .thresh_rd(thresh_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .k1_top(k1_top)
  );

  // Form the status
  logic [31:0] status_word;
  logic pipeline_idle;

  assign pipeline_idle = ingest_idle && mem_idle && seq_idle;
  assign status_idle   = !rw_q[RW_CTRL][CTRL_ENABLE] && pipeline_idle;
  assign status_word   = {28'b0, !ingest_idle, active_bank, swap_busy_status, status_idle};

  // Hold the enable low after a disable until the pipeline has drained, also when software sets
  // CTRL.ENABLE again in between, because ingest alone cannot tell when the last block has left.
  logic enable_clearing;
  logic restart_hold;

  assign enable_clearing = ctrl_write_q && rw_q[RW_CTRL][CTRL_ENABLE] && !wdata_q[CTRL_ENABLE];

  always_ff @(posedge clk) begin
    if (!rst_n) restart_hold <= 1'b0;
    else if (enable_clearing) restart_hold <= 1'b1;
    else if (pipeline_idle) restart_hold <= 1'b0;
  end

  // Select read data, with the read-only ACTIVE field beside TIER_CTRL.ENABLE
  logic [31:0] rw_read;
  logic [31:0] tier_active_field;

  assign tier_active_field = (TIERS_BUILT && rw_hit[RW_TIER_CTRL]) ?
      32'(tier_active) << TIER_ACTIVE_LSB : '0;

  always_comb begin
    rw_read = tier_active_field;
    for (int i = 0; i < NUM_RW; i++) if (rw_hit[i]) rw_read = rw_read | rw_q[i];
  end

  always_comb begin
    if (rw_any) read_word = rw_read;
    else if (count_hit) read_word = count_value;
    else if (tbl_addr_hit) read_word = 32'(tbl_addr);
    else begin
      case (paddr)
        ADDR_ID: read_word = BLOCK_ID;
        ADDR_CONFIG: read_word = CONFIG_WORD;
        ADDR_STATUS: read_word = status_word;
        ADDR_IRQ_STATUS: read_word = 32'(irq_status);
        ADDR_FAULTS: read_word = 32'(fault_status);
        ADDR_CAND_WRITE_INDEX: read_word = 32'(cand_write_index);
        ADDR_CAND_SEQUENCE: read_word = cand_sequence;
        default: read_word = '0;
      endcase
    end
  end

  // Group the ring registers by tier
  logic [31:0] tier_ring[NUM_TIERS][TIER_RING_REGS];

  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_tier_ring
    for (genvar index = 0; index < TIER_RING_REGS; index++) begin : g_register
      assign tier_ring[tier][index] = rw_q[RW_TIER1_TM_BASE_LO+TIER_RING_REGS*tier+index];
    end
  end

  // Drive the configuration
  always_comb begin
    cfg = '0;
    cfg.enable = rw_q[RW_CTRL][CTRL_ENABLE] && !restart_hold;
    cfg.beam_id = rw_q[RW_BEAM_ID][15:0];
    cfg.resync_limit = rw_q[RW_RESYNC_LIMIT][15:0];
    cfg.stale_limit = rw_q[RW_STALE_LIMIT][15:0];
    cfg.spectrum_period = rw_q[RW_SPECTRUM_PERIOD][23:0];
    cfg.norm_alpha_shift = rw_q[RW_NORM_CTRL][3:0];
    cfg.norm_clip_sq = rw_q[RW_NORM_CTRL][15:8];
    cfg.sat_level = rw_q[RW_NORM_CTRL][23:16];
    cfg.norm_seed_var = rw_q[RW_SEED_VAR][VAR_W-1:0];
    cfg.kurt_low = rw_q[RW_RFI_CTRL][7:0];
    cfg.kurt_high = rw_q[RW_RFI_CTRL][15:8];
    cfg.zero_dm_sq = rw_q[RW_RFI_CTRL][23:16];
    cfg.tm_base = {
      rw_q[RW_TM_BASE_HI][BASE_HI_W-1:0], rw_q[RW_TM_BASE_LO][31:BASE_LO_LSB], BASE_LO_LSB'(0)
    };
    cfg.tm_tiles = rw_q[RW_TM_TILES][RING_POS_W-1:0];
    cfg.s1_base = {
      rw_q[RW_S1_BASE_HI][BASE_HI_W-1:0], rw_q[RW_S1_BASE_LO][31:BASE_LO_LSB], BASE_LO_LSB'(0)
    };
    cfg.s1_blocks = rw_q[RW_S1_BLOCKS][RING_POS_W-1:0];
    cfg.cand_base = {
      rw_q[RW_CAND_BASE_HI][BASE_HI_W-1:0], rw_q[RW_CAND_BASE_LO][31:BASE_LO_LSB], BASE_LO_LSB'(0)
    };
    cfg.cand_records = rw_q[RW_CAND_RECORDS][RING_POS_W-1:0];
    cfg.cand_read_index = rw_q[RW_CAND_READ_INDEX][RING_POS_W-1:0];
    cfg.starve_limit = rw_q[RW_STARVE_LIMIT][15:0];
    cfg.mem_timeout = rw_q[RW_MEM_TIMEOUT][23:0];
    cfg.bxs_min_count = rw_q[RW_BXS_CTRL][8:0];
    cfg.bxs_clip = rw_q[RW_BXS_CTRL][23:16];
    cfg.bxs_out_frac = rw_q[RW_BXS_CTRL2][7:0];
    cfg.mask_frac = rw_q[RW_BXS_CTRL2][15:8];
    cfg.clu_delta_dm = rw_q[RW_CLU_CTRL][7:0];
    cfg.clu_delta_t = rw_q[RW_CLU_CTRL][15:8];
    cfg.storm_limit = rw_q[RW_CLU_CTRL][31:16];
    cfg.irq_count = rw_q[RW_IRQ_COAL][7:0];
    cfg.irq_time = rw_q[RW_IRQ_COAL][31:8];

    // Tier enables reach the pipeline only where the tiers are built in
    cfg.tier_enable = TIERS_BUILT ? rw_q[RW_TIER_CTRL][NUM_TIERS-1:0] : '0;
    for (int tier = 0; tier < NUM_TIERS; tier++) begin
      cfg.tier_tm_base[tier] = {
        tier_ring[tier][TIER_TM_BASE_HI][BASE_HI_W-1:0],
        tier_ring[tier][TIER_TM_BASE_LO][31:BASE_LO_LSB],
        BASE_LO_LSB'(0)
      };
      cfg.tier_tm_tiles[tier] = tier_ring[tier][TIER_TM_TILES][RING_POS_W-1:0];
      cfg.tier_s1_base[tier] = {
        tier_ring[tier][TIER_S1_BASE_HI][BASE_HI_W-1:0],
        tier_ring[tier][TIER_S1_BASE_LO][31:BASE_LO_LSB],
        BASE_LO_LSB'(0)
      };
      cfg.tier_s1_blocks[tier] = tier_ring[tier][TIER_S1_BLOCKS][RING_POS_W-1:0];
    end
  end

  (* maybe_unused *)
  wire unused_inputs = ^{pprot, faults[FAULT_W-1:FAULT_BITS]};

endmodule

// Control and status registers

module chl_csr
  import chl_pkg::*;
  import chl_csr_pkg::*;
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
    input logic fill_tile,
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
  localparam logic [31:0] CONFIG_WORD = 32'(NUM_CHANNELS) |
      (32'(NUM_COARSE) << CONFIG_COARSE_LSB) | (32'(TIERS_BUILT) << CONFIG_TIERS);

  // Register port between the access path and the registers
  chl_csr_reg_if reg_port ();

  // Take accesses and answer them
  logic [APB_ADDR_W-1:0] read_addr;
  logic read_rw;
  logic read_count;
  logic read_tbl_addr;
  logic tbl_read_start;
  logic tbl_read_done;
  logic tbl_step;
  logic tbl_in_range;
  logic [FACTOR_W-1:0] tbl_rd_data;
  logic [APB_DATA_W-1:0] read_word;
  logic swap_busy_status;
  logic status_idle;

  chl_csr_apb u_access (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .regs(reg_port.access),
      .read_word(read_word),
      .tbl_in_range(tbl_in_range),
      .swap_busy(swap_busy_status),
      .ring_writable(status_idle),
      .read_addr(read_addr),
      .read_rw(read_rw),
      .read_count(read_count),
      .read_tbl_addr(read_tbl_addr),
      .tbl_read_start(tbl_read_start),
      .tbl_read_done(tbl_read_done),
      .tbl_rd_data(tbl_rd_data),
      .tbl_step(tbl_step)
  );

  // Hold the ring and control registers
  logic ctrl_enable;
  logic pipeline_idle;
  logic [IRQ_W-1:0] irq_enable;
  table_e tbl_sel;
  logic [TIER_W-1:0] tbl_tier;

  chl_csr_regs #(
      .TIERS_BUILT(TIERS_BUILT)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .regs(reg_port.registers),
      .pipeline_idle(pipeline_idle),
      .tier_active(tier_active),
      .ctrl_enable(ctrl_enable),
      .irq_enable(irq_enable),
      .tbl_sel(tbl_sel),
      .tbl_tier(tbl_tier),
      .cfg(cfg)
  );

  // Check the table range
  logic [TBL_ADDR_W-1:0] tbl_addr;
  logic [  TBL_ADDR_W:0] tbl_entries;
  logic [  TBL_ADDR_W:0] base_entries;
  logic [  TBL_ADDR_W:0] tier_entries;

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

  // Step the table address
  logic tbl_addr_write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [1:0] wstrb_q;

  assign tbl_addr_write_q = reg_port.tbl_addr_write;
  assign wdata_q = reg_port.wdata;
  assign wstrb_q = reg_port.wstrb[1:0];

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

  assign tbl_in_range = {1'b0, tbl_addr} < tbl_entries;

  // Decode control actions
  logic ctrl_write_q;
  logic swap_request;
  logic clear_counters;

  assign ctrl_write_q   = reg_port.ctrl_write;
  assign swap_request   = ctrl_write_q && wdata_q[CTRL_SWAP] && !swap_busy_status;
  assign clear_counters = ctrl_write_q && wdata_q[CTRL_CLEAR_COUNTERS];

  // Track the table swap
  logic swap_wait;
  logic swap_done;
  logic active_bank;
  logic tbl_write;

  assign tbl_write = reg_port.tbl_write;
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

  assign irq_clear   = reg_port.irq_clear;
  assign fault_clear = reg_port.fault_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status   <= '0;
      fault_status <= '0;
    end else begin
      irq_status   <= (irq_status & ~irq_clear) | irq_set;
      fault_status <= (fault_status & ~fault_clear) | faults[FAULT_BITS-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Count events
  logic [31:0] count_value;

  chl_csr_counters #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_counters),
      .events(events),
      .fill_tile(fill_tile),
      .rd_index(read_addr[2+:COUNT_W]),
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

  assign pipeline_idle = ingest_idle && mem_idle && seq_idle;
  assign status_idle   = !ctrl_enable && pipeline_idle;
  assign status_word   = {28'b0, !ingest_idle, active_bank, swap_busy_status, status_idle};

  // Select read data
  always_comb begin
    if (read_rw) read_word = reg_port.read_data;
    else if (read_count) read_word = count_value;
    else if (read_tbl_addr) read_word = 32'(tbl_addr);
    else begin
      case (read_addr)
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

  (* maybe_unused *)
  wire unused_inputs = ^{pprot, faults[FAULT_W-1:FAULT_BITS]};

endmodule

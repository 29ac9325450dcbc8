// Register block testbench

module tb_chl_csr;
  import chl_pkg::*;

  localparam int NUM_CHANNELS = 256;
  localparam int NUM_COARSE = 8;
  localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_DMS = NUM_COARSE * FINE_PER_COARSE;
  localparam int NUM_TABLES = 6;
  localparam int NUM_TIER_COARSE = NUM_COARSE / 2;
  localparam int NUM_TIER_DMS = 8 * NUM_COARSE;
  localparam int NUM_COUNTERS = 29 + 6 * NUM_TIERS;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int MAX_WAITS = 5;
  localparam int KURTOSIS = int'(EV_KURTOSIS);
  localparam longint COUNT_LIMIT = (64'd1 << 32) - 1;

  // Access timing, from the specification
  localparam int ACCESS_WAITS = 1;
  localparam int TABLE_READ_WAITS = 3;
  localparam int TABLE_ISSUE_CYCLE = 2;

  // Register map, written from the specification
  localparam int A_ID = 'h000;
  localparam int A_CONFIG = 'h004;
  localparam int A_CTRL = 'h008;
  localparam int A_STATUS = 'h00C;
  localparam int A_IRQ_STATUS = 'h010;
  localparam int A_IRQ_ENABLE = 'h014;
  localparam int A_FAULTS = 'h018;
  localparam int A_BEAM_ID = 'h01C;
  localparam int A_TM_BASE_LO = 'h038;
  localparam int A_TM_BASE_HI = 'h03C;
  localparam int A_TM_TILES = 'h040;
  localparam int A_S1_BLOCKS = 'h04C;
  localparam int A_CAND_RECORDS = 'h058;
  localparam int A_CAND_READ_INDEX = 'h05C;
  localparam int A_CAND_WRITE_INDEX = 'h060;
  localparam int A_CAND_SEQUENCE = 'h064;
  localparam int A_TBL_SEL = 'h080;
  localparam int A_TBL_ADDR = 'h084;
  localparam int A_TBL_DATA = 'h088;
  localparam int A_TIER_CTRL = 'h08C;
  localparam int A_TIER_RING = 'h090;
  localparam int TIER_STRIDE = 'h18;
  localparam int A_COUNT = 'h100;
  localparam int A_TIER_COUNT = 'h174;
  localparam int A_UNUSED = 'h0D8;
  localparam int TIER_TBL_SHIFT = 4;
  localparam int CONFIG_TIERS = 24;
  localparam int TIER_TM_TILES_RESET[NUM_TIERS] = '{40, 28, 22};

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C
  } access_e;

  typedef struct {
    int addr;
    string name;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    bit ring;
  } reg_t;

  reg_t regs[$];

  task automatic add_reg(input int addr, input string name, input access_e access,
                         input logic [31:0] reset, input logic [31:0] mask, input bit ring = 0);
    reg_t r;
    r.addr   = addr;
    r.name   = name;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    r.ring   = ring;
    regs.push_back(r);
  endtask

  task automatic build_map();
    add_reg('h000, "ID", ACC_RO, 32'h43484C31, '0);
    add_reg('h004, "CONFIG", ACC_RO, {7'b0, 1'b1, 8'(NUM_COARSE), 16'(NUM_CHANNELS)}, '0);
    add_reg('h008, "CTRL", ACC_RW, 0, 32'h1);
    add_reg('h00C, "STATUS", ACC_RO, 32'h1, '0);
    add_reg('h010, "IRQ_STATUS", ACC_W1C, 0, 32'hF);
    add_reg('h014, "IRQ_ENABLE", ACC_RW, 0, 32'hF);
    add_reg('h018, "FAULTS", ACC_W1C, 0, 32'h3F);
    add_reg('h01C, "BEAM_ID", ACC_RW, 0, 32'hFFFF);
    add_reg('h020, "RESYNC_LIMIT", ACC_RW, 1024, 32'hFFFF);
    add_reg('h024, "STALE_LIMIT", ACC_RW, 64, 32'hFFFF);
    add_reg('h028, "SPECTRUM_PERIOD", ACC_RW, 0, 32'hFF_FFFF);
    add_reg('h02C, "NORM_CTRL", ACC_RW, 32'h00FF4006, 32'h00FF_FF0F);
    add_reg('h030, "SEED_VAR", ACC_RW, 25600, 32'hFF_FFFF);
    add_reg('h034, "RFI_CTRL", ACC_RW, 0, 32'hFF_FFFF);
    add_reg('h038, "TM_BASE_LO", ACC_RW, 0, 32'hFFFF_F000, 1);
    add_reg('h03C, "TM_BASE_HI", ACC_RW, 0, 32'hFF, 1);
    add_reg('h040, "TM_TILES", ACC_RW, 64, 32'hFFFF, 1);
    add_reg('h044, "S1_BASE_LO", ACC_RW, 0, 32'hFFFF_F000, 1);
    add_reg('h048, "S1_BASE_HI", ACC_RW, 0, 32'hFF, 1);
    add_reg('h04C, "S1_BLOCKS", ACC_RW, 36, 32'hFFFF, 1);
    add_reg('h050, "CAND_BASE_LO", ACC_RW, 0, 32'hFFFF_F000, 1);
    add_reg('h054, "CAND_BASE_HI", ACC_RW, 0, 32'hFF, 1);
    add_reg('h058, "CAND_RECORDS", ACC_RW, 16, 32'hFFFF, 1);
    add_reg('h05C, "CAND_READ_INDEX", ACC_RW, 0, 32'hFFFF);
    add_reg('h060, "CAND_WRITE_INDEX", ACC_RO, 0, '0);
    add_reg('h064, "CAND_SEQUENCE", ACC_RO, 0, '0);
    add_reg('h068, "STARVE_LIMIT", ACC_RW, 64, 32'hFFFF);
    add_reg('h06C, "MEM_TIMEOUT", ACC_RW, 65535, 32'hFF_FFFF);
    add_reg('h070, "BXS_CTRL", ACC_RW, 32'h00300080, 32'h00FF_01FF);
    add_reg('h074, "BXS_CTRL2", ACC_RW, 32'h0000801A, 32'hFFFF);
    add_reg('h078, "CLU_CTRL", ACC_RW, 32'h00101008, 32'hFFFF_FFFF);
    add_reg('h07C, "IRQ_COAL", ACC_RW, 32'h00000001, 32'hFFFF_FFFF);
    add_reg('h080, "TBL_SEL", ACC_RW, 0, 32'h37);
    add_reg('h084, "TBL_ADDR", ACC_RW, 0, 32'h3FF);
    add_reg('h08C, "TIER_CTRL", ACC_RW, 0, 32'h7);
    for (int k = 1; k <= NUM_TIERS; k++) begin
      int first;
      first = A_TIER_RING + TIER_STRIDE * (k - 1);
      add_reg(first, $sformatf("TIER%0d_TM_BASE_LO", k), ACC_RW, 0, 32'hFFFF_F000, 1);
      add_reg(first + 'h4, $sformatf("TIER%0d_TM_BASE_HI", k), ACC_RW, 0, 32'hFF, 1);
      add_reg(first + 'h8, $sformatf("TIER%0d_TM_TILES", k), ACC_RW, TIER_TM_TILES_RESET[k-1],
              32'hFFFF, 1);
      add_reg(first + 'hC, $sformatf("TIER%0d_S1_BASE_LO", k), ACC_RW, 0, 32'hFFFF_F000, 1);
      add_reg(first + 'h10, $sformatf("TIER%0d_S1_BASE_HI", k), ACC_RW, 0, 32'hFF, 1);
      add_reg(first + 'h14, $sformatf("TIER%0d_S1_BLOCKS", k), ACC_RW, 36, 32'hFFFF, 1);
    end
    for (int k = 0; k < NUM_COUNTERS; k++)
      add_reg('h100 + 4 * k, $sformatf("COUNT[%0d]", k), ACC_RO, 0, '0);
  endtask

  function automatic bit is_defined(input int addr);
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return addr == A_TBL_DATA;
  endfunction

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  `include "chl_tb_results.svh"

  always #8 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      stop_at_watchdog();
    end
  end

  // Design under test
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  logic [NUM_EVENTS-1:0] events = '0;
  logic fill_tile = 1'b0;
  logic [FAULT_W-1:0] faults = '0;
  logic ingest_idle = 1'b1;
  logic mem_idle = 1'b1;
  logic seq_idle = 1'b1;
  logic [RING_POS_W-1:0] cand_write_index = '0;
  logic [31:0] cand_sequence = '0;
  logic cand_irq = 1'b0;
  logic swap_req;
  logic swap_history;
  logic swap_flush;
  logic swap_busy = 1'b0;
  logic [NUM_TIERS-1:0] tier_active = '0;
  logic [NUM_TIERS-1:0] swap_tier_history;
  logic [NUM_TIERS-1:0] swap_tier_flush;

  chl_tbl_rd_if #(
      .ADDR_W(GROUP_W),
      .DATA_W(GROUP_CHANNELS)
  ) chmask_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(CHAN_W),
      .DATA_W(FACTOR_W)
  ) k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(SUBBAND_W),
      .DATA_W(FACTOR_W)
  ) k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + DM_W),
      .DATA_W(FACTOR_W)
  ) dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + WIDTH_CODE_W),
      .DATA_W(THRESH_W)
  ) thresh_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) dmc_sweep_rd ();
  logic [FACTOR_W-1:0] k1_top[2];

  chl_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE),
      .TIERS_BUILT (1'b1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .events(events),
      .fill_tile(fill_tile),
      .faults(faults),
      .ingest_idle(ingest_idle),
      .mem_idle(mem_idle),
      .seq_idle(seq_idle),
      .cand_write_index(cand_write_index),
      .cand_sequence(cand_sequence),
      .cand_irq(cand_irq),
      .tier_active(tier_active),
      .swap_req(swap_req),
      .swap_history(swap_history),
      .swap_flush(swap_flush),
      .swap_tier_history(swap_tier_history),
      .swap_tier_flush(swap_tier_flush),
      .swap_busy(swap_busy),
      .chmask_rd(chmask_rd),
      .k1_rd(k1_rd),
      .dmc_rd(dmc_rd),
      .k2_rd(k2_rd),
      .dmf_rd(dmf_rd),
      .thresh_rd(thresh_rd),
      .dmc_sweep_rd(dmc_sweep_rd),
      .k1_top(k1_top)
  );

  // Second block without the tiers built in, on the same bus, whose table ports stay idle
  logic plain_pready;
  logic [APB_DATA_W-1:0] plain_prdata;
  logic plain_pslverr;
  logic plain_irq;
  cfg_t plain_cfg;
  logic plain_swap_req;
  logic plain_swap_history;
  logic plain_swap_flush;
  logic [NUM_TIERS-1:0] plain_swap_tier_history;
  logic [NUM_TIERS-1:0] plain_swap_tier_flush;
  logic [FACTOR_W-1:0] plain_k1_top[2];
  logic plain_psel;
  bit plain_answered = 1'b0;

  // End the access for the plain block once it has answered, because table reads of the other
  // block can take longer behind its stage reads
  always @(posedge clk) begin
    if (!psel || pready) plain_answered <= 1'b0;
    else if (plain_pready) plain_answered <= 1'b1;
  end

  assign plain_psel = psel && !plain_answered;

  chl_tbl_rd_if #(
      .ADDR_W(GROUP_W),
      .DATA_W(GROUP_CHANNELS)
  ) plain_chmask_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(CHAN_W),
      .DATA_W(FACTOR_W)
  ) plain_k1_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) plain_dmc_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(SUBBAND_W),
      .DATA_W(FACTOR_W)
  ) plain_k2_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + DM_W),
      .DATA_W(FACTOR_W)
  ) plain_dmf_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + WIDTH_CODE_W),
      .DATA_W(THRESH_W)
  ) plain_thresh_rd ();
  chl_tbl_rd_if #(
      .ADDR_W(TIER_W + COARSE_W),
      .DATA_W(FACTOR_W)
  ) plain_dmc_sweep_rd ();

  chl_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COARSE  (NUM_COARSE)
  ) plain (
      .clk(clk),
      .rst_n(rst_n),
      .psel(plain_psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(plain_pready),
      .prdata(plain_prdata),
      .pslverr(plain_pslverr),
      .irq(plain_irq),
      .cfg(plain_cfg),
      .events(events),
      .fill_tile(fill_tile),
      .faults(faults),
      .ingest_idle(ingest_idle),
      .mem_idle(mem_idle),
      .seq_idle(seq_idle),
      .cand_write_index(cand_write_index),
      .cand_sequence(cand_sequence),
      .cand_irq(cand_irq),
      .tier_active(tier_active),
      .swap_req(plain_swap_req),
      .swap_history(plain_swap_history),
      .swap_flush(plain_swap_flush),
      .swap_tier_history(plain_swap_tier_history),
      .swap_tier_flush(plain_swap_tier_flush),
      .swap_busy(swap_busy),
      .chmask_rd(plain_chmask_rd),
      .k1_rd(plain_k1_rd),
      .dmc_rd(plain_dmc_rd),
      .k2_rd(plain_k2_rd),
      .dmf_rd(plain_dmf_rd),
      .thresh_rd(plain_thresh_rd),
      .dmc_sweep_rd(plain_dmc_sweep_rd),
      .k1_top(plain_k1_top)
  );

  // Compare the two blocks while watched: the same answers in the same cycles, but for
  // CONFIG.TIERS, and the same configuration with no tier enabled in the plain block
  bit   plain_watch = 1'b0;
  int   plain_compared = 0;
  int   plain_mismatches = 0;
  cfg_t cfg_without_tiers;

  always_comb begin
    cfg_without_tiers = cfg;
    cfg_without_tiers.tier_enable = '0;
  end

  always @(posedge clk) begin
    logic [31:0] difference;
    if (plain_watch && rst_n) begin
      difference = prdata ^ plain_prdata;
      if (pready && paddr == APB_ADDR_W'(A_CONFIG) && !pwrite) begin
        if (difference != 32'(1) << CONFIG_TIERS) plain_mismatches++;
        difference = '0;
      end
      if (pready && paddr == APB_ADDR_W'(A_TIER_CTRL) && !pwrite) begin
        if (difference != 32'(tier_active) << 8) plain_mismatches++;
        difference = '0;
      end
      if (pready !== plain_pready || pslverr !== plain_pslverr || difference != '0 ||
          plain_cfg !== cfg_without_tiers || plain_swap_req !== swap_req ||
          plain_swap_tier_history !== swap_tier_history ||
          plain_swap_tier_flush !== swap_tier_flush || plain_irq !== irq) begin
        plain_mismatches++;
        if (plain_mismatches <= 5) begin
          $display("plain block differs at cycle %0d: paddr %h pready %b/%b prdata %h/%h", cycle,
                   paddr, pready, plain_pready, prdata, plain_prdata);
        end
      end
      plain_compared++;
    end
  end

  // Pulses driven in the access cycle of the next APB transfer
  logic [NUM_EVENTS-1:0] access_events = '0;
  bit access_fill_tile = 1'b0;
  logic [FAULT_W-1:0] access_faults = '0;
  bit access_cand_irq = 1'b0;
  int access_stage_cycles = 0;
  logic access_stage_bank = 1'b0;
  int access_stage_table = 1;

  // APB requester, which also takes the plain block's answer in the completing cycle
  logic [31:0] plain_rdata;
  logic plain_err;
  int last_waits;
  int last_access_cycle;
  int access_pulse_cycle = 0;
  bit back_to_back = 1'b0;

  task automatic drive_pulses(input int stage_left);
    events <= access_events;
    fill_tile <= access_fill_tile;
    faults <= access_faults;
    cand_irq <= access_cand_irq;
    if (stage_left > 0 && access_stage_table == 1) begin
      k1_rd.en   <= 1'b1;
      k1_rd.bank <= access_stage_bank;
      k1_rd.addr <= '0;
    end
    if (stage_left > 0 && access_stage_table == 4) begin
      dmf_rd.en   <= 1'b1;
      dmf_rd.bank <= access_stage_bank;
      dmf_rd.addr <= '0;
    end
  endtask

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int stage_left;
    int stage_cycles;
    // Start on the next edge, so that psel is never driven twice in one time step, unless the
    // setup phase must follow the last access at once
    if (!back_to_back) @(posedge clk);
    back_to_back = 1'b0;
    paddr <= APB_ADDR_W'(addr);
    pwrite <= write;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    stage_cycles = access_stage_cycles;
    stage_left   = stage_cycles;
    if (access_pulse_cycle == 0) drive_pulses(stage_left);
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (access_pulse_cycle == last_waits + 1) begin
        drive_pulses(stage_left);
      end else begin
        events <= '0;
        fill_tile <= 1'b0;
        faults <= '0;
        cand_irq <= 1'b0;
      end
      if (stage_left > 0) begin
        stage_left--;
        if (stage_left == 0) begin
          k1_rd.en  <= 1'b0;
          dmf_rd.en <= 1'b0;
        end
      end
      if (pready) break;
      last_waits++;
      if (last_waits > 50) break;
    end
    rdata = prdata;
    err = pslverr;
    plain_rdata = plain_pready ? plain_prdata : 'x;
    plain_err = plain_pready ? plain_pslverr : 1'bx;
    last_access_cycle = int'(cycle);
    psel <= 1'b0;
    penable <= 1'b0;
    access_events = '0;
    access_fill_tile = 1'b0;
    access_faults = '0;
    access_cand_irq = 1'b0;
    access_stage_cycles = 0;
    access_stage_table = 1;
    access_pulse_cycle = 0;

    // Check the wait states of every access
    if (addr == A_TBL_DATA && !write && !err) begin
      if (stage_cycles > 0) begin
        check(last_waits >= TABLE_READ_WAITS && last_waits <= MAX_WAITS, $sformatf(
              "%0d wait states at 0x%03h behind stage reads", last_waits, addr));
      end else begin
        check(last_waits == TABLE_READ_WAITS, $sformatf(
              "table read took %0d wait states, expected %0d", last_waits, TABLE_READ_WAITS));
      end
    end else begin
      check(last_waits == ACCESS_WAITS, $sformatf(
            "%s of 0x%03h took %0d wait states, expected %0d",
            write ? "write" : "read",
            addr,
            last_waits,
            ACCESS_WAITS
            ));
    end
  endtask

  // Wait states of a table read whose RAM is held by stage reads from the first access cycle
  function automatic int stage_delayed_waits(input int held);
    return TABLE_READ_WAITS + ((held >= TABLE_ISSUE_CYCLE) ? held - TABLE_ISSUE_CYCLE + 1 : 0);
  endfunction

  task automatic write_reg(input int addr, input logic [31:0] data, input bit expect_err = 0,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    check(err == expect_err, $sformatf(
          "write 0x%03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_reg(input int addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    check(err == expect_err, $sformatf(
          "read 0x%03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(data === value, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic apply_reset();
    psel <= 1'b0;
    penable <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!pready && !irq && !swap_req, "pready, irq and swap_req low in reset");
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Expected configuration from register values
  logic [31:0] model[int];

  function automatic logic [AXI_ADDR_W-1:0] base(input int lo_addr);
    return {model[lo_addr+4][7:0], model[lo_addr][31:12], 12'b0};
  endfunction

  task automatic check_cfg(input string what);
    cfg_t expected;
    expected = '0;
    expected.enable = model['h008][0];
    expected.beam_id = model['h01C][15:0];
    expected.resync_limit = model['h020][15:0];
    expected.stale_limit = model['h024][15:0];
    expected.spectrum_period = model['h028][23:0];
    expected.norm_alpha_shift = model['h02C][3:0];
    expected.norm_clip_sq = model['h02C][15:8];
    expected.sat_level = model['h02C][23:16];
    expected.norm_seed_var = model['h030][23:0];
    expected.kurt_low = model['h034][7:0];
    expected.kurt_high = model['h034][15:8];
    expected.zero_dm_sq = model['h034][23:16];
    expected.tm_base = base('h038);
    expected.tm_tiles = model['h040][15:0];
    expected.s1_base = base('h044);
    expected.s1_blocks = model['h04C][15:0];
    expected.cand_base = base('h050);
    expected.cand_records = model['h058][15:0];
    expected.cand_read_index = model['h05C][15:0];
    expected.starve_limit = model['h068][15:0];
    expected.mem_timeout = model['h06C][23:0];
    expected.bxs_min_count = model['h070][8:0];
    expected.bxs_clip = model['h070][23:16];
    expected.bxs_out_frac = model['h074][7:0];
    expected.mask_frac = model['h074][15:8];
    expected.clu_delta_dm = model['h078][7:0];
    expected.clu_delta_t = model['h078][15:8];
    expected.storm_limit = model['h078][31:16];
    expected.irq_count = model['h07C][7:0];
    expected.irq_time = model['h07C][31:8];
    expected.tier_enable = model[A_TIER_CTRL][NUM_TIERS-1:0];
    for (int t = 0; t < NUM_TIERS; t++) begin
      expected.tier_tm_base[t]   = base(A_TIER_RING + TIER_STRIDE * t);
      expected.tier_tm_tiles[t]  = model[A_TIER_RING+TIER_STRIDE*t+'h8][15:0];
      expected.tier_s1_base[t]   = base(A_TIER_RING + TIER_STRIDE * t + 'hC);
      expected.tier_s1_blocks[t] = model[A_TIER_RING+TIER_STRIDE*t+'h14][15:0];
    end
    check(cfg === expected, $sformatf("%s: cfg %h, expected %h", what, cfg, expected));
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Reset values and access types
  task automatic test_reset_values();
    $display("test: reset values");
    foreach (regs[i]) begin
      expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " reset value"});
      model[regs[i].addr] = regs[i].reset;
    end
    check_cfg("reset");
    expect_reg(A_TBL_ADDR, 0, "TBL_ADDR reset value");
  endtask

  task automatic test_access();
    logic [31:0] value;
    logic [ 3:0] strb;
    $display("test: register access and strobes");
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW && regs[i].addr != A_CTRL) begin
        write_reg(regs[i].addr, '1);
        expect_reg(regs[i].addr, regs[i].mask, {regs[i].name, " all ones"});
        write_reg(regs[i].addr, '0);
        expect_reg(regs[i].addr, '0, {regs[i].name, " all zeros"});
        value = $urandom;
        strb  = 4'($urandom_range(1, 15));
        write_reg(regs[i].addr, value, 0, strb);
        expect_reg(regs[i].addr, value & regs[i].mask & strobe_mask(strb), {
                   regs[i].name, " strobed write"});
        value = $urandom;
        write_reg(regs[i].addr, value);
        model[regs[i].addr] = value & regs[i].mask;
        expect_reg(regs[i].addr, model[regs[i].addr], {regs[i].name, " random"});
      end else if (regs[i].access == ACC_RO) begin
        write_reg(regs[i].addr, $urandom);
        expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " ignores writes"});
      end
    end
    check_cfg("after random writes");
    write_reg(A_TBL_SEL, 0);
    write_reg(A_TBL_ADDR, 0);
    model[A_TBL_SEL] = 0;
    model['h084] = 0;

    // ENABLE follows writes, SWAP and CLEAR_COUNTERS read 0
    write_reg(A_CTRL, 32'h1);
    expect_reg(A_CTRL, 32'h1, "CTRL.ENABLE set");
    model[A_CTRL] = 1;
    check_cfg("enabled");
    write_reg(A_CTRL, 32'h0, 0, 4'b0010);
    expect_reg(A_CTRL, 32'h1, "CTRL ignores a write without byte 0");
    write_reg(A_CTRL, 32'h0);
    model[A_CTRL] = 0;
    expect_reg(A_CTRL, 32'h0, "CTRL.ENABLE cleared");

    // Read-only status inputs
    cand_write_index <= 16'h1234;
    cand_sequence <= 32'hCAFE_0042;
    @(posedge clk);
    expect_reg(A_CAND_WRITE_INDEX, 32'h1234, "CAND_WRITE_INDEX follows the output unit");
    expect_reg(A_CAND_SEQUENCE, 32'hCAFE_0042, "CAND_SEQUENCE follows the output unit");
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    int addr;
    $display("test: PSLVERR cases");
    for (int n = 0; n < 200; n++) begin
      addr = (n < 100) ? $urandom_range('h1FF) : $urandom_range('hFFFF);
      if (!is_defined(addr)) begin
        write_reg(addr, $urandom, 1);
        read_reg(addr, data, 1);
      end
    end
    write_reg(A_UNUSED, '1, 1);
    write_reg(A_COUNT + 4 * NUM_COUNTERS, '1, 1);
    read_reg(A_COUNT + 4 * NUM_COUNTERS, data, 1);
    read_reg('h001, data, 1);
    read_reg('h102, data, 1);

    // Undefined writes change nothing
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW)
        expect_reg(regs[i].addr, model[regs[i].addr], {regs[i].name, " unchanged by refused writes"
                   });
    end

    // Ring and size registers only while idle
    ingest_idle <= 1'b0;
    @(posedge clk);
    expect_reg(A_STATUS, 32'h8, "STATUS with ingest busy");
    foreach (regs[i]) begin
      if (regs[i].ring) begin
        write_reg(regs[i].addr, ~model[regs[i].addr], 1);
        expect_reg(regs[i].addr, model[regs[i].addr], {regs[i].name, " refused while busy"});
      end
    end
    write_reg(A_CAND_READ_INDEX, 32'h5);
    model[A_CAND_READ_INDEX] = 5;
    expect_reg(A_CAND_READ_INDEX, 32'h5, "CAND_READ_INDEX writable while busy");
    ingest_idle <= 1'b1;
    mem_idle <= 1'b0;
    @(posedge clk);
    write_reg(A_TM_TILES, 32'h99, 1);
    mem_idle <= 1'b1;
    seq_idle <= 1'b0;
    @(posedge clk);
    write_reg(A_CAND_RECORDS, 32'h99, 1);
    seq_idle <= 1'b1;
    write_reg(A_CTRL, 32'h1);
    expect_reg(A_STATUS, 32'h0, "STATUS not idle while enabled");
    write_reg(A_S1_BLOCKS, 32'h77, 1);
    write_reg(A_CTRL, 32'h0);
    write_reg(A_TM_TILES, 32'h48);
    model[A_TM_TILES] = 32'h48;
    expect_reg(A_TM_TILES, 32'h48, "TM_TILES written while idle");
    check_cfg("after refused ring writes");
  endtask

  // Interrupt status, faults and the interrupt line
  task automatic test_interrupts();
    logic [31:0] data;
    $display("test: interrupt status and faults");
    write_reg(A_IRQ_ENABLE, 32'h0);
    model[A_IRQ_ENABLE] = 0;
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      faults <= FAULT_W'(1) << bit_index;
      @(posedge clk);
      faults <= '0;
      @(posedge clk);
    end
    expect_reg(A_FAULTS, 32'h3F, "every fault bit sticky");
    expect_reg(A_IRQ_STATUS, 32'h2, "IRQ_STATUS.FAULT set by faults");
    check(!irq, "irq low with IRQ_ENABLE 0");
    write_reg(A_IRQ_ENABLE, 32'h2);
    @(posedge clk);
    check(irq, "irq high with FAULT enabled");
    write_reg(A_FAULTS, 32'h05);
    expect_reg(A_FAULTS, 32'h3A, "FAULTS W1C clears only the written bits");
    write_reg(A_IRQ_STATUS, 32'h2);
    expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS.FAULT cleared");
    @(posedge clk);
    check(!irq, "irq low after clear");

    // New event wins over a clear in the completing cycle, and is cleared a cycle earlier
    access_faults = FAULT_W'(1) << FAULT_TABLE;
    access_pulse_cycle = ACCESS_WAITS;
    write_reg(A_FAULTS, 32'h3F);
    expect_reg(A_FAULTS, 32'h10, "FAULTS bit set in the clear cycle stays set");
    access_cand_irq = 1'b1;
    access_pulse_cycle = ACCESS_WAITS;
    write_reg(A_IRQ_STATUS, 32'h1);
    expect_reg(A_IRQ_STATUS, 32'h3, "IRQ_STATUS.CAND set in the clear cycle stays set");
    write_reg(A_IRQ_STATUS, 32'hF);
    write_reg(A_FAULTS, 32'h3F);
    access_faults = FAULT_W'(1) << FAULT_TABLE;
    write_reg(A_FAULTS, 32'h3F);
    expect_reg(A_FAULTS, 32'h0, "FAULTS bit set in the first access cycle of a clear is cleared");
    access_cand_irq = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h1);
    expect_reg(A_IRQ_STATUS, 32'h2, "IRQ_STATUS.CAND set in the first access cycle is cleared");
    write_reg(A_IRQ_STATUS, 32'hF);

    // Candidate and veto bits
    cand_irq <= 1'b1;
    @(posedge clk);
    cand_irq <= 1'b0;
    events[int'(EV_VETO)] <= 1'b1;
    @(posedge clk);
    events <= '0;
    @(posedge clk);
    expect_reg(A_IRQ_STATUS, 32'h9, "IRQ_STATUS.CAND and VETO");
    write_reg(A_IRQ_ENABLE, 32'h8);
    @(posedge clk);
    check(irq, "irq from VETO");
    write_reg(A_IRQ_ENABLE, 32'h4);
    @(posedge clk);
    check(!irq, "irq masked");
    write_reg(A_IRQ_STATUS, 32'h9);
    expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    write_reg(A_IRQ_ENABLE, 32'h0);
    model[A_IRQ_ENABLE] = 0;
    read_reg(A_IRQ_STATUS, data);
  endtask

  // Counters
  int expected_count[NUM_EVENTS];

  task automatic clear_counters();
    write_reg(A_CTRL, 32'h4);
    foreach (expected_count[k]) expected_count[k] = 0;
  endtask

  task automatic read_counters(input string what);
    for (int k = 0; k < NUM_EVENTS; k++) begin
      expect_reg(A_COUNT + 4 * k, expected_count[k], $sformatf("%s: COUNT[%0d]", what, k));
    end
  endtask

  task automatic test_counters();
    logic [31:0] data;
    logic [NUM_EVENTS-1:0] pulse;
    int k;
    $display("test: counters");
    clear_counters();
    read_counters("cleared");
    for (int n = 0; n < 500; n++) begin
      pulse = NUM_EVENTS'({$urandom, $urandom}) & NUM_EVENTS'({$urandom, $urandom});
      events <= pulse;
      for (int j = 0; j < NUM_EVENTS; j++) expected_count[j] += int'(pulse[j]);
      @(posedge clk);
    end
    events <= '0;
    @(posedge clk);
    read_counters("random events");

    // Read and increment in the first access cycle, then in the completing cycle
    k = int'(EV_HITS);
    access_events = NUM_EVENTS'(1) << k;
    expect_reg(A_COUNT + 4 * k, expected_count[k],
               "counter read returns the value before its increment");
    expected_count[k]++;
    expect_reg(A_COUNT + 4 * k, expected_count[k], "increment in the read cycle kept");
    access_events = NUM_EVENTS'(1) << k;
    access_pulse_cycle = ACCESS_WAITS;
    expect_reg(A_COUNT + 4 * k, expected_count[k],
               "counter read ignores an increment in its completing cycle");
    expected_count[k]++;
    expect_reg(A_COUNT + 4 * k, expected_count[k], "increment in the completing cycle kept");

    // Clear and increment in the completing cycle, and an increment a cycle earlier
    access_events = NUM_EVENTS'(1) << int'(EV_CRC_ERROR);
    access_pulse_cycle = ACCESS_WAITS;
    write_reg(A_CTRL, 32'h4);
    expect_reg(A_COUNT, 0, "clear wins over an increment in the same cycle");
    access_events = NUM_EVENTS'(1) << int'(EV_CRC_ERROR);
    write_reg(A_CTRL, 32'h4);
    expect_reg(A_COUNT, 0, "increment in the first access cycle of a clear is cleared");
    foreach (expected_count[j]) expected_count[j] = 0;
    read_counters("after clear");
    expect_reg(A_CTRL, 32'h0, "CLEAR_COUNTERS reads 0");

    // Force a counter near the limit to reach saturation
    k = int'(EV_PACKETS);
    force dut.u_counters.g_counter[10].value = 32'hFFFF_FFFD;
    @(posedge clk);
    release dut.u_counters.g_counter[10].value;
    for (int n = 0; n < 5; n++) begin
      events[k] <= 1'b1;
      @(posedge clk);
    end
    events <= '0;
    @(posedge clk);
    expect_reg(A_COUNT + 4 * k, 32'hFFFF_FFFF, "counter saturates");
    expect_reg(A_COUNT + 4 * (k + 1), 0, "neighbour counter untouched");
    events[k] <= 1'b1;
    @(posedge clk);
    events <= '0;
    expect_reg(A_COUNT + 4 * k, 32'hFFFF_FFFF, "saturated counter holds");
    clear_counters();
    read_counters("after clearing a saturated counter");
    read_reg(A_COUNT, data);
    write_reg(A_IRQ_STATUS, 32'hF);
    expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS clear after the counter test");
  endtask

  // Kurtosis count after one cycle: a tile of fills adds one per channel, and the sum stops at
  // the limit
  function automatic longint kurtosis_after(input longint count, input bit tile, input bit single);
    longint sum;
    sum = count + (tile ? longint'(NUM_CHANNELS) : 0) + longint'(single);
    return sum > COUNT_LIMIT ? COUNT_LIMIT : sum;
  endfunction

  // Drive the tile flag and the single kurtosis event for one cycle
  task automatic pulse_kurtosis(input bit tile, input bit single);
    fill_tile <= tile;
    events[KURTOSIS] <= single;
    @(posedge clk);
    fill_tile <= 1'b0;
    events[KURTOSIS] <= 1'b0;
  endtask

  // Set the kurtosis counter near the limit. The force reads a static copy of the value,
  // because a force cannot refer to an automatic variable.
  task automatic force_kurtosis(input logic [31:0] value);
    static logic [31:0] preset;
    preset = value;
    force dut.u_counters.g_counter[KURTOSIS].value = preset;
    @(posedge clk);
    release dut.u_counters.g_counter[KURTOSIS].value;
  endtask

  task automatic test_fill_tile();
    longint want;
    bit tile;
    bit single;
    $display("test: kurtosis counter with tiles of fills");
    clear_counters();

    // A tile of fills alone, with the single event of its cycle, and between single events
    want = kurtosis_after(0, 1'b1, 1'b0);
    pulse_kurtosis(1'b1, 1'b0);
    expected_count[KURTOSIS] = int'(want);
    read_counters("one tile of fills");
    want = kurtosis_after(want, 1'b1, 1'b1);
    pulse_kurtosis(1'b1, 1'b1);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills with a single event");
    for (int n = 0; n < 6; n++) begin
      tile   = n % 3 != 0;
      single = n % 2 == 0;
      want   = kurtosis_after(want, tile, single);
      fill_tile <= tile;
      events[KURTOSIS] <= single;
      @(posedge clk);
    end
    fill_tile <= 1'b0;
    events[KURTOSIS] <= 1'b0;
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tiles of fills back to back with single events");
    expected_count[KURTOSIS] = int'(want);
    read_counters("tiles of fills, other counters");

    // Near the limit
    want = COUNT_LIMIT - NUM_CHANNELS - 1;
    force_kurtosis(32'(want));
    want = kurtosis_after(want, 1'b1, 1'b0);
    pulse_kurtosis(1'b1, 1'b0);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills one below the limit");
    want = kurtosis_after(want, 1'b1, 1'b1);
    pulse_kurtosis(1'b1, 1'b1);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills saturates");
    want = COUNT_LIMIT - NUM_CHANNELS;
    force_kurtosis(32'(want));
    want = kurtosis_after(want, 1'b1, 1'b0);
    pulse_kurtosis(1'b1, 1'b0);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills reaches the limit exactly");
    want = COUNT_LIMIT - NUM_CHANNELS;
    force_kurtosis(32'(want));
    want = kurtosis_after(want, 1'b1, 1'b1);
    pulse_kurtosis(1'b1, 1'b1);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "single event one past the limit saturates");
    want = COUNT_LIMIT - NUM_CHANNELS / 2;
    force_kurtosis(32'(want));
    want = kurtosis_after(want, 1'b1, 1'b0);
    pulse_kurtosis(1'b1, 1'b0);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills far past the limit saturates");
    want = kurtosis_after(want, 1'b1, 1'b1);
    pulse_kurtosis(1'b1, 1'b1);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "saturated counter holds");

    // Clear wins in the completing cycle and in the first access cycle
    access_fill_tile = 1'b1;
    access_events = NUM_EVENTS'(1) << KURTOSIS;
    access_pulse_cycle = ACCESS_WAITS;
    write_reg(A_CTRL, 32'h4);
    expect_reg(A_COUNT + 4 * KURTOSIS, 0, "clear wins over a tile of fills in the same cycle");
    force_kurtosis(32'(COUNT_LIMIT));
    access_fill_tile = 1'b1;
    write_reg(A_CTRL, 32'h4);
    expect_reg(A_COUNT + 4 * KURTOSIS, 0, "tile of fills in the first access cycle of a clear");

    // Counting starts again, and a read returns the count before the add of its cycle
    want = kurtosis_after(0, 1'b1, 1'b0);
    pulse_kurtosis(1'b1, 1'b0);
    access_fill_tile = 1'b1;
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "read before a tile of fills in its cycle");
    want = kurtosis_after(want, 1'b1, 1'b0);
    expect_reg(A_COUNT + 4 * KURTOSIS, 32'(want), "tile of fills in the read cycle kept");
    foreach (expected_count[k]) expected_count[k] = 0;
    expected_count[KURTOSIS] = int'(want);
    read_counters("after the tiles of fills");
    clear_counters();
    read_counters("after clearing the tiles of fills");
  endtask

  // Tables
  localparam int RESET_TABLES[4] = '{1, 4, 3, 0};
  logic [15:0] table_model[2][NUM_TABLES][1024];

  // Tier tables, apart from the base model: [bank][tier - 1][table][entry]
  logic [15:0] tier_model[2][NUM_TIERS][NUM_TABLES][NUM_TIER_DMS];
  bit tier_loaded[2][NUM_TIERS][NUM_TABLES];
  bit loaded[2][NUM_TABLES];
  bit history_expected;
  bit flush_expected;

  function automatic int table_entries(input int sel);
    case (sel)
      0: return NUM_CHANNELS;
      1: return NUM_CHANNELS;
      2: return NUM_SUBBANDS;
      3: return NUM_COARSE;
      4: return NUM_DMS;
      5: return NUM_WIDTHS;
      default: return 0;
    endcase
  endfunction

  function automatic logic [15:0] entry_mask(input int sel);
    return (sel == 0) ? 16'h1 : 16'hFFFF;
  endfunction

  // TBL_SEL value naming a table and a tier
  function automatic logic [31:0] table_select(input int sel, input int tier);
    return 32'(sel) | (32'(tier) << TIER_TBL_SHIFT);
  endfunction

  task automatic load_table(input int bank, input int sel);
    logic [15:0] value;
    write_reg(A_TBL_SEL, sel);
    write_reg(A_TBL_ADDR, 0);
    for (int e = 0; e < table_entries(sel); e++) begin
      value = 16'($urandom);
      write_reg(A_TBL_DATA, {16'($urandom), value});
      table_model[bank][sel][e] = value & entry_mask(sel);
    end
    expect_reg(A_TBL_ADDR, table_entries(sel), "TBL_ADDR after a full load");
    loaded[bank][sel] = 1'b1;
    if (sel == 1 || sel == 3) history_expected = 1'b1;
    if (sel == 2 || sel == 4) flush_expected = 1'b1;
  endtask

  task automatic verify_table(input int bank, input int sel, input string what);
    write_reg(A_TBL_SEL, sel);
    write_reg(A_TBL_ADDR, 0);
    for (int e = 0; e < table_entries(sel); e++) begin
      expect_reg(A_TBL_DATA, 32'(table_model[bank][sel][e]), $sformatf(
                 "%s: table %0d entry %0d", what, sel, e));
    end
  endtask

  // Read a stage port, data two cycles after en
  localparam int SWEEP_PORT = 6;

  task automatic stage_read(input int sel, input int bank, input int addr, output logic [15:0] data,
                            input int tier = 0);
    case (sel)
      0: begin
        chmask_rd.en   <= 1'b1;
        chmask_rd.bank <= 1'(bank);
        chmask_rd.addr <= GROUP_W'(addr);
      end
      1: begin
        k1_rd.en   <= 1'b1;
        k1_rd.bank <= 1'(bank);
        k1_rd.addr <= CHAN_W'(addr);
      end
      2: begin
        k2_rd.en   <= 1'b1;
        k2_rd.bank <= 1'(bank);
        k2_rd.addr <= SUBBAND_W'(addr);
      end
      3: begin
        dmc_rd.en   <= 1'b1;
        dmc_rd.bank <= 1'(bank);
        dmc_rd.addr <= {TIER_W'(tier), COARSE_W'(addr)};
      end
      4: begin
        dmf_rd.en   <= 1'b1;
        dmf_rd.bank <= 1'(bank);
        dmf_rd.addr <= {TIER_W'(tier), DM_W'(addr)};
      end
      SWEEP_PORT: begin
        dmc_sweep_rd.en   <= 1'b1;
        dmc_sweep_rd.bank <= 1'(bank);
        dmc_sweep_rd.addr <= {TIER_W'(tier), COARSE_W'(addr)};
      end
      default: begin
        thresh_rd.en   <= 1'b1;
        thresh_rd.bank <= 1'(bank);
        thresh_rd.addr <= {TIER_W'(tier), WIDTH_CODE_W'(addr)};
      end
    endcase
    @(posedge clk);
    chmask_rd.en <= 1'b0;
    k1_rd.en <= 1'b0;
    k2_rd.en <= 1'b0;
    dmc_rd.en <= 1'b0;
    dmf_rd.en <= 1'b0;
    thresh_rd.en <= 1'b0;
    dmc_sweep_rd.en <= 1'b0;
    repeat (2) @(posedge clk);
    case (sel)
      0: data = 16'(chmask_rd.data);
      1: data = k1_rd.data;
      2: data = k2_rd.data;
      3: data = dmc_rd.data;
      4: data = dmf_rd.data;
      SWEEP_PORT: data = dmc_sweep_rd.data;
      default: data = thresh_rd.data;
    endcase
  endtask

  task automatic verify_stage_ports(input int bank, input string what);
    logic [15:0] data;
    logic [15:0] expected;
    for (int sel = 0; sel < NUM_TABLES; sel++) begin
      int entries;
      if (!loaded[bank][sel]) continue;
      entries = (sel == 0) ? NUM_GROUPS : table_entries(sel);
      for (int e = 0; e < entries; e++) begin
        stage_read(sel, bank, e, data);
        if (sel == 0) begin
          expected = '0;
          for (int lane = 0; lane < GROUP_CHANNELS; lane++) begin
            expected[lane] = table_model[bank][0][8*e+lane][0];
          end
        end else begin
          expected = table_model[bank][sel][e];
        end
        check(data === expected, $sformatf(
              "%s: stage port of table %0d, bank %0d, entry %0d: %h, expected %h",
              what,
              sel,
              bank,
              e,
              data,
              expected
              ));
        if (sel == 3) begin
          stage_read(SWEEP_PORT, bank, e, data);
          check(data === expected, $sformatf(
                "%s: sweep port of DMC, bank %0d, entry %0d: %h, expected %h",
                what,
                bank,
                e,
                data,
                expected
                ));
        end
      end
    end

    // Sweep port past the last coarse DM, and the top K1 entry
    if (loaded[bank][3]) begin
      stage_read(SWEEP_PORT, bank, NUM_COARSE, data);
      check(data === '0, $sformatf("%s: sweep port past the last coarse DM gave %h", what, data));
    end
    if (loaded[bank][1]) begin
      check(k1_top[bank] === table_model[bank][1][NUM_CHANNELS-1], $sformatf(
            "%s: k1_top of bank %0d %h, expected %h",
            what,
            bank,
            k1_top[bank],
            table_model[bank][1][NUM_CHANNELS-1]
            ));
    end
  endtask

  // Answer swap requests like the sequencer
  int swap_busy_cycles;
  int swap_requests;
  bit swap_history_seen;
  bit swap_flush_seen;
  logic [NUM_TIERS-1:0] tier_history_seen;
  logic [NUM_TIERS-1:0] tier_flush_seen;

  always @(posedge clk) begin
    if (swap_req) begin
      swap_requests++;
      swap_history_seen = swap_history;
      swap_flush_seen   = swap_flush;
      tier_history_seen = swap_tier_history;
      tier_flush_seen   = swap_tier_flush;
      if (swap_busy_cycles > 0) begin
        swap_busy <= 1'b1;
        fork
          begin
            repeat (swap_busy_cycles) @(posedge clk);
            swap_busy <= 1'b0;
          end
        join_none
      end
    end
  end

  task automatic test_tables();
    logic [31:0] data;
    bit err;
    int requests_before;
    int expected_waits;
    $display("test: table load and read-back, bank 1");
    history_expected = 1'b0;
    flush_expected   = 1'b0;
    for (int sel = 0; sel < NUM_TABLES; sel++) load_table(1, sel);
    for (int sel = 0; sel < NUM_TABLES; sel++) verify_table(1, sel, "bank 1 read-back");
    expect_reg(A_STATUS, 32'h1, "STATUS before the first swap");

    // Stage reads of the host bank take the RAM port first, from the issue cycle on
    for (int held = 1; held <= 3; held++) begin
      write_reg(A_TBL_SEL, 1);
      write_reg(A_TBL_ADDR, 5);
      access_stage_cycles = held;
      access_stage_bank = 1'b1;
      expected_waits = stage_delayed_waits(held);
      expect_reg(A_TBL_DATA, 32'(table_model[1][1][5]), $sformatf(
                 "K1 read-back behind %0d stage reads", held));
      check(last_waits == expected_waits, $sformatf(
            "K1 read-back behind %0d stage reads took %0d wait states, expected %0d",
            held,
            last_waits,
            expected_waits
            ));
      write_reg(A_TBL_SEL, 4);
      write_reg(A_TBL_ADDR, 9);
      access_stage_cycles = held;
      access_stage_bank   = 1'b1;
      access_stage_table  = 4;
      expect_reg(A_TBL_DATA, 32'(table_model[1][4][9]), $sformatf(
                 "DMF read-back behind %0d stage reads", held));
      check(last_waits == expected_waits, $sformatf(
            "DMF read-back behind %0d stage reads took %0d wait states, expected %0d",
            held,
            last_waits,
            expected_waits
            ));
    end

    // Out of range and undefined tables
    write_reg(A_TBL_SEL, 2);
    write_reg(A_TBL_ADDR, NUM_SUBBANDS);
    write_reg(A_TBL_DATA, 32'h1234, 1);
    read_reg(A_TBL_DATA, data, 1);
    expect_reg(A_TBL_ADDR, NUM_SUBBANDS, "TBL_ADDR holds after a refused access");
    write_reg(A_TBL_SEL, 6);
    write_reg(A_TBL_ADDR, 0);
    write_reg(A_TBL_DATA, 32'h1234, 1);
    read_reg(A_TBL_DATA, data, 1);
    write_reg(A_TBL_SEL, 5);
    write_reg(A_TBL_ADDR, NUM_WIDTHS);
    read_reg(A_TBL_DATA, data, 1);

    $display("test: swap with a busy sequencer");
    swap_busy_cycles = 40;
    requests_before  = swap_requests;
    write_reg(A_CTRL, 32'h2);
    repeat (2) @(posedge clk);
    check(swap_requests == requests_before + 1, "one swap request per CTRL.SWAP write");
    check(swap_history_seen == history_expected, "swap_history after K1 and DMC loads");
    check(swap_flush_seen == flush_expected, "swap_flush after K2 and DMF loads");
    expect_reg(A_STATUS, 32'h3, "STATUS.SWAP_BUSY while the sequencer is busy");
    write_reg(A_TBL_SEL, 4);
    write_reg(A_TBL_ADDR, 3);
    write_reg(A_TBL_DATA, 32'hBEEF, 1);
    read_reg(A_TBL_DATA, data, 1);
    expect_reg(A_TBL_ADDR, 3, "TBL_ADDR holds while busy");
    write_reg(A_CTRL, 32'h2);
    repeat (50) @(posedge clk);
    check(swap_requests == requests_before + 1, "CTRL.SWAP ignored while busy");
    expect_reg(A_STATUS, 32'h5, "ACTIVE_BANK 1 after the swap");
    expect_reg(A_IRQ_STATUS, 32'h4, "IRQ_STATUS.SWAP_DONE");
    write_reg(A_IRQ_STATUS, 32'h4);
    verify_stage_ports(1, "active bank 1");

    $display("test: table load and read-back, bank 0");
    history_expected = 1'b0;
    flush_expected   = 1'b0;
    for (int sel = 0; sel < NUM_TABLES; sel++) if (sel != 1 && sel != 3) load_table(0, sel);
    write_reg(A_TBL_SEL, 3);
    write_reg(A_TBL_ADDR, 2);
    read_reg(A_TBL_DATA, data);
    expect_reg(A_TBL_ADDR, 3, "TBL_ADDR increments on reads");
    for (int sel = 0; sel < NUM_TABLES; sel++)
      if (sel != 1 && sel != 3) verify_table(0, sel, "bank 0 read-back");
    verify_stage_ports(1, "bank 1 after bank 0 writes");

    $display("test: swap answered at once");
    swap_busy_cycles = 0;
    requests_before  = swap_requests;
    write_reg(A_CTRL, 32'h3);
    model[A_CTRL] = 1;
    repeat (2) @(posedge clk);
    check(swap_requests == requests_before + 1, "swap request answered at once");
    check(swap_history_seen == 1'b0, "no swap_history without K1 or DMC writes");
    check(swap_flush_seen == flush_expected, "swap_flush after K2 and DMF loads of bank 0");
    repeat (3) @(posedge clk);
    expect_reg(A_STATUS, 32'h0, "ACTIVE_BANK 0 after the second swap, enabled");
    expect_reg(A_IRQ_STATUS, 32'h4, "IRQ_STATUS.SWAP_DONE again");
    write_reg(A_CTRL, 32'h0);
    model[A_CTRL] = 0;
    verify_stage_ports(0, "active bank 0");
    verify_stage_ports(1, "inactive bank 1");
    verify_table(1, 2, "bank 1 read-back after the second swap");

    // K1 writes mark the history
    history_expected = 1'b0;
    write_reg(A_TBL_SEL, 1);
    write_reg(A_TBL_ADDR, 7);
    write_reg(A_TBL_DATA, 32'h0042);
    table_model[1][1][7] = 16'h0042;

    // A write of the top K1 entry reaches k1_top
    write_reg(A_TBL_ADDR, NUM_CHANNELS - 1);
    write_reg(A_TBL_DATA, 32'h5A5A_1357);
    table_model[1][1][NUM_CHANNELS-1] = 16'h1357;
    @(posedge clk);
    check(k1_top[1] === 16'h1357, $sformatf(
          "k1_top of bank 1 %h after one write, expected 1357", k1_top[1]));
    expect_reg(A_TBL_ADDR, NUM_CHANNELS, "TBL_ADDR after the top K1 entry");
    swap_busy_cycles = 5;
    write_reg(A_CTRL, 32'h2);
    repeat (2) @(posedge clk);
    check(swap_history_seen == 1'b1, "swap_history after one K1 write");
    check(swap_flush_seen == 1'b0, "no swap_flush after a K1 write alone");
    repeat (10) @(posedge clk);
    verify_stage_ports(1, "bank 1 after a single K1 write");
    apb(1'b0, A_IRQ_STATUS, '0, '0, data, err);
  endtask

  // Swap with single DMF, K2 and threshold writes
  task automatic swap_after_write(input int sel, input bit flush, input string what);
    logic [15:0] value;
    int bank;
    logic [31:0] data;
    bit err;
    read_reg(A_STATUS, data);
    bank  = data[2] ? 0 : 1;
    value = 16'($urandom);
    write_reg(A_TBL_SEL, sel);
    write_reg(A_TBL_ADDR, 1);
    write_reg(A_TBL_DATA, 32'(value));
    table_model[bank][sel][1] = value & entry_mask(sel);
    loaded[bank][sel] = 1'b1;
    swap_busy_cycles = 3;
    write_reg(A_CTRL, 32'h2);
    repeat (2) @(posedge clk);
    check(swap_flush_seen == flush, $sformatf("swap_flush %0b after %s", swap_flush_seen, what));
    check(swap_history_seen == 1'b0, $sformatf("no swap_history after %s", what));
    repeat (10) @(posedge clk);
    apb(1'b0, A_IRQ_STATUS, '0, '0, data, err);
    write_reg(A_IRQ_STATUS, 32'h4);
  endtask

  task automatic test_swap_flush();
    $display("test: swap flush after DMF and K2 writes");
    swap_after_write(4, 1'b1, "one DMF write");
    swap_after_write(2, 1'b1, "one K2 write");
    swap_after_write(5, 1'b0, "one threshold write");
    swap_after_write(0, 1'b0, "one channel mask write");
  endtask

  // Watch the enable seen by the pipeline for some cycles
  task automatic watch_enable(input int cycles, input bit expected, input string what);
    int wrong = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (cfg.enable !== expected) wrong++;
    end
    check(wrong == 0, $sformatf(
          "%s: cfg.enable not %0b in %0d of %0d cycles", what, expected, wrong, cycles));
  endtask

  // Stage reads of K1 and DMF in every cycle, checked two cycles later against the model
  bit stream_on = 1'b0;
  int stream_addr = -1;
  bit stream_watch = 1'b0;
  logic stream_bank = 1'b0;
  int stream_reads = 0;
  int stream_checked = 0;
  int stream_errors = 0;
  bit k1_probe_valid[2];
  bit dmf_probe_valid[2];
  int k1_probe_addr[2];
  int dmf_probe_addr[2];
  logic k1_probe_bank[2];
  logic dmf_probe_bank[2];

  always @(posedge clk) begin
    if (k1_probe_valid[1]) begin
      stream_checked++;
      if (k1_rd.data !== table_model[k1_probe_bank[1]][1][k1_probe_addr[1]]) stream_errors++;
    end
    if (dmf_probe_valid[1]) begin
      stream_checked++;
      if (dmf_rd.data !== table_model[dmf_probe_bank[1]][4][dmf_probe_addr[1]]) stream_errors++;
    end
    k1_probe_valid[1]  = k1_probe_valid[0];
    k1_probe_bank[1]   = k1_probe_bank[0];
    k1_probe_addr[1]   = k1_probe_addr[0];
    dmf_probe_valid[1] = dmf_probe_valid[0];
    dmf_probe_bank[1]  = dmf_probe_bank[0];
    dmf_probe_addr[1]  = dmf_probe_addr[0];
    k1_probe_valid[0]  = stream_watch && k1_rd.en;
    k1_probe_bank[0]   = k1_rd.bank;
    k1_probe_addr[0]   = int'(k1_rd.addr);
    dmf_probe_valid[0] = stream_watch && dmf_rd.en;
    dmf_probe_bank[0]  = dmf_rd.bank;
    dmf_probe_addr[0]  = int'(dmf_rd.addr);
    stream_reads += int'(k1_probe_valid[0]) + int'(dmf_probe_valid[0]);
    if (stream_on) begin
      k1_rd.en <= 1'b1;
      k1_rd.bank <= stream_bank;
      k1_rd.addr <= CHAN_W'((stream_addr >= 0) ? stream_addr : $urandom_range(NUM_CHANNELS - 1));
      dmf_rd.en <= 1'b1;
      dmf_rd.bank <= stream_bank;
      dmf_rd.addr <= DM_W'((stream_addr >= 0) ? stream_addr : $urandom_range(NUM_DMS - 1));
    end
  end

  task automatic test_stage_full_rate();
    logic [31:0] data;
    int active;
    int host;
    int quiet_waits;
    logic [15:0] entry;
    $display("test: stage reads at full rate beside table loads and read-back");
    read_reg(A_STATUS, data);
    host = data[2] ? 0 : 1;
    load_table(host, 1);
    load_table(host, 4);
    swap_busy_cycles = 0;
    write_reg(A_CTRL, 32'h2);
    repeat (5) @(posedge clk);
    read_reg(A_STATUS, data);
    active = data[2] ? 1 : 0;
    check(active == host, "swap to the loaded bank");
    host = 1 - active;
    write_reg(A_IRQ_STATUS, 32'h4);

    // Read-back wait states without stage traffic
    write_reg(A_TBL_SEL, 1);
    write_reg(A_TBL_ADDR, 0);
    read_reg(A_TBL_DATA, data);
    quiet_waits = last_waits;

    stream_bank = 1'(active);
    stream_on = 1'b1;
    stream_watch = 1'b1;
    load_table(host, 1);
    load_table(host, 4);
    for (int sel = 1; sel <= 4; sel += 3) begin
      write_reg(A_TBL_SEL, sel);
      write_reg(A_TBL_ADDR, 0);
      for (int e = 0; e < table_entries(sel); e++) begin
        expect_reg(A_TBL_DATA, 32'(table_model[host][sel][e]), $sformatf(
                   "read-back of table %0d entry %0d beside stage reads", sel, e));
        check(last_waits == quiet_waits, $sformatf(
              "read-back beside stage reads of the other bank took %0d wait states, %0d without",
              last_waits,
              quiet_waits
              ));
      end
    end
    @(posedge clk);
    stream_on = 1'b0;
    k1_rd.en  <= 1'b0;
    dmf_rd.en <= 1'b0;
    repeat (4) @(posedge clk);
    stream_watch = 1'b0;
    check(stream_errors == 0 && stream_checked == stream_reads && stream_reads > 4 * NUM_CHANNELS,
          $sformatf(
          "%0d stage reads, %0d checked, %0d wrong", stream_reads, stream_checked, stream_errors));
    $display("stage reads at full rate: %0d checked, %0d wrong", stream_checked, stream_errors);

    // A width code past the last threshold reads as zero on both sides
    stage_read(5, active, NUM_WIDTHS, entry);
    check(entry === '0, $sformatf("stage threshold read past the last width gave %h", entry));
    stage_read(5, host, NUM_WIDTHS, entry);
    check(entry === '0, $sformatf("stage threshold read past the last width gave %h", entry));
  endtask

  // Stage reads at full rate across a swap, with table writes refused until it is done
  task automatic test_swap_crossing();
    logic [31:0] data;
    logic [15:0] value;
    logic [15:0] entry;
    bit err;
    int old_active;
    int new_active;
    int refused;
    $display("test: stage reads at full rate across a swap, table writes at its end");
    read_reg(A_STATUS, data);
    old_active = data[2] ? 1 : 0;
    new_active = 1 - old_active;
    load_table(new_active, 1);
    load_table(new_active, 4);
    stream_reads = 0;
    stream_checked = 0;
    stream_errors = 0;

    // Read the active bank, then switch to the new one as soon as the swap is requested
    stream_bank = 1'(old_active);
    stream_on = 1'b1;
    stream_watch = 1'b1;
    write_reg(A_TBL_SEL, 1);
    write_reg(A_TBL_ADDR, 3);
    swap_busy_cycles = 30;
    write_reg(A_CTRL, 32'h2);
    stream_bank = 1'(new_active);

    // Write K1 entry 3 until a write is taken, which is the first after the swap
    refused = 0;
    do begin
      value = 16'($urandom);
      apb(1'b1, A_TBL_DATA, 32'(value), 4'hF, data, err);
      if (err) refused++;
    end while (err && refused < 100);
    table_model[old_active][1][3] = value;
    $display("  %0d table writes refused during the swap", refused);
    check(refused > 0 && !err, $sformatf("%0d writes refused, last PSLVERR %0b", refused, err));
    read_reg(A_STATUS, data);
    check(data[2] == 1'(new_active) && !data[1], $sformatf(
          "STATUS %h after the first accepted table write", data));
    expect_reg(A_TBL_ADDR, 4, "TBL_ADDR after refused writes and one accepted");

    // Load the rest of the old bank beside the stage reads, and read it back
    for (int e = 4; e < table_entries(1); e++) begin
      value = 16'($urandom);
      write_reg(A_TBL_DATA, 32'(value));
      table_model[old_active][1][e] = value;
    end
    load_table(old_active, 4);
    verify_table(old_active, 1, "old active bank after the swap");
    verify_table(old_active, 4, "old active bank after the swap");

    @(posedge clk);
    stream_on = 1'b0;
    k1_rd.en  <= 1'b0;
    dmf_rd.en <= 1'b0;
    repeat (4) @(posedge clk);
    stream_watch = 1'b0;
    check(stream_errors == 0 && stream_checked == stream_reads && stream_reads > 4 * NUM_CHANNELS,
          $sformatf(
          "%0d stage reads across the swap, %0d checked, %0d wrong",
          stream_reads,
          stream_checked,
          stream_errors
          ));
    $display("  stage reads across the swap: %0d checked, %0d wrong", stream_checked,
             stream_errors);

    // Check that the refused writes left the new active bank as loaded
    stage_read(1, new_active, 3, entry);
    check(entry === table_model[new_active][1][3], $sformatf(
          "K1 entry 3 of the new active bank %h, expected %h", entry, table_model[new_active][1][3]
          ));
    swap_busy_cycles = 0;
    write_reg(A_IRQ_STATUS, 32'h4);
  endtask

  task automatic test_enable_hold();
    logic [31:0] status;
    $display("test: enable cleared and set again before idle");
    write_reg(A_CTRL, 32'h1);
    model[A_CTRL] = 1;
    ingest_idle <= 1'b0;
    watch_enable(5, 1'b1, "enabled and running");

    // Clear, then set again while the pipeline drains
    write_reg(A_CTRL, 32'h0);
    model[A_CTRL] = 0;
    @(posedge clk);
    watch_enable(5, 1'b0, "cleared while running");
    write_reg(A_CTRL, 32'h1);
    model[A_CTRL] = 1;
    expect_reg(A_CTRL, 32'h1, "CTRL.ENABLE reads back 1 during the drain");
    read_reg(A_STATUS, status);
    check(status[0] == 1'b0 && status[3] == 1'b1, $sformatf(
          "STATUS 0x%0h while draining with CTRL.ENABLE set, expected running and not idle", status
          ));
    watch_enable(20, 1'b0, "set again while ingest busy");
    ingest_idle <= 1'b1;
    mem_idle <= 1'b0;
    watch_enable(20, 1'b0, "set again while memory busy");
    mem_idle <= 1'b1;
    seq_idle <= 1'b0;
    watch_enable(20, 1'b0, "set again while blocks are in flight");

    // Follow CTRL.ENABLE once the pipeline is idle
    seq_idle <= 1'b1;
    repeat (2) @(posedge clk);
    watch_enable(5, 1'b1, "after the pipeline went idle");
    ingest_idle <= 1'b0;
    watch_enable(5, 1'b1, "running again");

    // A disable while idle releases the hold at once
    ingest_idle <= 1'b1;
    write_reg(A_CTRL, 32'h0);
    model[A_CTRL] = 0;
    @(posedge clk);
    watch_enable(3, 1'b0, "cleared while idle");
    write_reg(A_CTRL, 32'h1);
    model[A_CTRL] = 1;
    @(posedge clk);
    watch_enable(3, 1'b1, "set again after idle");

    // A clearing write without PSTRB[0] changes nothing
    ingest_idle <= 1'b0;
    write_reg(A_CTRL, 32'h0, 0, 4'hE);
    @(posedge clk);
    watch_enable(5, 1'b1, "write without PSTRB[0]");

    // The hold ends with a reset
    write_reg(A_CTRL, 32'h0);
    write_reg(A_CTRL, 32'h1);
    @(posedge clk);
    watch_enable(3, 1'b0, "set again before a reset");
    apply_reset();
    ingest_idle <= 1'b1;
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
    write_reg(A_CTRL, 32'h1);
    @(posedge clk);
    watch_enable(3, 1'b1, "set after a reset");
    write_reg(A_CTRL, 32'h0);
    model[A_CTRL] = 0;
    repeat (3) @(posedge clk);
    check_cfg("after the enable hold test");
  endtask

  // Drive one access and check the response in every access cycle
  task automatic timed_access(input bit write, input int addr, input logic [31:0] wdata,
                              input int waits, input logic [31:0] expected, input bit expect_err,
                              input string what);
    @(posedge clk);
    paddr <= APB_ADDR_W'(addr);
    pwrite <= write;
    pwdata <= wdata;
    pstrb <= write ? 4'hF : 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    for (int n = 1; n <= waits; n++) begin
      @(posedge clk);
      check(pready === 1'b0, $sformatf("%s: pready high in access cycle %0d", what, n));
    end
    @(posedge clk);
    check(pready === 1'b1, $sformatf("%s: pready low in access cycle %0d", what, waits + 1));
    check(pslverr === expect_err, $sformatf(
          "%s: PSLVERR %b, expected %0b", what, pslverr, expect_err));
    if (!write && !expect_err) begin
      check(prdata === expected, $sformatf(
            "%s: read 0x%08h, expected 0x%08h", what, prdata, expected));
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic test_access_timing();
    int host;
    logic [31:0] data;
    logic [15:0] entry;
    $display("test: access timing in cycles");
    read_reg(A_STATUS, data);
    host = data[2] ? 0 : 1;
    timed_access(1'b0, A_ID, '0, ACCESS_WAITS, 32'h43484C31, 0, "ID read");
    timed_access(1'b1, A_BEAM_ID, 32'h0000_4321, ACCESS_WAITS, '0, 0, "BEAM_ID write");

    // The write lands at the edge that ends its access
    check(cfg.beam_id === 16'(model[A_BEAM_ID]), "BEAM_ID write seen before its access ends");
    @(posedge clk);
    check(cfg.beam_id === 16'h4321, $sformatf("cfg.beam_id %h after the write", cfg.beam_id));
    model[A_BEAM_ID] = 32'h4321;
    timed_access(1'b0, A_BEAM_ID, '0, ACCESS_WAITS, 32'h4321, 0, "BEAM_ID read");
    timed_access(1'b0, A_COUNT + 4 * NUM_COUNTERS, '0, ACCESS_WAITS, '0, 1, "undefined read");
    timed_access(1'b1, A_UNUSED, '1, ACCESS_WAITS, '0, 1, "undefined write");

    // Table accesses, RAM and flop tables
    for (int sel = 0; sel < NUM_TABLES; sel++) begin
      entry = 16'($urandom) & entry_mask(sel);
      write_reg(A_TBL_SEL, sel);
      write_reg(A_TBL_ADDR, 2);
      timed_access(1'b1, A_TBL_DATA, 32'(entry), ACCESS_WAITS, '0, 0, $sformatf(
                   "table %0d write", sel));
      table_model[host][sel][2] = entry;

      // First stage read that sees the entry, issued in the cycle after the write
      if (sel == 1 || sel == 4) begin
        stage_read(sel, host, 2, data[15:0]);
        check(data[15:0] === entry, $sformatf(
              "table %0d entry 2 on the stage port at once: %h, expected %h", sel, data[15:0], entry
              ));
      end
      write_reg(A_TBL_ADDR, 2);
      timed_access(1'b0, A_TBL_DATA, '0, TABLE_READ_WAITS, 32'(entry), 0, $sformatf(
                   "table %0d read", sel));
      write_reg(A_TBL_ADDR, table_entries(sel));
      timed_access(1'b0, A_TBL_DATA, '0, ACCESS_WAITS, '0, 1, $sformatf(
                   "table %0d read out of range", sel));
    end
  endtask

  // Read with PWDATA changed in the setup phase and in every wait state, as APB allows on a read
  task automatic read_with_changing_wdata(input int addr, input int waits,
                                          input logic [31:0] expected, input string what);
    @(posedge clk);
    paddr <= APB_ADDR_W'(addr);
    pwrite <= 1'b0;
    pwdata <= 32'($urandom);
    pstrb <= 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    pwdata  <= 32'($urandom);
    for (int n = 1; n <= waits; n++) begin
      @(posedge clk);
      check(pready === 1'b0, $sformatf("%s: pready high in access cycle %0d", what, n));
      pwdata <= ~pwdata;
    end
    @(posedge clk);
    check(pready === 1'b1, $sformatf("%s: pready low in access cycle %0d", what, waits + 1));
    check(pslverr === 1'b0, $sformatf("%s: PSLVERR %b", what, pslverr));
    check(prdata === expected, $sformatf("%s: read 0x%08h, expected 0x%08h", what, prdata, expected
          ));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic test_read_wdata_changes();
    int host;
    logic [31:0] data;
    logic [15:0] entry;
    $display("test: reads with PWDATA changing in their wait states");
    read_reg(A_STATUS, data);
    host = data[2] ? 0 : 1;
    read_with_changing_wdata(A_ID, ACCESS_WAITS, 32'h43484C31, "ID read");

    // Register written just before, then read while PWDATA carries other values
    write_reg(A_BEAM_ID, 32'h0000_5a3c);
    model[A_BEAM_ID] = 32'h5a3c;
    read_with_changing_wdata(A_BEAM_ID, ACCESS_WAITS, model[A_BEAM_ID], "BEAM_ID read");

    // Table read, three wait states
    entry = 16'($urandom);
    write_reg(A_TBL_SEL, 4);
    write_reg(A_TBL_ADDR, 5);
    write_reg(A_TBL_DATA, 32'(entry));
    table_model[host][4][5] = entry;
    write_reg(A_TBL_ADDR, 5);
    read_with_changing_wdata(A_TBL_DATA, TABLE_READ_WAITS, 32'(table_model[host][4][5]),
                             "DMF entry 5 read");
  endtask

  // Table reads following table writes with no idle cycle
  task automatic test_write_then_read();
    int host;
    logic [31:0] data;
    logic [15:0] first;
    logic [15:0] second;
    bit err;
    int entry;
    $display("test: table reads right after table writes");
    read_reg(A_STATUS, data);
    host = data[2] ? 0 : 1;
    for (int sel = 0; sel < NUM_TABLES; sel++) begin
      entry  = $urandom_range(table_entries(sel) - 2);
      first  = 16'($urandom) & entry_mask(sel);
      second = ~first & entry_mask(sel);
      write_reg(A_TBL_SEL, sel);
      write_reg(A_TBL_ADDR, entry + 1);
      write_reg(A_TBL_DATA, 32'(second));
      write_reg(A_TBL_ADDR, entry);
      write_reg(A_TBL_DATA, 32'(first));
      table_model[host][sel][entry] = first;
      table_model[host][sel][entry+1] = second;

      // Other entry, setup phase right after the write
      back_to_back = 1'b1;
      apb(1'b0, A_TBL_DATA, '0, '0, data, err);
      check(!err && data === 32'(second), $sformatf(
            "table %0d entry %0d read right after a write of entry %0d: %h, expected %h",
            sel,
            entry + 1,
            entry,
            data,
            second
            ));

      // Same entry, rewritten and read with no idle cycle between the accesses
      first = ~first & entry_mask(sel);
      write_reg(A_TBL_ADDR, entry);
      write_reg(A_TBL_DATA, 32'(first));
      table_model[host][sel][entry] = first;
      back_to_back = 1'b1;
      write_reg(A_TBL_ADDR, entry);
      back_to_back = 1'b1;
      apb(1'b0, A_TBL_DATA, '0, '0, data, err);
      check(
          !err && data === 32'(first), $sformatf(
          "table %0d entry %0d read right after its write: %h, expected %h", sel, entry, data, first
          ));
    end
  endtask

  // Registered table write beside stage reads of the same table, then a swap at once
  int tbl_write_cycle;
  int swap_req_cycle;
  int write_beside_stage;

  always @(posedge clk) begin
    if (dut.tbl_write) tbl_write_cycle = int'(cycle);
    if (swap_req) swap_req_cycle = int'(cycle);
    if ((dut.u_tables.k1_host_write != '0 && dut.u_tables.k1_stage != '0) ||
        (dut.u_tables.dmf_host_write != '0 && dut.u_tables.dmf_stage != '0))
      write_beside_stage++;
  end

  task automatic test_write_meets_swap();
    int active;
    int host;
    int entry;
    int beside_before;
    logic [31:0] data;
    logic [15:0] k1_value;
    logic [15:0] dmf_value;
    logic [15:0] stage_data;
    $display("test: table writes beside stage reads of the same table, swap right after");
    read_reg(A_STATUS, data);
    active = data[2] ? 1 : 0;
    host   = 1 - active;
    check(loaded[0][1] && loaded[1][1] && loaded[0][4] && loaded[1][4],
          "K1 and DMF loaded in both banks");
    entry = $urandom_range(NUM_CHANNELS - 2);
    k1_value = 16'($urandom);
    dmf_value = 16'($urandom);
    write_reg(A_TBL_SEL, 4);
    write_reg(A_TBL_ADDR, entry % NUM_DMS);
    stream_reads = 0;
    stream_checked = 0;
    stream_errors = 0;
    beside_before = write_beside_stage;
    swap_req_cycle = 0;

    // Stage reads of the active bank at the written entry in every cycle
    stream_addr = entry % NUM_DMS;
    stream_bank = 1'(active);
    stream_on = 1'b1;
    stream_watch = 1'b1;
    table_model[host][4][entry%NUM_DMS] = dmf_value;
    write_reg(A_TBL_DATA, 32'(dmf_value));
    write_reg(A_TBL_SEL, 1);
    write_reg(A_TBL_ADDR, entry % NUM_DMS);
    table_model[host][1][entry%NUM_DMS] = k1_value;
    write_reg(A_TBL_DATA, 32'(k1_value));

    // Swap with no idle cycle, and follow it like the stages
    swap_busy_cycles = 20;
    back_to_back = 1'b1;
    write_reg(A_CTRL, 32'h2);
    stream_bank = 1'(host);
    repeat (4) @(posedge clk);
    check(swap_req_cycle > tbl_write_cycle, $sformatf(
          "swap request in cycle %0d, last table write lands in cycle %0d",
          swap_req_cycle,
          tbl_write_cycle
          ));
    check(write_beside_stage - beside_before == 2, $sformatf(
          "%0d table writes beside a stage read of the same table, expected 2",
          write_beside_stage - beside_before
          ));
    repeat (30) @(posedge clk);
    stream_on = 1'b0;
    k1_rd.en  <= 1'b0;
    dmf_rd.en <= 1'b0;
    repeat (4) @(posedge clk);
    stream_watch = 1'b0;
    stream_addr  = -1;
    check(stream_errors == 0 && stream_checked == stream_reads && stream_reads > 40, $sformatf(
          "%0d stage reads beside the writes and across the swap, %0d checked, %0d wrong",
          stream_reads,
          stream_checked,
          stream_errors
          ));
    $display("  stage reads beside the writes and across the swap: %0d checked, %0d wrong",
             stream_checked, stream_errors);
    stage_read(1, host, entry % NUM_DMS, stage_data);
    check(stage_data === k1_value, $sformatf(
          "K1 entry in the new active bank %h, expected %h", stage_data, k1_value));
    read_reg(A_STATUS, data);
    check(data[2] == 1'(host) && !data[1], $sformatf("STATUS %h after the swap", data));
    swap_busy_cycles = 0;
    write_reg(A_IRQ_STATUS, 32'h4);
  endtask

  // First access in the cycle after reset, and reset during accesses
  task automatic test_reset_access();
    logic [31:0] data;
    $display("test: access in the first cycle after reset");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    paddr <= APB_ADDR_W'(A_ID);
    pwrite <= 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    check(!pready, "pready low in the first cycle after reset");
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h43484C31, "ID read in the first cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;

    $display("test: write in the first cycle after reset");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    paddr <= APB_ADDR_W'(A_BEAM_ID);
    pwrite <= 1'b1;
    pwdata <= 32'h0000_00A5;
    pstrb <= 4'hF;
    psel <= 1'b1;
    penable <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    check(!pready, "pready low in the first cycle after reset, write");
    @(posedge clk);
    check(pready && !pslverr, "BEAM_ID write in the first cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_reg(A_BEAM_ID, 32'hA5, "BEAM_ID written in the first cycle after reset");

    $display("test: reset while a write is registered");
    paddr  <= APB_ADDR_W'(A_BEAM_ID);
    pwrite <= 1'b1;
    pwdata <= 32'h0000_1234;
    pstrb  <= 4'hF;
    psel   <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    check(pready && !pslverr, "write completes in the first cycle of reset");
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    check(!pready, "pready low from the first edge in reset");
    rst_n <= 1'b1;
    expect_reg(A_BEAM_ID, 32'h0, "write cut by reset leaves BEAM_ID at its reset value");

    $display("test: access held across reset");
    paddr  <= APB_ADDR_W'(A_BEAM_ID);
    pwrite <= 1'b1;
    pwdata <= 32'h0000_5678;
    pstrb  <= 4'hF;
    psel   <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready, "pready low in reset with an access held");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    check(!pready, "held access waits in the first cycle after reset");
    @(posedge clk);
    check(pready && !pslverr, "held access completes in the second cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_reg(A_BEAM_ID, 32'h5678, "held write taken after reset");
    write_reg(A_BEAM_ID, 32'h0);

    $display("test: reset during a table read");
    write_reg(A_TBL_SEL, 4);
    paddr  <= APB_ADDR_W'(A_TBL_DATA);
    pwrite <= 1'b0;
    psel   <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!pready, "pready low in reset during a table read");
    psel <= 1'b0;
    penable <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    expect_reg(A_TBL_SEL, 0, "TBL_SEL reset");
    expect_reg(A_STATUS, 32'h1, "STATUS reset, bank 0 active");
    expect_reg(A_TBL_ADDR, 0, "TBL_ADDR reset");
    write_reg(A_TBL_DATA, 32'h1);
    table_model[1][0][0] = 16'h1;
    write_reg(A_TBL_ADDR, 0);
    expect_reg(A_TBL_DATA, 32'h1, "channel mask entry 0 of bank 1 after reset");
  endtask

  // Reset in each cycle of a table read, from a RAM table and from a flop table
  task automatic reset_in_table_read(input int sel, input int low_cycle, input int tier = 0);
    logic [15:0] value;
    logic [15:0] after;
    logic [31:0] status;
    int bank;
    bit completes;
    string what;
    what =
        $sformatf("tier %0d table %0d read with reset in access cycle %0d", tier, sel, low_cycle);
    value = 16'($urandom) & entry_mask(sel);
    write_reg(A_TBL_SEL, table_select(sel, tier));
    write_reg(A_TBL_ADDR, 1);
    write_reg(A_TBL_DATA, 32'(value));
    write_reg(A_TBL_ADDR, 1);

    // Drive reset low for the edge that ends the chosen access cycle
    @(posedge clk);
    paddr <= APB_ADDR_W'(A_TBL_DATA);
    pwrite <= 1'b0;
    pstrb <= 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    repeat (low_cycle - 1) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    completes = low_cycle == TABLE_READ_WAITS + 1;
    check(pready === completes, $sformatf("%s: pready %b in that cycle", what, pready));
    if (completes) begin
      check(!pslverr && prdata === 32'(value), $sformatf(
            "%s: read 0x%08h, expected 0x%08h", what, prdata, 32'(value)));
    end
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready && prdata === '0, $sformatf("%s: pready or prdata in reset", what));
    end

    // Leave reset with no access, and see no late answer
    rst_n <= 1'b1;
    repeat (TABLE_READ_WAITS + 2) begin
      @(posedge clk);
      check(!pready && prdata === '0, $sformatf("%s: late answer after reset", what));
    end

    // A read after reset keeps its own timing and data
    after = ~value & entry_mask(sel);
    write_reg(A_TBL_SEL, table_select(sel, tier));
    write_reg(A_TBL_ADDR, 1);
    write_reg(A_TBL_DATA, 32'(after));
    read_reg(A_STATUS, status);
    bank = status[2] ? 0 : 1;
    if (tier == 0) table_model[bank][sel][1] = after;
    else tier_model[bank][tier-1][sel][1] = after;
    write_reg(A_TBL_ADDR, 1);
    timed_access(1'b0, A_TBL_DATA, '0, TABLE_READ_WAITS, 32'(after), 0, {what, ", next read"});
    expect_reg(A_TBL_ADDR, 2, {what, ", TBL_ADDR after the next read"});
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
  endtask

  task automatic test_reset_table_read();
    $display("test: reset in each cycle of a table read");
    foreach (RESET_TABLES[i]) begin
      for (int low_cycle = 1; low_cycle <= TABLE_READ_WAITS + 1; low_cycle++) begin
        reset_in_table_read(RESET_TABLES[i], low_cycle);
      end
    end
  endtask

  logic [NUM_TIERS-1:0] tier_history_expected;
  logic [NUM_TIERS-1:0] tier_flush_expected;

  function automatic int tier_entries(input int sel);
    case (sel)
      3: return NUM_TIER_COARSE;
      4: return NUM_TIER_DMS;
      5: return NUM_WIDTHS;
      default: return 0;
    endcase
  endfunction

  task automatic load_tier_table(input int bank, input int tier, input int sel);
    logic [15:0] value;
    write_reg(A_TBL_SEL, table_select(sel, tier));
    write_reg(A_TBL_ADDR, 0);
    for (int e = 0; e < tier_entries(sel); e++) begin
      value = 16'($urandom);
      write_reg(A_TBL_DATA, {16'($urandom), value});
      tier_model[bank][tier-1][sel][e] = value;
    end
    expect_reg(A_TBL_ADDR, tier_entries(sel), $sformatf(
               "TBL_ADDR after a full load of tier %0d table %0d", tier, sel));
    tier_loaded[bank][tier-1][sel] = 1'b1;
    if (sel == 3) tier_history_expected[tier-1] = 1'b1;
    if (sel == 4) tier_flush_expected[tier-1] = 1'b1;
  endtask

  task automatic verify_tier_table(input int bank, input int tier, input int sel,
                                   input string what);
    write_reg(A_TBL_SEL, table_select(sel, tier));
    write_reg(A_TBL_ADDR, 0);
    for (int e = 0; e < tier_entries(sel); e++) begin
      expect_reg(A_TBL_DATA, 32'(tier_model[bank][tier-1][sel][e]), $sformatf(
                 "%s: tier %0d table %0d entry %0d", what, tier, sel, e));
    end
  endtask

  // Stage ports of every loaded tier table, with {tier, entry} on the address
  task automatic verify_tier_ports(input int bank, input string what);
    logic [15:0] data;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 3; sel <= 5; sel++) begin
        if (!tier_loaded[bank][tier-1][sel]) continue;
        for (int e = 0; e < tier_entries(sel); e++) begin
          stage_read(sel, bank, e, data, tier);
          check(data === tier_model[bank][tier-1][sel][e], $sformatf(
                "%s: stage port of tier %0d table %0d, bank %0d, entry %0d: %h, expected %h",
                what,
                tier,
                sel,
                bank,
                e,
                data,
                tier_model[bank][tier-1][sel][e]
                ));
          if (sel == 3) begin
            stage_read(SWEEP_PORT, bank, e, data, tier);
            check(data === tier_model[bank][tier-1][sel][e], $sformatf(
                  "%s: sweep port of tier %0d, bank %0d, entry %0d: %h, expected %h",
                  what,
                  tier,
                  bank,
                  e,
                  data,
                  tier_model[bank][tier-1][sel][e]
                  ));
          end
        end
      end

      // Past the last coarse DM and the last width
      stage_read(3, bank, NUM_TIER_COARSE, data, tier);
      check(data === '0, $sformatf("%s: tier %0d DMC past its last entry gave %h", what, tier, data
            ));
      stage_read(SWEEP_PORT, bank, NUM_TIER_COARSE, data, tier);
      check(data === '0, $sformatf(
            "%s: tier %0d sweep DMC past its last entry gave %h", what, tier, data));
      stage_read(5, bank, NUM_WIDTHS, data, tier);
      check(data === '0, $sformatf(
            "%s: tier %0d threshold past the last width gave %h", what, tier, data));
    end
  endtask

  // Check the notes of one swap: base, then a bit per tier
  task automatic swap_and_check(input bit history, input bit flush,
                                input logic [NUM_TIERS-1:0] tier_history,
                                input logic [NUM_TIERS-1:0] tier_flush, input string what);
    logic [31:0] data;
    int requests_before;
    requests_before  = swap_requests;
    swap_busy_cycles = 4;
    write_reg(A_CTRL, 32'h2);
    repeat (2) @(posedge clk);
    check(swap_requests == requests_before + 1, $sformatf("%s: one swap request", what));
    check(swap_history_seen == history && swap_flush_seen == flush, $sformatf(
          "%s: base history %0b flush %0b, expected %0b %0b",
          what,
          swap_history_seen,
          swap_flush_seen,
          history,
          flush
          ));
    check(tier_history_seen === tier_history && tier_flush_seen === tier_flush, $sformatf(
          "%s: tier history %b flush %b, expected %b %b",
          what,
          tier_history_seen,
          tier_flush_seen,
          tier_history,
          tier_flush
          ));
    repeat (8) @(posedge clk);
    read_reg(A_STATUS, data);
    check(!data[1], $sformatf("%s: swap done", what));
    write_reg(A_IRQ_STATUS, 32'h4);
  endtask

  // Write one entry of a table of the inactive bank
  task automatic write_entry(input int sel, input int tier, input int entry);
    logic [31:0] data;
    logic [15:0] value;
    int bank;
    read_reg(A_STATUS, data);
    bank  = data[2] ? 0 : 1;
    value = 16'($urandom) & entry_mask(sel);
    write_reg(A_TBL_SEL, table_select(sel, tier));
    write_reg(A_TBL_ADDR, entry);
    write_reg(A_TBL_DATA, 32'(value));
    if (tier == 0) table_model[bank][sel][entry] = value;
    else tier_model[bank][tier-1][sel][entry] = value;
  endtask

  // Tier control, ring registers and CONFIG.TIERS in both blocks
  task automatic test_tier_registers();
    logic [31:0] data;
    $display("test: tier control and ring registers");
    plain_watch = 1'b1;
    read_reg(A_CONFIG, data);
    check(data[CONFIG_TIERS] === 1'b1, $sformatf("CONFIG 0x%08h of the block with tiers", data));
    check(plain_rdata === {8'b0, 8'(NUM_COARSE), 16'(NUM_CHANNELS)} && plain_err === 1'b0,
          $sformatf("CONFIG 0x%08h of the block without tiers", plain_rdata));

    // TIER_CTRL is no ring register, so it can be written while the pipeline runs
    ingest_idle <= 1'b0;
    write_reg(A_TIER_CTRL, 32'h5);
    model[A_TIER_CTRL] = 32'h5;
    expect_reg(A_TIER_CTRL, 32'h5, "TIER_CTRL.ENABLE written while running");
    check_cfg("tiers 1 and 3 enabled");
    for (int k = 1; k <= NUM_TIERS; k++) begin
      write_reg(A_TIER_RING + TIER_STRIDE * (k - 1) + 'h8, 32'h99, 1);
      write_reg(A_TIER_RING + TIER_STRIDE * (k - 1) + 'h14, 32'h99, 1);
    end
    check_cfg("tier rings refused while running");
    ingest_idle <= 1'b1;

    // ACTIVE follows its input and ignores writes
    for (int active = 0; active < 8; active++) begin
      tier_active <= NUM_TIERS'(active);
      @(posedge clk);
      expect_reg(A_TIER_CTRL, (32'(active) << 8) | model[A_TIER_CTRL], $sformatf(
                 "TIER_CTRL with ACTIVE %0d", active));
    end
    write_reg(A_TIER_CTRL, 32'h0000_0002);
    model[A_TIER_CTRL] = 32'h2;
    expect_reg(A_TIER_CTRL, 32'h0000_0702, "TIER_CTRL.ACTIVE read-only");
    check(plain_rdata === 32'h0000_0002, $sformatf(
          "TIER_CTRL 0x%08h of the block without tiers, ACTIVE reads 0", plain_rdata));
    write_reg(A_TIER_CTRL, 32'h0000_0007, 0, 4'b1110);
    expect_reg(A_TIER_CTRL, 32'h0000_0702, "TIER_CTRL ignores a write without byte 0");
    tier_active <= '0;

    // The enables change at the edge that ends the write, so a block started by it takes the old
    timed_access(1'b1, A_TIER_CTRL, 32'h6, ACCESS_WAITS, '0, 0, "TIER_CTRL write");
    check(cfg.tier_enable === 3'b010, $sformatf(
          "tier enables %b in the cycle that ends the write", cfg.tier_enable));
    @(posedge clk);
    check(cfg.tier_enable === 3'b110, $sformatf("tier enables %b after the write", cfg.tier_enable
          ));
    model[A_TIER_CTRL] = 32'h6;

    // Every tier's ring registers reach the configuration while idle
    for (int k = 1; k <= NUM_TIERS; k++) begin
      for (int offset = 0; offset < TIER_STRIDE; offset += 4) begin
        int addr;
        logic [31:0] mask;
        addr = A_TIER_RING + TIER_STRIDE * (k - 1) + offset;
        foreach (regs[i]) if (regs[i].addr == addr) mask = regs[i].mask;
        data = $urandom;
        write_reg(addr, data);
        model[addr] = data & mask;
      end
    end
    @(posedge clk);
    check_cfg("random tier rings");
    read_reg(A_CONFIG, data);
    check(plain_rdata[CONFIG_TIERS] === 1'b0, "CONFIG.TIERS of the block without tiers");
    write_reg(A_TIER_CTRL, 32'h0);
    model[A_TIER_CTRL] = 0;
    @(posedge clk);
    plain_watch = 1'b0;
    check(plain_mismatches == 0 && plain_compared > 100, $sformatf(
          "block without tiers: %0d of %0d cycles differ", plain_mismatches, plain_compared));
  endtask

  // Tier tables beside the base ones, in both banks and across swaps
  task automatic test_tier_tables();
    logic [31:0] data;
    int host;
    int active;
    $display("test: tier table load, read-back, range and swap");
    read_reg(A_STATUS, data);
    active = data[2] ? 1 : 0;
    host = 1 - active;
    tier_history_expected = '0;
    tier_flush_expected = '0;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 3; sel <= 5; sel++) load_tier_table(host, tier, sel);
    end
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 3; sel <= 5; sel++) verify_tier_table(host, tier, sel, "tier read-back");
    end

    // Base tables of the bank are untouched by the tier loads
    for (int sel = 0; sel < NUM_TABLES; sel++) begin
      if (loaded[host][sel]) verify_table(host, sel, "base table beside tier loads");
    end

    // Shared tables have no tier entries, and tier tables end at their own size
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 0; sel < 8; sel++) begin
        int limit;
        limit = tier_entries(sel);
        write_reg(A_TBL_SEL, table_select(sel, tier));
        write_reg(A_TBL_ADDR, limit);
        write_reg(A_TBL_DATA, 32'h1234, 1);
        read_reg(A_TBL_DATA, data, 1);
        expect_reg(A_TBL_ADDR, limit, $sformatf(
                   "TBL_ADDR holds after refused accesses to tier %0d table %0d", tier, sel));
        if (limit > 0) begin
          write_reg(A_TBL_ADDR, limit - 1);
          expect_reg(A_TBL_DATA, 32'(tier_model[host][tier-1][sel][limit-1]), $sformatf(
                     "last entry of tier %0d table %0d", tier, sel));
        end
      end
    end

    // One swap takes the base and tier tables together
    swap_and_check(1'b0, 1'b0, tier_history_expected, tier_flush_expected, "swap of tier tables");
    verify_tier_ports(host, "tier tables after the swap");
    verify_stage_ports(host, "base tables after a swap of tier tables");

    // Load the other bank and read both
    active = host;
    host   = 1 - active;
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 3; sel <= 5; sel++) load_tier_table(host, tier, sel);
    end
    verify_tier_ports(active, "active bank beside loads of the inactive one");
    swap_and_check(1'b0, 1'b0, 3'b111, 3'b111, "second swap of tier tables");
    verify_tier_ports(host, "new active bank");
    verify_tier_ports(active, "new inactive bank");
    for (int tier = 1; tier <= NUM_TIERS; tier++) begin
      for (int sel = 3; sel <= 5; sel++) verify_tier_table(active, tier, sel, "inactive bank");
    end

    // Notes of single writes
    $display("test: swap notes per tier");
    write_entry(3, 2, 1);
    swap_and_check(1'b0, 1'b0, 3'b010, 3'b000, "tier 2 DMC write");
    write_entry(4, 3, NUM_TIER_DMS - 1);
    swap_and_check(1'b0, 1'b0, 3'b000, 3'b100, "tier 3 DMF write");
    write_entry(5, 1, 6);
    swap_and_check(1'b0, 1'b0, 3'b000, 3'b000, "tier 1 threshold write");
    write_entry(1, 0, 3);
    swap_and_check(1'b1, 1'b0, 3'b111, 3'b000, "K1 write");
    write_entry(2, 0, 2);
    swap_and_check(1'b0, 1'b1, 3'b000, 3'b111, "K2 write");
    write_entry(3, 0, 0);
    swap_and_check(1'b1, 1'b0, 3'b000, 3'b000, "base DMC write");
    write_entry(4, 0, NUM_DMS - 1);
    swap_and_check(1'b0, 1'b1, 3'b000, 3'b000, "base DMF write");
    write_entry(3, 1, 0);
    write_entry(4, 2, 0);
    write_entry(0, 0, 5);
    swap_and_check(1'b0, 1'b0, 3'b001, 3'b010, "tier 1 DMC, tier 2 DMF and mask writes");
    swap_and_check(1'b0, 1'b0, 3'b000, 3'b000, "swap without writes");

    // Both banks on every port after the swaps
    for (int bank = 0; bank < 2; bank++) begin
      verify_tier_ports(bank, $sformatf("bank %0d after the note swaps", bank));
      verify_stage_ports(bank, $sformatf("base of bank %0d after the note swaps", bank));
    end
  endtask

  // Tier counters at their own addresses
  task automatic test_tier_counters();
    string names[6] = '{"HITS", "ABSORBED", "VETO", "CANDIDATES", "BLOCKS", "TABLE_CLAMP"};
    int index;
    int addr;
    int last;
    event_e counter;
    $display("test: tier counters");
    plain_watch = 1'b1;
    clear_counters();
    for (int k = 1; k <= NUM_TIERS; k++) begin
      for (int n = 0; n < 6; n++) begin
        index   = 29 + 6 * (k - 1) + n;
        counter = event_e'(index);
        check(counter.name() == $sformatf("EV_TIER%0d_%s", k, names[n]), $sformatf(
              "event %0d is %s", index, counter.name()));
        repeat (index - 28) begin
          events[index] <= 1'b1;
          @(posedge clk);
          events[index] <= 1'b0;
          @(posedge clk);
        end
        expected_count[index] = index - 28;
      end
    end
    for (int k = 1; k <= NUM_TIERS; k++) begin
      for (int n = 0; n < 6; n++) begin
        index = 29 + 6 * (k - 1) + n;
        addr  = A_TIER_COUNT + TIER_STRIDE * (k - 1) + 4 * n;
        expect_reg(addr, index - 28, $sformatf("tier %0d counter %s at 0x%03h", k, names[n], addr));
      end
    end
    read_counters("tier counters");
    plain_watch = 1'b0;
    check(plain_mismatches == 0, $sformatf(
          "block without tiers: %0d of %0d cycles differ", plain_mismatches, plain_compared));

    // Saturate the last counter, then clear it
    last = NUM_COUNTERS - 1;
    force dut.u_counters.g_counter[NUM_COUNTERS-1].value = 32'hFFFF_FFFE;
    @(posedge clk);
    release dut.u_counters.g_counter[NUM_COUNTERS-1].value;
    for (int n = 0; n < 3; n++) begin
      events[last] <= 1'b1;
      @(posedge clk);
    end
    events <= '0;
    @(posedge clk);
    expect_reg(A_TIER_COUNT + TIER_STRIDE * (NUM_TIERS - 1) + 4 * 5, 32'hFFFF_FFFF,
               "last tier counter saturates");
    expect_reg(A_COUNT + 4 * (last - 1), expected_count[last-1], "its neighbour untouched");
    clear_counters();
    read_counters("after clearing the tier counters");
  endtask

  task automatic test_tier_reset_read();
    $display("test: reset in each cycle of a tier table read");
    for (int low_cycle = 1; low_cycle <= TABLE_READ_WAITS + 1; low_cycle++) begin
      reset_in_table_read(4, low_cycle, 1 + (low_cycle % NUM_TIERS));
      reset_in_table_read(3, low_cycle, 3);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_chl_csr: seed %0d", seed);
    chmask_rd.en = 1'b0;
    k1_rd.en = 1'b0;
    k2_rd.en = 1'b0;
    dmc_rd.en = 1'b0;
    dmf_rd.en = 1'b0;
    thresh_rd.en = 1'b0;
    dmc_sweep_rd.en = 1'b0;
    plain_chmask_rd.en = 1'b0;
    plain_k1_rd.en = 1'b0;
    plain_k2_rd.en = 1'b0;
    plain_dmc_rd.en = 1'b0;
    plain_dmf_rd.en = 1'b0;
    plain_thresh_rd.en = 1'b0;
    plain_dmc_sweep_rd.en = 1'b0;
    swap_busy_cycles = 0;
    swap_requests = 0;
    build_map();

    check(NUM_EVENTS == NUM_COUNTERS, $sformatf(
          "%0d event inputs, the specification has %0d counters", NUM_EVENTS, NUM_COUNTERS));
    apply_reset();
    plain_watch = 1'b1;
    test_reset_values();
    test_access();
    test_slverr();
    test_interrupts();
    plain_watch = 1'b0;
    check(plain_mismatches == 0 && plain_compared > 1000, $sformatf(
          "block without tiers: %0d of %0d cycles differ", plain_mismatches, plain_compared));
    test_counters();
    test_fill_tile();
    test_tables();
    test_swap_flush();
    test_enable_hold();
    test_stage_full_rate();
    test_swap_crossing();
    test_write_meets_swap();
    test_access_timing();
    test_read_wdata_changes();
    test_write_then_read();
    test_reset_access();
    test_reset_table_read();
    test_tier_registers();
    test_tier_tables();
    test_tier_counters();
    test_tier_reset_read();

    finish_test("tb_chl_csr");
  end

endmodule

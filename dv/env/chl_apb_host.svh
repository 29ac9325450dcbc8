// Host on the APB port

class chl_apb_host;
  virtual chl_apb_bus vif;
  chl_mem_store store;
  semaphore lock = new(1);
  int num_channels;
  int num_coarse;
  int checks;
  int errors;
  int wait_states;
  int max_wait_states;
  int timeout_waits = 64;
  int poll_interval = 4096;

  // Candidate ring as programmed
  longint unsigned cand_base;
  int cand_records = 16;
  int read_index;
  int records_read;
  bit [31:0] irq_seen;
  bit enabled;
  bit stop;
  bit busy;
  mailbox #(logic [255:0]) records = new();

  function new(virtual chl_apb_bus bus, chl_mem_store memory, int channels, int coarse);
    vif = bus;
    store = memory;
    num_channels = channels;
    num_coarse = coarse;
  endfunction

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] host: %s", vif.cycles, what);
    end
  endfunction

  function void idle_bus();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Run one transfer, setup phase from the current cycle
  task access(bit is_write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
              output bit slverr);
    lock.get();
    @(vif.cb);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= is_write;
    vif.paddr <= addr;
    vif.pwdata <= is_write ? wdata : 32'h0;
    vif.pstrb <= is_write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(vif.cb);
    vif.penable <= 1'b1;
    @(vif.cb);

    // Hold the access through any number of wait states, up to the timeout
    wait_states = 0;
    while (vif.cb.pready !== 1'b1 && wait_states < timeout_waits) begin
      check(vif.cb.pready === 1'b0, $sformatf("PREADY unknown in the access phase at 0x%03h", addr));
      wait_states++;
      @(vif.cb);
    end
    check(vif.cb.pready === 1'b1, $sformatf("no PREADY at 0x%03h within %0d wait states", addr, timeout_waits));
    rdata = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    lock.put();

    // Check the response of the completing cycle
    if (vif.cb.pready === 1'b1) begin
      check(!$isunknown(vif.cb.pslverr), $sformatf("PSLVERR unknown at 0x%03h", addr));
      if (!is_write && vif.cb.pslverr === 1'b0)
        check(!$isunknown(vif.cb.prdata), $sformatf("PRDATA 0x%08h unknown in the read of 0x%03h", vif.cb.prdata, addr));
    end
    max_wait_states = (wait_states > max_wait_states) ? wait_states : max_wait_states;
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
    access(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  task write_ok(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit slverr;
    write(addr, data, slverr, strb);
    check(!slverr, $sformatf("write 0x%08h to 0x%03h gave PSLVERR", data, addr));
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    check(!slverr, $sformatf("read of 0x%03h gave PSLVERR", addr));
  endtask

  task expect_read(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    read_ok(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "read 0x%03h: expected 0x%08h, seen 0x%08h (mask 0x%08h)", addr, expected, data, mask));
  endtask

  task expect_write_error(bit [15:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    check(slverr, $sformatf("write to 0x%03h completed without PSLVERR", addr));
  endtask

  task expect_read_error(bit [15:0] addr);
    bit [31:0] data;
    bit slverr;
    read(addr, data, slverr);
    check(slverr, $sformatf("read of 0x%03h completed without PSLVERR", addr));
  endtask

  task read_counter(int k, output bit [31:0] value);
    read_ok(REG_COUNT + 16'(4 * k), value);
  endtask

  // Program every register of a run
  task program_registers(chl_settings settings);
    write_ok(REG_BEAM_ID, settings.beam_id);
    write_ok(REG_RESYNC_LIMIT, settings.resync_limit);
    write_ok(REG_STALE_LIMIT, settings.stale_limit);
    write_ok(REG_SPECTRUM_PERIOD, settings.spectrum_period);
    write_ok(REG_NORM_CTRL, settings.norm_ctrl());
    write_ok(REG_SEED_VAR, settings.seed_var);
    write_ok(REG_RFI_CTRL, settings.rfi_ctrl());
    write_ok(REG_TM_BASE_LO, settings.tm_base[31:0]);
    write_ok(REG_TM_BASE_HI, 32'(settings.tm_base[39:32]));
    write_ok(REG_TM_TILES, settings.tm_tiles);
    write_ok(REG_S1_BASE_LO, settings.s1_base[31:0]);
    write_ok(REG_S1_BASE_HI, 32'(settings.s1_base[39:32]));
    write_ok(REG_S1_BLOCKS, settings.s1_blocks);
    write_ok(REG_CAND_BASE_LO, settings.cand_base[31:0]);
    write_ok(REG_CAND_BASE_HI, 32'(settings.cand_base[39:32]));
    write_ok(REG_CAND_RECORDS, settings.cand_records);
    write_ok(REG_STARVE_LIMIT, settings.starve_limit);
    write_ok(REG_MEM_TIMEOUT, settings.mem_timeout);
    write_ok(REG_BXS_CTRL, settings.bxs_ctrl());
    write_ok(REG_BXS_CTRL2, settings.bxs_ctrl2());
    write_ok(REG_CLU_CTRL, settings.clu_ctrl());
    write_ok(REG_IRQ_COAL, settings.irq_coal());
    write_ok(REG_IRQ_ENABLE, settings.irq_enable);
    cand_base = settings.cand_base;
    cand_records = settings.cand_records;
  endtask

  // Load every table into the inactive bank and read it back
  task load_tables(chl_tables tables);
    for (int table_id = TBL_CHMASK; table_id <= TBL_THRESH; table_id++) load_table(tables, table_id);
  endtask

  task load_table(chl_tables tables, int table_id);
    bit [31:0] data;

    write_ok(REG_TBL_SEL, table_id);
    write_ok(REG_TBL_ADDR, 0);
    for (int i = 0; i < tables.entries(table_id); i++) write_ok(REG_TBL_DATA, tables.get(table_id, i));
    write_ok(REG_TBL_ADDR, 0);
    for (int i = 0; i < tables.entries(table_id); i++) begin
      read_ok(REG_TBL_DATA, data);
      check(data[15:0] == 16'(tables.get(table_id, i)), $sformatf(
            "table %0d entry %0d: expected 0x%04h, seen 0x%04h", table_id, i, tables.get(table_id, i), data[15:0]));
    end
  endtask

  task wait_status(int bit_index, bit value, int limit, output bit reached);
    bit [31:0] data;
    reached = 0;
    for (int i = 0; i < limit; i++) begin
      read_ok(REG_STATUS, data);
      if (data[bit_index] == value) begin
        reached = 1;
        return;
      end
      repeat (16) @(vif.cb);
    end
  endtask

  // Swap banks and wait for the new bank to take effect
  task swap_tables();
    bit [31:0] status_before;
    bit [31:0] status_after;
    bit reached;

    read_ok(REG_STATUS, status_before);
    write_ok(REG_CTRL, (enabled ? CTRL_ENABLE : 0) | CTRL_SWAP);
    wait_status(STATUS_SWAP_BUSY, 1'b0, 100000, reached);
    check(reached, "SWAP_BUSY did not clear");
    read_ok(REG_STATUS, status_after);
    check(status_after[STATUS_ACTIVE_BANK] != status_before[STATUS_ACTIVE_BANK], "ACTIVE_BANK did not change at the swap");
  endtask

  task set_enable(bit value);
    write_ok(REG_CTRL, value ? CTRL_ENABLE : 0);
    enabled = value;
  endtask

  // Read new records from the host ring
  task service();
    bit [31:0] status;
    bit [31:0] write_index;

    read_ok(REG_IRQ_STATUS, status);
    irq_seen |= status;
    if (status != 0) write_ok(REG_IRQ_STATUS, status);
    read_ok(REG_CAND_WRITE_INDEX, write_index);
    check(write_index < cand_records, $sformatf("CAND_WRITE_INDEX %0d outside the ring", write_index));
    if (write_index >= cand_records) return;
    while (read_index != int'(write_index)) begin
      records.put(store.read(cand_base + BEAT_BYTES * read_index));
      records_read++;
      read_index = (read_index + 1 == cand_records) ? 0 : read_index + 1;
    end
    write_ok(REG_CAND_READ_INDEX, read_index);
  endtask

  // Serve the interrupt, polling as well
  task run_service();
    forever begin
      for (int i = 0; i < poll_interval && !vif.cb.irq && !stop; i++) @(vif.cb);
      if (stop) return;
      busy = 1;
      if (vif.cb.rst_n) service();
      busy = 0;
      @(vif.cb);
    end
  endtask

  function void reset_state();
    read_index = 0;
    enabled = 0;
    irq_seen = 0;
  endfunction
endclass

// Register block checker

module chl_csr_chk
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pslverr,
    input logic irq,
    input logic [3:0] irq_status,
    input logic [3:0] irq_enable,
    input logic swap_req,
    input logic swap_busy_status,
    input logic swap_done,
    input logic active_bank,
    input logic start,
    input logic [APB_ADDR_W-1:0] read_addr,
    input logic reg_write,
    input logic tbl_write,
    input logic tbl_read_start,
    input logic tbl_read_req,
    input logic tbl_read_done,
    input logic tbl_reading,
    input logic ctrl_enable,
    input logic cfg_enable,
    input logic enable_clearing,
    input logic pipeline_idle,

    // Tier tables and notes
    input logic tier_table_write,
    input logic tier_table_known,
    input logic [NUM_TIERS-1:0] swap_tier_history,
    input logic [NUM_TIERS-1:0] swap_tier_flush,
    input logic [NUM_TIERS-1:0] tier_enable,
    input logic tiers_built,
    input logic dmf_stage_read,
    input logic dmf_stage_in_range,

    // Single-port table RAMs, one bit per bank
    input logic [1:0] k1_stage,
    input logic [1:0] k1_host_read,
    input logic [1:0] k1_host_write,
    input logic [1:0] dmf_stage,
    input logic [1:0] dmf_host_read,
    input logic [1:0] dmf_host_write,

    // Kurtosis counter
    input logic fill_tile,
    input logic kurtosis_event,
    input logic clear_counters,
    input logic counter_reset,
    input logic [31:0] kurtosis_count
);

  localparam int MAX_WAITS = 5;

  default clocking cb @(posedge clk);
  endclocking
  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  // Properties that look back skip the edge after reset too, because $past there
  // still holds the state from before the reset.
  default disable iff (!$sampled(
      rst_n
  ));

  // APB requester holds the access until pready, and PWDATA only on a write
  apb_held :
  assert property (rst_n && psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ));
  apb_write_data_held :
  assert property (rst_n && psel && penable && !pready && pwrite |=> $stable(pwdata));

  // Read selection decoded from the address of the cycle before the access phase
  read_address_held :
  assert property (start |-> read_addr == paddr);

  // Wait states
  int waits;

  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) waits <= 0;
    else waits <= waits + 1;
  end

  wait_bound :
  assert property (waits <= MAX_WAITS);

  slverr_in_access :
  assert property (pslverr |-> psel && penable && pready);

  // One wait state, taken in the first access cycle
  ready_in_access :
  assert property (pready |-> psel && penable);

  first_cycle_waits :
  assert property (start |-> !pready);

  start_in_first_cycle :
  assert property ($past(rst_n) && psel && penable && !$past(psel && penable) |-> start);

  register_answer :
  assert property (start && !tbl_read_start |=> pready);

  ready_pulse :
  assert property (pready |=> !pready);

  // Responses only in the completing cycle
  prdata_quiet :
  assert property (!pready |-> prdata == '0);

  error_without_data :
  assert property (pslverr |-> prdata == '0);

  write_without_data :
  assert property (pready && pwrite |-> prdata == '0);

  // Writes land in the completing cycle
  reg_write_on_ready :
  assert property (reg_write |-> pready && pwrite && !pslverr);

  table_write_on_ready :
  assert property (tbl_write |-> pready && pwrite && !pslverr);

  // Table reads
  read_start_once :
  assert property (tbl_read_start |-> !tbl_reading);

  read_waits :
  assert property (tbl_reading && !tbl_read_done |=> !pready);

  read_answer :
  assert property (tbl_reading && tbl_read_done |=> pready && !pslverr);

  read_done_in_access :
  assert property (tbl_read_done |-> psel && penable && !pwrite);

  // Table read request from flops, a cycle after the decode
  read_request_registered :
  assert property ($past(rst_n) |-> tbl_read_req == $past(tbl_read_start));

  read_not_answered_at_once :
  assert property (tbl_read_start |=> !tbl_read_done);

  ram_read_after_decode :
  assert property ((k1_host_read | dmf_host_read) != '0 |-> tbl_reading && !tbl_read_start);

  // Swap handshake and bank
  swap_pulse :
  assert property (swap_req |=> !swap_req);

  swap_not_busy :
  assert property ($past(rst_n) && swap_req |-> !$past(swap_busy_status));

  bank_on_done :
  assert property ($past(rst_n) && $changed(active_bank) |-> $past(swap_done));

  no_table_write_busy :
  assert property (tbl_write |-> !swap_busy_status);

  // Pipeline enable
  enable_needs_register :
  assert property (cfg_enable |-> ctrl_enable);

  enable_low_after_clear :
  assert property (enable_clearing |=> !cfg_enable);

  enable_held_until_idle :
  assert property (ctrl_enable && !cfg_enable && !pipeline_idle |=> !cfg_enable);

  // Tier tables: only a tier's own tables are written, and stages stay inside each table
  tier_write_own_table :
  assert property (tier_table_write |-> tier_table_known);

  tier_dmf_in_range :
  assert property (dmf_stage_read |-> dmf_stage_in_range);

  // Tier notes change only with a swap request
  tier_notes_on_swap :
  assert property ($past(
      rst_n
  ) && ($changed(
      swap_tier_history
  ) || $changed(
      swap_tier_flush
  )) |-> swap_req);

  // No tier is enabled where the tiers are not built in
  tiers_need_build :
  assert property (!tiers_built |-> tier_enable == '0);

  // Interrupt output
  irq_level :
  assert property (irq == |(irq_status & irq_enable));

  // One request per table RAM and cycle. Stages read the host bank only while a swap is
  // pending, when table accesses are refused.
  k1_stage_alone :
  assert property ((k1_stage & (k1_host_read | k1_host_write)) == '0);
  k1_host_alone :
  assert property ((k1_host_read & k1_host_write) == '0);
  dmf_stage_alone :
  assert property ((dmf_stage & (dmf_host_read | dmf_host_write)) == '0);
  dmf_host_alone :
  assert property ((dmf_host_read & dmf_host_write) == '0);

  // Kurtosis counter: a tile of fills adds one mask per channel with the single event of the
  // same cycle, up to the limit, and never meets the late counter reset
  logic [32:0] bulk_sum;
  logic [31:0] bulk_count;

  assign bulk_sum   = {1'b0, kurtosis_count} + 33'(NUM_CHANNELS) + 33'(kurtosis_event);
  assign bulk_count = bulk_sum[32] ? '1 : bulk_sum[31:0];

  kurtosis_bulk_add :
  assert property (fill_tile && !clear_counters && !counter_reset |=> kurtosis_count == $past(
      bulk_count
  ));
  fill_tile_after_counter_reset :
  assert property (counter_reset |-> !fill_tile);

  // No transfer accepted from the first edge in reset
  pready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !pready && !pslverr);

endmodule

bind chl_csr chl_csr_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .swap_req(swap_req),
    .swap_busy_status(swap_busy_status),
    .swap_done(swap_done),
    .active_bank(active_bank),
    .start(u_access.start),
    .read_addr(u_access.read_addr),
    .reg_write(|reg_port.write),
    .tbl_write(tbl_write),
    .tbl_read_start(tbl_read_start),
    .tbl_read_req(tbl_read_req),
    .tbl_read_done(tbl_read_done),
    .tbl_reading(u_access.tbl_reading),
    .ctrl_enable(ctrl_enable),
    .cfg_enable(cfg.enable),
    .enable_clearing(u_regs.enable_clearing),
    .pipeline_idle(pipeline_idle),
    .tier_table_write(tbl_write && tbl_tier != '0),
    .tier_table_known(tbl_sel inside {TBL_DMC, TBL_DMF, TBL_THRESH} &&
                      {1'b0, tbl_addr} < tier_entries),
    .swap_tier_history(swap_tier_history),
    .swap_tier_flush(swap_tier_flush),
    .tier_enable(cfg.tier_enable),
    .tiers_built(TIERS_BUILT),
    .dmf_stage_read(dmf_rd.en),
    .dmf_stage_in_range(dmf_rd.addr[chl_pkg::DM_W+:chl_pkg::TIER_W] == '0 ? 32'(dmf_rd.addr[chl_pkg::DM_W-1:0]) < NUM_DMS :
                        32'(dmf_rd.addr[chl_pkg::DM_W-1:0]) < NUM_TIER_DMS),
    .k1_stage(u_tables.k1_stage),
    .k1_host_read(u_tables.k1_host_read),
    .k1_host_write(u_tables.k1_host_write),
    .dmf_stage(u_tables.dmf_stage),
    .dmf_host_read(u_tables.dmf_host_read),
    .dmf_host_write(u_tables.dmf_host_write),
    .fill_tile(fill_tile),
    .kurtosis_event(events[int'(chl_pkg::EV_KURTOSIS)]),
    .clear_counters(clear_counters),
    .counter_reset(u_counters.reset_q),
    .kurtosis_count(u_counters.values[int'(chl_pkg::EV_KURTOSIS)])
);

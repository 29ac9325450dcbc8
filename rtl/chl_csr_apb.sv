// APB access and response

module chl_csr_apb
  import chl_pkg::*;
  import chl_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,

    // Register port
    chl_csr_reg_if.access regs,

    // Read data and refusal conditions
    input logic [APB_DATA_W-1:0] read_word,
    input logic tbl_in_range,
    input logic swap_busy,
    input logic ring_writable,

    // Read selection, decoded a cycle ahead
    output logic [APB_ADDR_W-1:0] read_addr,
    output logic read_rw,
    output logic read_count,
    output logic read_tbl_addr,

    // Table read and address step
    output logic tbl_read_start,
    input logic tbl_read_done,
    input logic [FACTOR_W-1:0] tbl_rd_data,
    output logic tbl_step
);

  // Decode the access
  logic access;
  logic start;
  logic rw_any;
  logic count_hit;
  logic tbl_addr_hit;
  logic tbl_data_hit;
  logic tbl_range_error;
  logic tbl_busy_error;
  logic ring_refused;
  logic [NUM_RW-1:0] rw_hit;
  logic ro_any;
  logic defined;
  logic error;
  logic write_accept;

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

  // Every table access is refused while a swap is pending, because the inactive bank may
  // already be read by stages that have switched.
  assign tbl_range_error = tbl_data_hit && !tbl_in_range;
  assign tbl_busy_error = tbl_data_hit && swap_busy;
  assign ring_refused = pwrite && |(rw_hit & RW_RING) && !ring_writable;
  assign error = !defined || tbl_range_error || tbl_busy_error || ring_refused;

  // Decode the read selection from the address of the previous cycle. The address is held from
  // the setup phase on, so the selection is ready when the access phase starts and paddr reaches
  // only these flops on the way to prdata.
  logic [NUM_RW-1:0] rw_hit_q;

  always_ff @(posedge clk) begin
    read_addr <= paddr;
    rw_hit_q <= rw_hit;
    read_count <= count_hit;
    read_tbl_addr <= tbl_addr_hit;
  end

  assign regs.select = rw_hit_q;
  assign read_rw = |rw_hit_q;

  // Take each access in its first access cycle and answer from flops in a later one, so that no
  // path runs from an input port to an output port.
  logic taken;
  logic ready_q;
  logic slverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic tbl_reading;
  logic tbl_access_q;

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

  assign pready   = ready_q;
  assign pslverr  = slverr_q;
  assign prdata   = prdata_q;
  assign tbl_step = ready_q && tbl_access_q;

  // Register the write before it is decoded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.write <= '0;
      regs.ctrl_write <= 1'b0;
      regs.tbl_addr_write <= 1'b0;
      regs.tbl_write <= 1'b0;
      regs.irq_clear <= '0;
      regs.fault_clear <= '0;
    end else begin
      regs.write <= write_accept ? rw_hit : '0;
      regs.ctrl_write <= write_accept && paddr == ADDR_CTRL && pstrb[0];
      regs.tbl_addr_write <= write_accept && tbl_addr_hit;
      regs.tbl_write <= write_accept && tbl_data_hit;
      regs.irq_clear <= (write_accept && paddr == ADDR_IRQ_STATUS && pstrb[0]) ?
          pwdata[IRQ_W-1:0] : '0;
      regs.fault_clear <= (write_accept && paddr == ADDR_FAULTS && pstrb[0]) ?
          pwdata[FAULT_BITS-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      regs.wdata <= pwdata;
      regs.wstrb <= pstrb;
    end
  end

endmodule

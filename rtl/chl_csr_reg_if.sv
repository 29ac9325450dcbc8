// Register write and read port, writes one cycle after their access

interface chl_csr_reg_if;
  import chl_pkg::*;
  import chl_csr_pkg::*;

  localparam int STROBES = APB_DATA_W / 8;

  // Address decode of the access
  logic [NUM_RW-1:0] select;
  logic [31:0] read_data;

  // Registered write
  logic [NUM_RW-1:0] write;
  logic ctrl_write;
  logic tbl_addr_write;
  logic tbl_write;
  logic [IRQ_W-1:0] irq_clear;
  logic [FAULT_BITS-1:0] fault_clear;
  logic [APB_DATA_W-1:0] wdata;
  logic [STROBES-1:0] wstrb;

  modport access (
      output select,
      output write,
      output ctrl_write,
      output tbl_addr_write,
      output tbl_write,
      output irq_clear,
      output fault_clear,
      output wdata,
      output wstrb
  );
  modport registers(
      input select,
      output read_data,
      input write,
      input ctrl_write,
      input wdata,
      input wstrb
  );
  modport monitor(
      input select,
      input read_data,
      input write,
      input ctrl_write,
      input tbl_addr_write,
      input tbl_write,
      input irq_clear,
      input fault_clear,
      input wdata,
      input wstrb
  );
endinterface

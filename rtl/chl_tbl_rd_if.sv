// Table read port, data two cycles after the request

interface chl_tbl_rd_if #(
    parameter int ADDR_W = 10,
    parameter int DATA_W = 16
);
  logic en;
  logic bank;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] data;

  modport table_side(input en, input bank, input addr, output data);
  modport reader(output en, output bank, output addr, input data);
  modport monitor(input en, input bank, input addr, input data);
endinterface

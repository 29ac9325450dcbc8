// Testbench bus interfaces

interface chl_axis_bus (
    input logic clk,
    input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tlast;
  longint unsigned cycles = 0;

  clocking cb @(posedge clk);
    input rst_n, tvalid, tready, tdata, tlast;
  endclocking

  always @(posedge clk) cycles <= cycles + 1;
endinterface

interface chl_apb_bus (
    input logic clk,
    input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  longint unsigned cycles = 0;

  clocking cb @(posedge clk);
    input rst_n, pready, prdata, pslverr, irq;
  endclocking

  always @(posedge clk) cycles <= cycles + 1;
endinterface

// Block hand-off between the sequencer and a stage

interface chl_stage_if;
  import chl_pkg::*;

  logic avail;
  blk_desc_t desc;
  logic start;
  logic done;
  logic [FAULT_W-1:0] fault;

  modport seq(output avail, output desc, input start, input done, input fault);
  modport stage(input avail, input desc, output start, output done, output fault);
  modport monitor(input avail, input desc, input start, input done, input fault);
endinterface

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang --top chl_mem_wr_formal chl_pkg.sv chl_mem_fifo.sv chl_ram_1w1r.sv chl_mem_wr.sv chl_mem_wr_formal.sv
prep -top chl_mem_wr_formal

[files]
rtl/chl_pkg.sv
rtl/chl_mem_fifo.sv
rtl/chl_ram_1w1r.sv
rtl/chl_mem_wr.sv
formal/mem_write/chl_mem_wr_formal.sv

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang --top chl_mem_rd_formal chl_pkg.sv chl_mem_rd.sv chl_mem_rd_formal.sv
prep -top chl_mem_rd_formal

[files]
rtl/chl_pkg.sv
rtl/chl_mem_rd.sv
formal/mem_tracker/chl_mem_rd_formal.sv

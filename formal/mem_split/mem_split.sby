[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --top chl_mem_addr_formal chl_pkg.sv chl_mem_addr.sv chl_mem_addr_formal.sv
prep -top chl_mem_addr_formal

[files]
rtl/chl_pkg.sv
rtl/chl_mem_addr.sv
formal/mem_split/chl_mem_addr_formal.sv

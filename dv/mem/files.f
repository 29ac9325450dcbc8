+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_mem_rd_if.sv
rtl/chl_mem_wr_if.sv
rtl/chl_tier_wr_if.sv
rtl/chl_ram_1w1r.sv
rtl/chl_mem_fifo.sv
rtl/chl_mem_addr.sv
rtl/chl_mem_rd.sv
rtl/chl_mem_tier.sv
rtl/chl_mem_wr.sv
rtl/chl_mem.sv
rtl/chk/chl_mem_chk.sv
dv/mem/tb_chl_mem.sv

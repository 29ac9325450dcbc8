+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_csr_pkg.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_csr_reg_if.sv
rtl/chl_ram_1p.sv
rtl/chl_csr_apb.sv
rtl/chl_csr_counters.sv
rtl/chl_csr_regs.sv
rtl/chl_csr_tables.sv
rtl/chl_csr.sv
rtl/chk/chl_csr_chk.sv
rtl/chk/chl_csr_cov.sv
dv/csr/tb_chl_csr.sv

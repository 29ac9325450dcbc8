+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_cand_if.sv
rtl/chl_mem_wr_if.sv
rtl/chl_out.sv
rtl/chk/chl_out_chk.sv
dv/out/tb_chl_out.sv

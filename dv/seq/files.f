+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_tile_if.sv
rtl/chl_stage_if.sv
rtl/chl_seq.sv
rtl/chk/chl_seq_chk.sv
dv/seq/tb_chl_seq.sv

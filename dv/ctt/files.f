+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_norm_if.sv
rtl/chl_mem_wr_if.sv
rtl/chl_tile_if.sv
rtl/chl_tier_beat_if.sv
rtl/chl_ram_1p.sv
rtl/chl_ctt_map.sv
rtl/chl_ctt.sv
rtl/chk/chl_ctt_chk.sv
rtl/chk/chl_ctt_cov.sv
dv/ctt/tb_chl_ctt.sv

+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_tier_beat_if.sv
rtl/chl_tier_wr_if.sv
rtl/chl_tier_done_if.sv
rtl/chl_tier_map.sv
rtl/chl_tier.sv
rtl/chk/chl_tier_chk.sv
dv/tier/tb_chl_tier.sv

+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_tile_if.sv
rtl/chl_stage_if.sv
rtl/chl_tier_done_if.sv
rtl/chl_seq.sv
rtl/chl_seq_tier.sv
rtl/chk/chl_seq_chk.sv
rtl/chk/chl_seq_tier_chk.sv
rtl/chk/chl_seq_cov.sv
dv/seq/tb_chl_seq.sv

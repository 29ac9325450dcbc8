rtl/chl_pkg.sv
rtl/chl_spec_if.sv
rtl/chl_norm_if.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_ram_1w1r.sv
rtl/chl_norm_gain_pkg.sv
rtl/chl_bxs_mul.sv
rtl/chl_norm_lane.sv
rtl/chl_norm.sv
rtl/chk/chl_norm_chk.sv
rtl/chk/chl_norm_cov.sv
dv/norm/norm_model_pkg.sv
dv/norm/tb_chl_norm.sv

rtl/chl_pkg.sv
dv/model/chl_model_pkg.sv
dv/model/tb_tier_selftest.sv

rtl/chl_pkg.sv
dv/model/chl_model_pkg.sv
dv/model/tb_model_selftest.sv

+incdir+dv/env
+incdir+dv/top
dv/model/chl_model_pkg.sv
dv/env/chl_tb_buses.sv
dv/env/chl_env_pkg.sv
dv/env/chl_axi_mem.sv
dv/top/chl_cover.sv
dv/top/tb_chl_top.sv

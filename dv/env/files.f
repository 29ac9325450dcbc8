+incdir+dv/env
rtl/chl_pkg.sv
dv/model/chl_model_pkg.sv
dv/env/chl_tb_buses.sv
dv/env/chl_env_pkg.sv
dv/env/chl_axi_mem.sv
dv/env/tb_chl_env.sv

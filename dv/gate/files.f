+define+CHL_NO_MODEL
+incdir+dv/env
rtl/chl_pkg.sv
dv/env/chl_tb_buses.sv
dv/env/chl_env_pkg.sv
dv/env/chl_axi_mem.sv
-f rtl/sram/models.f
dv/gate/tb_chl_gate.sv

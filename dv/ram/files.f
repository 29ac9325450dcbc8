+define+CHL_SRAM_MACROS
-f rtl/sram/models.f
rtl/chl_sram_pkg.sv
rtl/chl_sram_2p_tile.sv
rtl/chl_sram_1p_tile.sv
rtl/chl_sram_2p_array.sv
rtl/chl_sram_1p_array.sv
rtl/chl_ram_1w1r.sv
rtl/chl_ram_1p.sv
dv/ram/tb_chl_ram_1w1r_case.sv
dv/ram/tb_chl_ram_1p_case.sv
dv/ram/tb_chl_ram.sv

+define+CHL_SRAM_MACROS
-f rtl/sram/models.f
rtl/chl_sram_pkg.sv
rtl/chl_sram_1p_tile.sv
rtl/chl_sram_1p_array.sv
-f dv/bxs/files.f

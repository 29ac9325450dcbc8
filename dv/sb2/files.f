+incdir+dv/common
+define+CHL_SRAM_MACROS
-f rtl/sram/models.f
rtl/chl_sram_pkg.sv
rtl/chl_pkg.sv
rtl/chl_stage_if.sv
rtl/chl_mem_rd_if.sv
rtl/chl_dd_if.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_sram_1p_tile.sv
rtl/chl_sram_1p_array.sv
rtl/chl_ram_1p.sv
rtl/chl_sram_2p_tile.sv
rtl/chl_sram_2p_array.sv
rtl/chl_ram_1w1r.sv
rtl/chl_sb_buffer.sv
rtl/chl_sb_delay.sv
rtl/chl_sb_funnel.sv
rtl/chl_sb2_load.sv
rtl/chl_sb2_mask.sv
rtl/chl_sb2_tier_mask.sv
rtl/chl_sb2_window.sv
rtl/chl_sb2.sv
rtl/chk/chl_sb2_chk.sv
dv/sb2/tb_chl_sb2.sv
dv/sb2/tb_chl_sb2_full.sv

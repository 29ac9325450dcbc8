+incdir+dv/common
+define+CHL_SRAM_MACROS
-f rtl/sram/models.f
rtl/chl_sram_pkg.sv
rtl/chl_pkg.sv
rtl/chl_stage_if.sv
rtl/chl_mem_rd_if.sv
rtl/chl_mem_wr_if.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_sram_1p_tile.sv
rtl/chl_sram_1p_array.sv
rtl/chl_ram_1p.sv
rtl/chl_sb_buffer.sv
rtl/chl_sb_delay.sv
rtl/chl_sb_funnel.sv
rtl/chl_sb1_pass.sv
rtl/chl_sb1.sv
rtl/chk/chl_sb1_chk.sv
dv/sb1/tb_chl_sb1.sv
dv/sb1/tb_chl_sb1_full.sv

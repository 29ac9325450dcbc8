+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_bxs_pkg.sv
rtl/chl_dd_if.sv
rtl/chl_hit_if.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_bxs_bank_if.sv
rtl/chl_bxs_fin_if.sv
rtl/chl_bxs_pick_if.sv
rtl/chl_bxs_slot_if.sv
rtl/chl_bxs_trial_if.sv
rtl/chl_ram_1p.sv
rtl/chl_mem_fifo.sv
rtl/chl_bxs_mul.sv
rtl/chl_bxs_div.sv
rtl/chl_bxs_sqrt.sv
rtl/chl_bxs_fin.sv
rtl/chl_bxs_tier.sv
rtl/chl_bxs_prep.sv
rtl/chl_bxs_search.sv
rtl/chl_bxs_queue.sv
rtl/chl_bxs.sv
rtl/chk/chl_bxs_chk.sv
rtl/chk/chl_bxs_cov.sv
+incdir+dv/bxs
dv/bxs/tb_chl_bxs.sv

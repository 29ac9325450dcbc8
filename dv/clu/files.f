rtl/chl_pkg.sv
rtl/chl_clu_pkg.sv
rtl/chl_hit_if.sv
rtl/chl_cand_if.sv
rtl/chl_clu_cluster_if.sv
rtl/chl_clu_scan_if.sv
rtl/chl_clu_short_if.sv
rtl/chl_ram_1w1r.sv
rtl/chl_clu_close.sv
rtl/chl_clu_match.sv
rtl/chl_clu_release.sv
rtl/chl_clu_slots.sv
rtl/chl_clu_storm.sv
rtl/chl_clu.sv
rtl/chk/chl_clu_chk.sv
rtl/chk/chl_clu_span_chk.sv
rtl/chk/chl_clu_cov.sv
dv/clu/chl_clu_tier_cov.sv
+incdir+dv/clu
dv/clu/tb_chl_clu.sv

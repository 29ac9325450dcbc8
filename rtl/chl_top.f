rtl/chl_pkg.sv
rtl/chl_csr_pkg.sv
rtl/chl_ingest_pkg.sv
rtl/chl_bxs_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_norm_gain_pkg.sv
rtl/chl_clu_pkg.sv
rtl/chl_cand_if.sv
rtl/chl_clu_cluster_if.sv
rtl/chl_clu_scan_if.sv
rtl/chl_clu_short_if.sv
rtl/chl_csr_reg_if.sv
rtl/chl_dd_if.sv
rtl/chl_hit_if.sv
rtl/chl_ingest_class_if.sv
rtl/chl_ingest_pkt_if.sv
rtl/chl_mem_rd_if.sv
rtl/chl_mem_wr_if.sv
rtl/chl_norm_if.sv
rtl/chl_spec_if.sv
rtl/chl_stage_if.sv
rtl/chl_tbl_rd_if.sv
rtl/chl_tier_beat_if.sv
rtl/chl_tier_done_if.sv
rtl/chl_tile_if.sv
rtl/chl_tier_wr_if.sv
rtl/chl_bxs_bank_if.sv
rtl/chl_bxs_fin_if.sv
rtl/chl_bxs_pick_if.sv
rtl/chl_bxs_slot_if.sv
rtl/chl_bxs_trial_if.sv
rtl/chl_bxs.sv
rtl/chl_bxs_div.sv
rtl/chl_bxs_fin.sv
rtl/chl_bxs_mul.sv
rtl/chl_bxs_prep.sv
rtl/chl_bxs_queue.sv
rtl/chl_bxs_search.sv
rtl/chl_bxs_sqrt.sv
rtl/chl_bxs_tier.sv
rtl/chl_clu_close.sv
rtl/chl_clu_match.sv
rtl/chl_clu_release.sv
rtl/chl_clu_slots.sv
rtl/chl_clu_storm.sv
rtl/chl_clu.sv
rtl/chl_csr.sv
rtl/chl_csr_apb.sv
rtl/chl_csr_counters.sv
rtl/chl_csr_regs.sv
rtl/chl_csr_tables.sv
rtl/chl_ctt.sv
rtl/chl_ctt_map.sv
rtl/chl_ingest.sv
rtl/chl_ingest_class.sv
rtl/chl_ingest_out.sv
rtl/chl_ingest_parse.sv
rtl/chl_mem.sv
rtl/chl_mem_addr.sv
rtl/chl_mem_fifo.sv
rtl/chl_mem_rd.sv
rtl/chl_mem_tier.sv
rtl/chl_mem_wr.sv
rtl/chl_norm.sv
rtl/chl_norm_lane.sv
rtl/chl_out.sv
rtl/chl_ram_1p.sv
rtl/chl_ram_1w1r.sv
rtl/chl_sb1_pass.sv
rtl/chl_sb1.sv
rtl/chl_sb2.sv
rtl/chl_sb2_load.sv
rtl/chl_sb2_mask.sv
rtl/chl_sb2_tier_mask.sv
rtl/chl_sb2_window.sv
rtl/chl_sb_buffer.sv
rtl/chl_sb_delay.sv
rtl/chl_sb_funnel.sv
rtl/chl_seq.sv
rtl/chl_seq_tier.sv
rtl/chl_tier_map.sv
rtl/chl_tier.sv
rtl/chl_sram_pkg.sv
rtl/chl_sram_1p_array.sv
rtl/chl_sram_1p_tile.sv
rtl/chl_sram_2p_array.sv
rtl/chl_sram_2p_tile.sv
rtl/chl_top.sv

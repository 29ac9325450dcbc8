+define+CHL_SRAM_MACROS
-f rtl/sram/models.f
-f rtl/chl_top.f
rtl/chk/chl_bxs_chk.sv
rtl/chk/chl_clu_chk.sv
rtl/chk/chl_clu_span_chk.sv
rtl/chk/chl_csr_chk.sv
rtl/chk/chl_ctt_chk.sv
rtl/chk/chl_ingest_chk.sv
rtl/chk/chl_mem_chk.sv
rtl/chk/chl_norm_chk.sv
rtl/chk/chl_out_chk.sv
rtl/chk/chl_sb1_chk.sv
rtl/chk/chl_sb2_chk.sv
rtl/chk/chl_seq_chk.sv
rtl/chk/chl_seq_tier_chk.sv
rtl/chk/chl_tier_chk.sv
rtl/chk/chl_bxs_cov.sv
rtl/chk/chl_clu_cov.sv
rtl/chk/chl_ctt_cov.sv
rtl/chk/chl_csr_cov.sv
rtl/chk/chl_ingest_cov.sv
rtl/chk/chl_mem_rd_cov.sv
rtl/chk/chl_mem_wr_cov.sv
rtl/chk/chl_norm_cov.sv
rtl/chk/chl_out_cov.sv
rtl/chk/chl_seq_cov.sv

+incdir+dv/common
rtl/chl_pkg.sv
rtl/chl_ingest_pkg.sv
rtl/chl_spec_if.sv
rtl/chl_ingest_class_if.sv
rtl/chl_ingest_pkt_if.sv
rtl/chl_ram_1w1r.sv
rtl/chl_ingest_class.sv
rtl/chl_ingest_out.sv
rtl/chl_ingest_parse.sv
rtl/chl_ingest.sv
rtl/chk/chl_ingest_chk.sv
rtl/chk/chl_ingest_cov.sv
dv/ingest/ingest_model_pkg.sv
dv/ingest/tb_chl_ingest.sv

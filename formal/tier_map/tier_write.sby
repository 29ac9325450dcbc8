[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang --top chl_tier_formal chl_pkg.sv chl_tier_pkg.sv chl_tier_beat_if.sv chl_tier_wr_if.sv chl_tier_done_if.sv chl_tier_map.sv chl_tier.sv chl_tier_formal.sv
prep -top chl_tier_formal

[files]
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_tier_beat_if.sv
rtl/chl_tier_wr_if.sv
rtl/chl_tier_done_if.sv
rtl/chl_tier_map.sv
rtl/chl_tier.sv
formal/tier_map/chl_tier_formal.sv

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top chl_mem_tier_map_formal chl_pkg.sv chl_tier_pkg.sv chl_mem_tier.sv chl_mem_tier_map_formal.sv -G NUM_CHANNELS=768 -G TIER=0
prep -top chl_mem_tier_map_formal

[files]
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_mem_tier.sv
formal/mem_tier/chl_mem_tier_map_formal.sv

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top tier_map_props chl_pkg.sv chl_tier_pkg.sv chl_tier_map.sv tier_map_props.sv -G NUM_CHANNELS=768 -G TIER=0
prep -top tier_map_props

[files]
rtl/chl_pkg.sv
rtl/chl_tier_pkg.sv
rtl/chl_tier_map.sv
formal/tier_map/tier_map_props.sv

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang chl_ctt_map.sv ctt_map_props.sv --top ctt_map_props -G NUM_CHANNELS=768
prep -top ctt_map_props

[files]
rtl/chl_ctt_map.sv
formal/ctt_map/ctt_map_props.sv

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang chl_pkg.sv sb2_clamp_props.sv --top sb2_clamp_props
prep -top sb2_clamp_props

[files]
rtl/chl_pkg.sv
formal/sb2_clamp/sb2_clamp_props.sv

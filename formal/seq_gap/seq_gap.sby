[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang chl_pkg.sv seq_gap_props.sv --top seq_gap_props
prep -top seq_gap_props

[files]
rtl/chl_pkg.sv
formal/seq_gap/seq_gap_props.sv

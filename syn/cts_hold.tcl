# Hold repair after the clock tree

# Finish hold repair past the default allowance of buffers, a fifth of the instances. The boxcar
# search stops at that allowance with paths into the SRAM data pins still short of the margin.
# Repair after global routing does not reach them, because it takes the wires to those pins for
# long detours, and the routed paths ended with 0.12 ns of hold slack.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose

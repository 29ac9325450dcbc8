# Hold repair after the clock tree

# Finish hold repair past the default allowance of buffers, a fifth of the instances, at which
# every unit stops short of the margin. Repair after global routing does not make up for it at
# the SRAM data pins, because it takes the wires to those pins for long detours. Without this
# step the boxcar search ended with 0.12 ns of routed hold slack.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose

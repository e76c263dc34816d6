# Hold repair after the clock tree, with room for more buffers

# Every register of these units that an input feeds needs padding, because
# the ports are timed against the clock at its source while the registers see
# the whole tree. The flow's repair stops at a fifth more cells, short of that.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose

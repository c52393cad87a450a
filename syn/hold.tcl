# HOLD REPAIR
# Inputs arrive 20 ps after the edge at the port, while the tree delays every register clock, and
# the clock uncertainty counts for hold too. Nearly every input and register path then takes hold
# buffers, more than the 20 percent that repair_timing adds by default, so the cap is lifted here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose

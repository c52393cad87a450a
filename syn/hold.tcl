# UNIT-BORDER CLOCK
# The tree is built, so from here on the border ports are timed against the clock latency of the
# unit's own registers at each corner (border_clock.tcl beside this hook). The repair of the clock
# tree step is moved here, behind that change (SKIP_CTS_REPAIR_TIMING in syn/config.mk), so that it
# never pads the inputs for a border clock without latency.
source [file join [file dirname [info script]] border_clock.tcl]
align_border_clock cts
repair_timing_helper
detailed_placement
check_placement -verbose

# RESET TIMING
# The reset tree is buffered and the clock tree is built by now, so the false path on rst_ni is
# lifted here and recovery and removal are timed and repaired at every register from this step on.
# The constraints of the later steps are written after this hook and keep the change.
set ::sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_ni]

# HOLD REPAIR
# Inputs arrive 20 ps after the edge at the port, while the tree delays every register clock, and
# the clock uncertainty counts for hold too. Nearly every input and register path then takes hold
# buffers, more than the 20 percent that repair_timing adds by default, so the cap is lifted here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose

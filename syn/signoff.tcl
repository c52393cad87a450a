# RESET TIMING
# The clock tree step lifted the false path on rst_ni. Lifting it again here keeps recovery and
# removal timed even if the constraints of this step were written before that.
set ::sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_ni]

# UNIT-BORDER CLOCK
# The border ports are timed against the register latencies of the routed tree at each corner
source [file join [file dirname [info script]] border_clock.tcl]
align_border_clock signoff

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# CELLS AND AREA
# Fillers, taps and decaps are left out, as they are from the final netlist
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master] || [string match "FILLER*" [$master getName]] ||
      [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]

# WORST SLACK PER CORNER
# Setup and hold are the paths of the clock groups, recovery and removal those of the reset pins,
# which the timer keeps in a group of their own
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups [get_name $clock]
}
foreach corner $::env(CORNERS) {
  foreach {check delay groups} [list setup max $clock_groups hold min $clock_groups \
                                  recovery max asynchronous removal min asynchronous] {
    set paths [find_timing_paths -path_group $groups -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out "$check $corner none"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    set endpoint [get_full_name [get_property [lindex $paths 0] endpoint]]
    puts $out [format "%s %s %.1f %s" $check $corner $worst $endpoint]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire was left by the router
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $out "unrouted net [$net getName]"
    }
  }
}
puts $out "unrouted $unrouted"
close $out

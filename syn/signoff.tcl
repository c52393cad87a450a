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
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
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

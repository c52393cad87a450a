# OPTIONS
array set option {
  -top ""
  -f ""
  -sdc ""
  -out ""
  -threads 1
  -effort medium
  -memory_max_bits 4096
  -stages ""
  -check ""
}
set libs {}
set dont_use {}
foreach {name value} $argv {
  switch -- $name {
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    default {
      if {![info exists option($name)]} {
        error "synth.tcl: unknown option $name"
      }
      set option($name) $value
    }
  }
}
foreach name {-top -f -sdc -out} {
  if {$option($name) eq ""} {
    error "synth.tcl: $name is required"
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no -lib given"
}
set out $option(-out)
file mkdir $out

# FILE LIST
# Only plain paths and +define+ lines are expected in the project's lists.
set sources {}
set defines {}
set list_file [open $option(-f) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    foreach define [lrange [split $line "+"] 2 end] {
      if {$define ne ""} {
        lappend defines $define
      }
    }
  } elseif {[string match "+*" $line] || [string match "-*" $line]} {
    error "synth.tcl: unparsed line in $option(-f): $line"
  } else {
    lappend sources $line
  }
}
close $list_file

# LIBRARIES
# The first library sets the time unit, so the standard cells (ps) go ahead of the macros (ns).
set_thread_count $option(-threads)
foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use -quiet [get_lib_cells $pattern]
}

# DESIGN
set read_args [list -top $option(-top) -ignore_assertions]
foreach define $defines {
  lappend read_args -define $define
}
read_rtl {*}$read_args {*}$sources
set_memory_limit $option(-memory_max_bits)
set_design_rules -same_polarity
read_sdc $option(-sdc)

# The stages only guide the equivalence check, the netlist is the same without them
set synth_args [list -effort $option(-effort)]
if {$option(-stages) ne ""} {
  lappend synth_args -stages $option(-stages)
}
synthesize {*}$synth_args

# REPORTS
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_design_area > $out/area.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 1 > $out/worst.txt
report_checks -path_count 30 -format end > $out/endpoints.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] > $out/worst_internal.txt
report_check_types > $out/limits.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1000000 -format end \
  -as_given > $out/through.txt
write_netlist $out/netlist.v

# PATHS OF THE ESTIMATE
# Each path is a header line and one row per cell. The first row is the launching register or
# the buffer behind the input port, so the logic depth is the row count less one.
proc is_port {name} {
  return [expr {[string first "/" $name] < 0}]
}

proc read_estimate_paths {file_name} {
  set paths {}
  set current {}
  set handle [open $file_name r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> start end slack]} {
      if {[llength $current]} {
        lappend paths $current
      }
      set current [dict create start $start end $end slack $slack rows 0]
    } elseif {[llength $current] && [regexp {^\s+-?[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+\S+} $line]} {
      dict incr current rows
    } elseif {[llength $current] && ![regexp {^\s+arrival} $line]} {
      lappend paths $current
      set current {}
    }
  }
  if {[llength $current]} {
    lappend paths $current
  }
  close $handle
  return $paths
}

proc path_text {path} {
  return [format "%s -> %s, depth %d, slack %.0f ps" [dict get $path start] [dict get $path end] \
    [expr {[dict get $path rows] - 1}] [dict get $path slack]]
}

set paths [read_estimate_paths $out/estimate.txt]
if {[llength $paths] == 0} {
  error "synth.tcl: no timed path in $out/estimate.txt"
}
set worst {}
set worst_internal {}
foreach path $paths {
  if {![llength $worst] || [dict get $path slack] < [dict get $worst slack]} {
    set worst $path
  }
  set internal [expr {![is_port [dict get $path start]] && ![is_port [dict get $path end]]}]
  if {$internal && (![llength $worst_internal] || [dict get $path slack] < [dict get $worst_internal slack])} {
    set worst_internal $path
  }
}

# PATHS WITHOUT A REGISTER
# One line per output that an input reaches through logic alone. A report that is neither such
# lines nor the word that no path was found stops the run.
proc read_through_paths {file_name} {
  set paths {}
  set handle [open $file_name r]
  set text [read $handle]
  close $handle
  set none [regexp -nocase {no path(s)? (is |was )?found} $text]
  foreach line [split $text "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+|\S+), from (\S+)} $line -> end slack start]} {
      lappend paths [list $start $end $slack]
    }
  }
  if {!$none && [llength $paths] == 0} {
    error "synth.tcl: cannot read the paths from inputs to outputs in $file_name"
  }
  if {$none && [llength $paths]} {
    error "synth.tcl: $file_name lists paths and says that none was found"
  }
  return $paths
}

set through_paths [read_through_paths $out/through.txt]

# NETLIST CHECK
# A check file defines check_netlist, which writes its report and returns the count of faults
set check_faults ""
if {$option(-check) ne ""} {
  source $option(-check)
  set check_faults [check_netlist $out/check.txt]
}

# SUMMARY
set cells [get_cells *]
set macros {}
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    lappend macros $cell
  }
}
set registers [expr {[llength [all_registers -cells]] - [llength $macros]}]
set handle [open $out/area.txt r]
set area_text [read $handle]
close $handle
if {![regexp {([0-9.]+)\s*$} $area_text -> area]} {
  error "synth.tcl: no area in $out/area.txt"
}

set summary [open $out/summary.txt w]
puts $summary "top: $option(-top)"
puts $summary "files: $option(-f)"
puts $summary "constraints: $option(-sdc)"
puts $summary "cells: [llength $cells]"
puts $summary "registers: $registers"
puts $summary "macros: [llength $macros]"
puts $summary "area: $area"
puts $summary [format "worst slack (estimate): %.0f ps" [dict get $worst slack]]
puts $summary "worst path: [path_text $worst]"
if {[llength $worst_internal]} {
  puts $summary "worst register path: [path_text $worst_internal]"
} else {
  puts $summary "worst register path: none among the paths of the estimate"
}
puts $summary [format "worst slack (netlist, ideal clock, no repair): %.0f ps" [worst_slack -max]]
puts $summary "paths through the unit without a register: [llength $through_paths]"
foreach path [lrange $through_paths 0 9] {
  lassign $path start end slack
  puts $summary "path without a register: $start -> $end, slack $slack ps"
}
if {$check_faults ne ""} {
  puts $summary "netlist check $option(-check): $check_faults faults, see check.txt"
}
puts $summary "timing: [expr {[dict get $worst slack] < 0 ? "missed" : "met"}]"
close $summary

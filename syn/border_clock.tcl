# UNIT-BORDER CLOCK IN LAYOUT
# syn/unit.sdc times every unit-border port against the virtual clock clk_border, which has no
# latency, so that synthesis sees it ideal. From clock tree synthesis on, a border port is timed as
# if the clock reached the far side at the smallest (early) and the largest (late) latency of the
# unit's own registers at each corner, the smallest for the latest required time of an output and
# the earliest arrival of an input, the largest for the others.
#
# A virtual clock has one source latency across both corners, and a latency set with -min and
# -max is read with one early and one late value too, so neither holds the rule at WC and BC at
# once. A delay with -reference_pin is counted from the arrival of clk at that pin, at each corner
# and for early and late paths apart. Every border delay is therefore moved here from clk_border to
# clk, once against the earliest register clock pin of each corner and once against the latest: an
# input's late delay and an output's early delay from the latest pins, an input's early delay and
# an output's late delay from the earliest. The delays themselves are those of syn/unit.sdc, read
# back from the constraints in force.
#
# Note that this needs a timer that keeps delays with different reference pins on one port and
# clock apart, the worse one holding where they meet. OpenROAD's own timer keeps one reference pin
# per port and clock edge, the last one set, which would time every delay of a port from one pin.
#
# align_border_clock runs after the tree is built, and again before the sign-off figures with the
# routed tree. Each run appends the latencies of each corner and the pins it chose to
# border_clock.rpt in the reports folder.

# Earliest and latest arrival of clk at a register clock pin at one corner, from
# report_clock_latency (rise to rise, the registers are rising-edge), as {value pin value pin}. The
# earliest has its value in the column of the minimum, the latest in that of the maximum.
proc border_clock_extremes {corner} {
  set file_name [file join $::env(REPORTS_DIR) border_clock_latency_$corner.txt]
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 2 > $file_name
  set handle [open $file_name r]
  set text [read $handle]
  close $handle
  set early {}
  set late {}
  set section ""
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(rise|fall) -> (rise|fall)} $line -> from to]} {
      set section "$from$to"
    } elseif {$section eq "riserise" &&
              [regexp {^(\s*)(-?[0-9.]+)\s+network latency (\S+)\s*$} $line -> indent value pin]} {
      if {[string length $indent] < 8} {
        set early [list $value $pin]
      } else {
        set late [list $value $pin]
      }
    }
  }
  if {![llength $early] || ![llength $late]} {
    error "border_clock.tcl: no register latency of clk at $corner in $file_name"
  }
  return [concat $early $late]
}

# The border delays now in force, from the constraints as write_sdc gives them: a list of
# {command value min_max clock reference port}
proc border_clock_delays {} {
  set file_name [file join $::env(REPORTS_DIR) border_clock_constraints.sdc]
  write_sdc -no_timestamp $file_name
  set handle [open $file_name r]
  set text [read $handle]
  close $handle
  set delays {}
  foreach line [split $text "\n"] {
    if {![regexp {^(set_input_delay|set_output_delay) (-?[0-9.]+) -clock \[get_clocks \{(\S+)\}\] -(min|max) -add_delay (.*)\[get_ports \{(.+)\}\]$} \
            $line -> command value clock min_max rest port]} {
      if {[string match "set_*put_delay *" $line]} {
        error "border_clock.tcl: cannot read the port delay: $line"
      }
      continue
    }
    set reference ""
    regexp {\-reference_pin \[get_pins \{(\S+)\}\]} $rest -> reference
    lappend delays [list $command $value $min_max $clock $reference $port]
  }
  return $delays
}

proc align_border_clock {step} {
  set border [get_clocks -quiet clk_border]
  if {[llength $border] == 0} {
    error "border_clock.tcl: the constraints have no clock clk_border"
  }
  set out [open [file join $::env(REPORTS_DIR) border_clock.rpt] a]
  set early_pins {}
  set late_pins {}
  foreach corner $::env(CORNERS) {
    lassign [border_clock_extremes $corner] early early_pin late late_pin
    puts $out [format "%s %s early %.2f %s late %.2f %s" $step $corner $early $early_pin $late $late_pin]
    if {[lsearch -exact $early_pins $early_pin] < 0} {
      lappend early_pins $early_pin
    }
    if {[lsearch -exact $late_pins $late_pin] < 0} {
      lappend late_pins $late_pin
    }
  }

  # Group the ports by delay, so that each value is one command per reference pin
  set groups [dict create]
  foreach delay [border_clock_delays] {
    lassign $delay command value min_max clock reference port
    if {$clock eq "clk_border" || ($clock eq "clk" && $reference ne "")} {
      dict lappend groups [list $command $value $min_max] $port
    }
  }
  if {[dict size $groups] == 0} {
    error "border_clock.tcl: no port delay on clk_border"
  }
  set moved 0
  dict for {key ports} $groups {
    lassign $key command value min_max
    set ports [lsort -unique $ports]
    set objects [get_ports $ports]
    if {$command eq "set_input_delay"} {
      unset_input_delay -$min_max -clock clk_border $objects
      unset_input_delay -$min_max -clock clk $objects
      set pins [expr {$min_max eq "max" ? $late_pins : $early_pins}]
    } else {
      unset_output_delay -$min_max -clock clk_border $objects
      unset_output_delay -$min_max -clock clk $objects
      set pins [expr {$min_max eq "max" ? $early_pins : $late_pins}]
    }
    foreach pin $pins {
      $command -$min_max $value -clock clk -reference_pin [get_pins $pin] -add_delay $objects
    }
    incr moved [llength $ports]
  }
  puts $out "$step border port delays moved to clk with reference pins: $moved"
  close $out
}

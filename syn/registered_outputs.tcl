# OUTPUTS WITH A REGISTERED BUDGET
# The named output budgets of syn/unit.sdc (80 percent at the driving unit, 30 percent at the
# reading one) hold only while every bit of these outputs leaves a register with at most one
# buffer on the way. The ASAP7 registers with reset have only an inverted
# output, so one inverter that restores the polarity is allowed as well. A bit with neither a
# register nor an input behind it is tied to a constant, has no timed path and passes. Runs on the linked
# netlist of each unit named below, writes one line per bit that breaks the rule or is constant, and
# returns the count of broken bits.
set registered_outputs {
  fb_cfg {cfg_o* way_live_o* way_alloc_o* agent_snoopable_o* agent_evict_ok_o*}
  fb_req_ingress {admit_req_o* admit_mark_o* rsp_valid_o rsp_flit_o* reserve_raise_o}
  fb_tracker {free_o alloc_slot_o*}
  fb_backinv {sweep_valid_o* sweep_op_o* line_o*}
}

proc check_netlist {file_name} {
  global registered_outputs
  set out [open $file_name w]
  set checked 0
  set broken 0
  set constant 0
  set unit [current_design]
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $unit]} {
    set unit [get_name $unit]
  }
  if {![dict exists $registered_outputs $unit]} {
    error "registered_outputs.tcl: no outputs are named for $unit"
  }
  foreach pattern [dict get $registered_outputs $unit] {
    foreach port [get_ports -quiet $pattern] {
      incr checked
      set registers 0
      set others {}
      foreach cell [get_fanin -to $port -only_cells -flat] {
        set master [get_property $cell ref_name]
        if {[get_full_name $cell] eq ""} {
          continue
        } elseif {[string match "DFF*" $master]} {
          incr registers
        } else {
          lappend others $master
        }
      }
      set ties [llength [lsearch -all -glob $others TIE*]]
      set others [lsearch -all -inline -not -glob $others TIE*]
      set inputs 0
      foreach start [get_fanin -to $port -startpoints_only -flat] {
        if {[string first "/" [get_full_name $start]] < 0} {
          incr inputs
        }
      }
      set inverters [llength [lsearch -all -glob $others INV*]]
      set buffers [llength [lsearch -all -glob $others BUF*]]
      set drive [expr {$inverters <= 1 && $buffers <= 1 && $inverters + $buffers == [llength $others]}]
      if {$registers == 0 && $inputs == 0 && $drive} {
        incr constant
        puts $out "constant: [get_full_name $port]"
      } elseif {$registers != 1 || $ties || !$drive} {
        incr broken
        puts $out "not from a register: [get_full_name $port], $registers registers, cells $others"
      }
    }
  }
  puts $out "registered outputs checked: $checked"
  puts $out "registered outputs tied to a constant: $constant"
  puts $out "registered outputs not straight from a register: $broken"
  close $out
  if {$checked == 0} {
    error "registered_outputs.tcl: no registered output found"
  }
  return $broken
}

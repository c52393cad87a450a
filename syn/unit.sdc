# Times in ps, as in the ASAP7 standard cell libraries
set clk_period 2600
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# UNIT BORDERS
# A neighbouring unit is taken to launch from a register with some logic behind it and to
# capture after some logic of its own, so each side gets 40 percent of the period.
set io_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock clk $io_inputs
set_input_delay -min 20 -clock clk $io_inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# The configuration and the way and agent masks leave fb_cfg straight from registers, so they
# arrive early wherever a unit reads them
set config_inputs {}
foreach pattern {cfg_i* way_live_i* way_alloc_i* agent_snoopable_i* agent_evict_ok_i*} {
  set config_inputs [concat $config_inputs [get_ports -quiet $pattern]]
}
if {[llength $config_inputs]} {
  set_input_delay -max [expr {$clk_period * 0.1}] -clock clk $config_inputs
}

# Reset is asynchronous and comes from the slice's reset synchronizer
set_false_path -from [get_ports rst_ni]

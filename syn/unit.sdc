# Times in ps, as in the ASAP7 standard cell libraries
set clk_period 2600
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# UNIT BORDERS
# The driving unit's output delay and the receiving unit's input delay add up to the period and a
# 10 percent wire margin, so each side of a border keeps 45 percent of the period. A path that
# enters and leaves a unit without a register cannot meet this and must be registered.
set io_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.55}] -clock clk $io_inputs
set_input_delay -min 20 -clock clk $io_inputs
set_output_delay -max [expr {$clk_period * 0.55}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# CONFIGURATION
# fb_cfg drives the configuration and the way and agent masks straight from registers, so its
# outputs are given 85 percent and the units that read them 25 percent.
set config_outputs {}
foreach pattern {cfg_o* way_live_o* way_alloc_o* agent_snoopable_o* agent_evict_ok_o*} {
  set config_outputs [concat $config_outputs [get_ports -quiet $pattern]]
}
if {[llength $config_outputs]} {
  set_output_delay -max [expr {$clk_period * 0.85}] -clock clk $config_outputs
}
set config_inputs {}
foreach pattern {cfg_i* way_live_i* way_alloc_i* agent_snoopable_i* agent_evict_ok_i*} {
  set config_inputs [concat $config_inputs [get_ports -quiet $pattern]]
}
if {[llength $config_inputs]} {
  set_input_delay -max [expr {$clk_period * 0.25}] -clock clk $config_inputs
}

# Reset is asynchronous and comes from the slice's reset synchronizer
set_false_path -from [get_ports rst_ni]

# Times in ps, as in the ASAP7 standard cell libraries
set clk_period 2600
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# PORT BUDGETS
# Agent channels, AXI and APB all run on clk. The fabric side is given 40 percent of the
# period at most and holds its outputs for 20 ps at least.
set io_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock clk $io_inputs
set_input_delay -min 20 -clock clk $io_inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# Reset is asynchronous and enters through the synchronizer
set_false_path -from [get_ports rst_ni]

# Times in ps, as in the ASAP7 standard cell libraries
set clk_period 2600
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# UNIT-BORDER CLOCK
# In the slice the register on the far side of a unit border hangs on the same balanced clock tree
# as the unit's own registers, so a border is timed against a virtual clock of the same period and
# not against the ideal edge of clk at the port. The virtual clock has no latency here, so that
# synthesis sees it ideal. After clock tree synthesis, layout gives it at each corner the smallest
# and the largest clock latency of the unit's registers as its early and late source latency
# (tools/pnr.mk). It takes the uncertainty of clk, which then holds for the outputs it captures too.
# The slice ports keep clk, because the fabric, not a unit, is on their far side.
set border_clock clk_border
create_clock -name $border_clock -period $clk_period
set_clock_uncertainty 50 [get_clocks $border_clock]

# The unit is the top of the run. current_design gives its name in layout, and an object that
# get_name resolves in synthesis.
set unit [current_design]
if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $unit]} {
  set unit [get_name $unit]
}

proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    set ports [concat $ports [get_ports -quiet $pattern]]
  }
  return $ports
}

# SLICE PORTS
# A unit port wired straight to a port of the slice takes the slice budgets of fb_home_slice.sdc,
# on clk.
set slice_ports {
  fb_cfg {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* prdata_o* pready_o
    pslverr_o irq_o way_drained_o* way_power_good_i* link_remote_ready_i}
  fb_req_ingress {req_valid_i req_flit_i* req_credit_o}
  fb_tracker {rsp_valid_o rsp_flit_o* rsp_credit_i}
  fb_snoop {snp_valid_o snp_flit_o* snp_credit_i rsp_valid_i rsp_flit_i* rsp_credit_o}
  fb_mem_if {m_axi_*}
  fb_databuf {dat_in_valid_i dat_in_flit_i* dat_in_credit_o dat_out_valid_o dat_out_flit_o*
    dat_out_credit_i link_out_credit_i}
  fb_link {lreq_valid_o lreq_flit_o* lreq_credit_i lsnp_valid_i lsnp_flit_i* lsnp_credit_o
    lrsp_out_valid_o lrsp_out_flit_o* lrsp_out_credit_i lrsp_in_valid_i lrsp_in_flit_i*
    lrsp_in_credit_o ldat_out_valid_o ldat_out_flit_o* ldat_out_credit_i ldat_in_valid_i
    ldat_in_flit_i* ldat_in_credit_o link_ready_o link_ready_i}
}
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set slice_inputs {}
set slice_outputs {}
if {[dict exists $slice_ports $unit]} {
  foreach port [ports_of [dict get $slice_ports $unit]] {
    if {[lsearch -exact $inputs $port] >= 0} {
      lappend slice_inputs $port
    } else {
      lappend slice_outputs $port
    }
  }
}
set border_inputs {}
foreach port $inputs {
  if {[lsearch -exact $slice_inputs $port] < 0} {
    lappend border_inputs $port
  }
}
set border_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $slice_outputs $port] < 0} {
    lappend border_outputs $port
  }
}

# UNIT BORDERS
# The driving unit's output delay and the receiving unit's input delay add up to the period and a
# 10 percent wire margin, so each side of a border keeps 45 percent of the period. A path that
# enters and leaves a unit without a register cannot meet this and must be registered. Every port
# but the slice ports, rst_ni included, is on the unit-border clock.
if {[llength $border_inputs]} {
  set_input_delay -max [expr {$clk_period * 0.55}] -clock $border_clock $border_inputs
  set_input_delay -min 20 -clock $border_clock $border_inputs
}
if {[llength $border_outputs]} {
  set_output_delay -max [expr {$clk_period * 0.55}] -clock $border_clock $border_outputs
  set_output_delay -min -20 -clock $border_clock $border_outputs
}
if {[llength $slice_inputs]} {
  set_input_delay -max [expr {$clk_period * 0.4}] -clock clk $slice_inputs
  set_input_delay -min 20 -clock clk $slice_inputs
}
if {[llength $slice_outputs]} {
  set_output_delay -max [expr {$clk_period * 0.4}] -clock clk $slice_outputs
  set_output_delay -min -20 -clock clk $slice_outputs
}

# CONFIGURATION
# fb_cfg drives the configuration and the way and agent masks straight from registers (each bit
# of its netlist is a register output, at most buffered), so its outputs are given 80 percent and
# the units that read them 30 percent.
set config_outputs [ports_of {cfg_o* way_live_o* way_alloc_o* agent_snoopable_o* agent_evict_ok_o*}]
if {[llength $config_outputs]} {
  set_output_delay -max [expr {$clk_period * 0.8}] -clock $border_clock $config_outputs
}
set config_inputs [ports_of {cfg_i* way_live_i* way_alloc_i* agent_snoopable_i* agent_evict_ok_i*}]
if {[llength $config_inputs]} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock $border_clock $config_inputs
}

# ADMITTED REQUEST
# fb_req_ingress drives admit_req_o straight from the register at the head of its queue, so it is
# given 80 percent, and fb_tracker, which writes the request into its free entries, and fb_sf_pipe,
# which chooses its lookup at P0 in the same cycle, read it at 30 percent. The marks that the
# tracker entry keeps with the request (admit_mark_o) leave a register of their own the same way.
if {$unit eq "fb_req_ingress"} {
  set_output_delay -max [expr {$clk_period * 0.8}] -clock $border_clock \
    [ports_of {admit_req_o* admit_mark_o*}]
}
if {$unit in {fb_tracker fb_sf_pipe}} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock $border_clock [ports_of {admit_req_i*}]
}
if {$unit eq "fb_tracker"} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock $border_clock [ports_of {admit_mark_i*}]
}

# INPUTS OF THE P0 CHOICE
# Every input of fb_sf_pipe that its P0 choice reads comes from a register of its driving unit
# or is captured at the pipe's border first. fb_tracker drives its free flag and the slot of the
# next admitted request (free_o, alloc_slot_o) straight from registers, and fb_backinv the sweep
# operations (sweep_valid_o, sweep_op_o), so these outputs get 80 percent and their inputs 30
# percent: admit_free_i, admit_slot_i, sweep_valid_i and sweep_op_i of fb_sf_pipe, and trk_free_i
# of fb_req_ingress. The operations of the tracker's issue ports are captured at the pipe's
# border. The admitted request's valid (admit_valid_i) keeps the default and is taken last.
# fb_backinv also drives the lines of its entries (line_o) from the entry registers, which every
# tracker entry compares with its own line, so the tracker reads them (bi_line_i) at 30 percent.
# fb_req_ingress drives its retry, grant and error responses from a register, so the tracker reads
# them (ing_rsp_valid_i, ing_rsp_flit_i) at 30 percent as well. Its flag of a raised class reserve
# not yet backed (reserve_raise_o) leaves a register too, and fb_cfg reads it (reserve_raise_i) at
# 30 percent.
set registered_outputs {
  fb_tracker {free_o alloc_slot_o*}
  fb_backinv {sweep_valid_o* sweep_op_o* line_o*}
  fb_req_ingress {rsp_valid_o rsp_flit_o* reserve_raise_o}
}
set registered_inputs {
  fb_sf_pipe {admit_free_i admit_slot_i* sweep_valid_i* sweep_op_i*}
  fb_req_ingress {trk_free_i}
  fb_tracker {bi_line_i* ing_rsp_valid_i ing_rsp_flit_i*}
  fb_cfg {reserve_raise_i}
}
if {[dict exists $registered_outputs $unit]} {
  set_output_delay -max [expr {$clk_period * 0.8}] -clock $border_clock \
    [ports_of [dict get $registered_outputs $unit]]
}
if {[dict exists $registered_inputs $unit]} {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock $border_clock \
    [ports_of [dict get $registered_inputs $unit]]
}

# RESET
# rst_ni stands for the output of the slice's reset synchronizer, a register of fb_home_slice on
# the same tree, so it is on the unit-border clock and arrives early, at a quarter of the period.
# The reset is unbuffered until
# placement and is not timed before the clock tree. The layout hooks lift this false path after
# clock tree synthesis, and recovery and removal are timed from then on.
set_input_delay -max [expr {$clk_period * 0.25}] -clock $border_clock [get_ports rst_ni]
set_input_delay -min 20 -clock $border_clock [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

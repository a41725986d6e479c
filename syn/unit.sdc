# a unit synthesized or laid out alone sees the core clock, and hbf_ingress
# also the afe frame clocks of the top; the flow reads a copy of this file,
# so the shared parts are found through the config
source $::env(HBF_SYN_DIR)/clocks.sdc

# A neighbour's register launches no sooner than this after the clock edge
# at the registers, or every registered input fails hold once the unit's own
# tree is built.
set io_min 50

# A unit whose own tree is far from the insertion is given the difference as
# HBF_TREE_LAG, and its ports are timed against its own tree. In the block,
# the balanced tree reaches this unit's clock pin that much sooner or later,
# and every register, the neighbours' included, at one time.
set io_latency $tree_insertion
if {[info exists ::env(HBF_TREE_LAG)] && $::env(HBF_TREE_LAG) != ""} {
  set io_latency [expr {$tree_insertion + $::env(HBF_TREE_LAG)}]
}
create_core_clocks $io_latency

source $::env(HBF_SYN_DIR)/boundary.tcl

set unit $::env(DESIGN_NAME)
if {[dict exists $boundary $unit]} {
  foreach {name own other} [dict get $boundary $unit] {
    if {[llength [get_ports -quiet [list $name "$name\\\[*\\\]"]]] == 0} {
      error "unit.sdc: no port $name on $unit"
    }
  }
}

# the ports of the block keep the block's own delays; the afe ports and the
# trigger are constrained by afe.sdc
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string match afe_* $name] || $name == "tx_trigger"} {
    continue
  }
  set minimum [expr {[block_port $name] ? $core_input_min : $io_min}]
  set_core_input_delay $io_latency [boundary_delay $unit $name input] $minimum $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set minimum [expr {[block_port $name] ? $core_output_min : $io_min}]
  set_core_output_delay $io_latency [boundary_delay $unit $name output] $minimum $port
}

if {[llength [get_ports -quiet afe_clk*]] > 0} {
  source $::env(HBF_SYN_DIR)/afe.sdc
}

set_port_loads

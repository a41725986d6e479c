# a unit synthesized or laid out alone sees the core clock, and hbf_ingress
# also the afe frame clocks of the top
set clk_period 3000

# The neighbouring units' registers hang on the same balanced core clock tree,
# so a port's neighbour launches and captures about one tree insertion delay
# after the ideal edge. The minimum delays carry that budget, or every
# registered input fails hold once this unit's own tree is built.
set tree_insertion 200
set io_min 50

create_clock -name core_clk -period $clk_period [get_ports clk]

# A unit whose own tree is longer than that budget by HBF_TREE_LAG has its
# ports timed against a virtual clock late by the difference, because the
# block's balanced tree delays its neighbours as much. The same latency on
# core_clk keeps the timing before the tree is built unchanged, and the
# propagated clock replaces it afterwards.
set io_clock core_clk
if {[info exists ::env(HBF_TREE_LAG)] && $::env(HBF_TREE_LAG) > 0} {
  set io_clock core_io
  create_clock -name $io_clock -period $clk_period
  set_clock_latency $::env(HBF_TREE_LAG) [get_clocks [list core_clk $io_clock]]
}

source $::env(HBF_SYN_DIR)/boundary.tcl

set unit $::env(DESIGN_NAME)
if {[dict exists $boundary $unit]} {
  foreach {name own other} [dict get $boundary $unit] {
    if {[llength [get_ports -quiet [list $name "$name\\\[*\\\]"]]] == 0} {
      error "unit.sdc: no port $name on $unit"
    }
  }
}

# the afe ports and the trigger are constrained by afe.sdc
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string match afe_* $name] || $name == "tx_trigger"} {
    continue
  }
  set_input_delay -clock $io_clock -max [boundary_delay $unit $name input] $port
  set_input_delay -clock $io_clock -min [expr {$tree_insertion + $io_min}] $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set_output_delay -clock $io_clock -max [boundary_delay $unit $name output] $port
  set_output_delay -clock $io_clock -min [expr {$io_min - $tree_insertion}] $port
}

# the flow reads a copy of this file, so the shared part is found through the
# config
if {[llength [get_ports -quiet afe_clk*]] > 0} {
  source $::env(HBF_SYN_DIR)/afe.sdc
}

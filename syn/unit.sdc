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
  set_input_delay -clock core_clk -max [boundary_delay $unit $name input] $port
  set_input_delay -clock core_clk -min [expr {$tree_insertion + $io_min}] $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set_output_delay -clock core_clk -max [boundary_delay $unit $name output] $port
  set_output_delay -clock core_clk -min [expr {$io_min - $tree_insertion}] $port
}

# the flow reads a copy of this file, so the shared part is found through the
# config
if {[llength [get_ports -quiet afe_clk*]] > 0} {
  source $::env(HBF_SYN_DIR)/afe.sdc
}

# the flow reads a copy of this file, so the shared parts are found through
# the config
source $::env(HBF_SYN_DIR)/clocks.sdc

# The port delays below are given against the clock at the block's
# registers, tree_insertion after the clk port, which is what every unit
# layout assumes. The integrator's registers on these ports must be clocked
# from the same balanced tree, or the delays must be moved by the difference.
create_core_clocks $tree_insertion

set core_inputs [list]
foreach input [all_inputs -no_clocks] {
  set name [get_full_name $input]
  if {![string match afe_* $name] && $name != "tx_trigger"} {
    lappend core_inputs $input
  }
}
set core_outputs [all_outputs]

set_core_input_delay $tree_insertion $core_input_max $core_input_min $core_inputs
set_core_output_delay $tree_insertion $core_output_max $core_output_min $core_outputs

# afe frame clocks, shared with hbf_ingress laid out alone
source $::env(HBF_SYN_DIR)/afe.sdc

set_port_loads

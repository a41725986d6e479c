# asap7 units are the picosecond and the femtofarad
set clk_period 3000

# The block's registers sit on one balanced core clock tree about this long,
# and every port delay of the block and of a unit alone is given against the
# clock edge at those registers, this much after the clock port. A
# neighbour's register, or the integrator's for a port of the block, then
# launches and captures where the unit's own registers do.
set tree_insertion 200

# ports of the block, against that clock
set core_input_max 600
set core_input_min 50
set core_output_max 600
set core_output_min 50

# clock margins
set core_setup_uncertainty 150
set core_hold_uncertainty 30
set afe_setup_uncertainty 250
set afe_hold_uncertainty 50

# port electrical budget
set input_driver BUFx2_ASAP7_75t_R
set input_driver_pin Y
set output_load 4.0

# The core clock carries the insertion as its ideal latency, so the timing
# before the tree is built sees its registers there, and the propagated tree
# replaces it. The flow drops every clock latency at clock tree synthesis,
# the virtual clock's too, so the port delays add the insertion themselves.
proc create_core_clocks {latency} {
  create_clock -name core_clk -period $::clk_period [get_ports clk]
  create_clock -name core_io -period $::clk_period
  set_clock_latency $latency [get_clocks core_clk]
  set_clock_uncertainty -setup $::core_setup_uncertainty [get_clocks {core_clk core_io}]
  set_clock_uncertainty -hold $::core_hold_uncertainty [get_clocks {core_clk core_io}]
}

proc set_core_input_delay {latency max min ports} {
  set_input_delay -clock core_io -max [expr {$latency + $max}] $ports
  set_input_delay -clock core_io -min [expr {$latency + $min}] $ports
}

proc set_core_output_delay {latency max min ports} {
  set_output_delay -clock core_io -max [expr {$max - $latency}] $ports
  set_output_delay -clock core_io -min [expr {$min - $latency}] $ports
}

proc set_port_loads {} {
  set_driving_cell -lib_cell $::input_driver -pin $::input_driver_pin [all_inputs]
  set_load $::output_load [all_outputs]
}

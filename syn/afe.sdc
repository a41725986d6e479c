# needs clocks.sdc and the core clocks
set afe_period 25000
set afe_input_max 5000
set afe_input_min 1000

# afe frame clocks, one per port; afe_data is flattened, port by port
set ports [llength [get_ports afe_clk*]]
set port_bits [expr [llength [get_ports afe_data*]] / $ports]

# a unit built with one port has afe_clk and afe_rst_n as plain one-bit ports
proc afe_port_bit {name port} {
  set bit [get_ports -quiet "$name\[$port\]"]
  if {[llength $bit] == 0} {
    set bit [get_ports $name]
  }
  return $bit
}

for {set port 0} {$port < $ports} {incr port} {
  set afe_clk afe_clk_$port

  create_clock -name $afe_clk -period $afe_period [afe_port_bit afe_clk $port]
  set_clock_uncertainty -setup $afe_setup_uncertainty [get_clocks $afe_clk]
  set_clock_uncertainty -hold $afe_hold_uncertainty [get_clocks $afe_clk]

  set afe_inputs [afe_port_bit afe_rst_n $port]
  for {set bit 0} {$bit < $port_bits} {incr bit} {
    lappend afe_inputs [get_ports "afe_data\[[expr $port * $port_bits + $bit]\]"]
  }
  set_input_delay -clock $afe_clk -max $afe_input_max $afe_inputs
  set_input_delay -clock $afe_clk -min $afe_input_min $afe_inputs

  # the trigger is launched on the falling adc edge and reaches every port
  # within a quarter period of skew
  set_input_delay -clock $afe_clk -clock_fall -add_delay -max [expr $afe_period / 4] \
    [get_ports tx_trigger]
  set_input_delay -clock $afe_clk -clock_fall -add_delay -min 0 [get_ports tx_trigger]

  # gray pointers, the reset handshake levels and the fifo words cross through
  # two-stage synchronizers; bound each crossing to one core period so the bits
  # of a gray pointer cannot skew past one sample of the synchronizer, and drop
  # the hold checks, which have no meaning between asynchronous clocks
  set core_clocks [get_clocks {core_clk core_io}]
  set_max_delay $clk_period -from $core_clocks -to [get_clocks $afe_clk]
  set_max_delay $clk_period -from [get_clocks $afe_clk] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks $afe_clk]
  set_false_path -hold -from [get_clocks $afe_clk] -to $core_clocks
}

# No logic joins two afe ports. These paths are cut only once every clock
# exists, because the loop above cannot name a clock it has not made yet.
for {set port 0} {$port < $ports} {incr port} {
  for {set other 0} {$other < $ports} {incr other} {
    if {$other != $port} {
      set_false_path -from [get_clocks afe_clk_$port] -to [get_clocks afe_clk_$other]
    }
  }
}

# the core copy of the trigger goes through a two-stage synchronizer
set_false_path -from [get_ports tx_trigger] -to [get_clocks core_clk]

set results $::env(RESULTS_DIR)
source $::env(HBF_SYN_DIR)/clocks.sdc
source $::env(HBF_SYN_DIR)/boundary.tcl

# Each black-boxed unit becomes a liberty cell whose arcs carry its port
# budgets. An input must arrive by the input delay that the unit's own run
# assumed, and an output arrives when the unit's output delay leaves it the
# rest of the period. Both arcs give up the setup uncertainty, which the
# unit's own run kept inside the unit.
# OpenSTA keeps the brackets of an escaped Verilog name escaped
proc liberty_name {name} {
  return [string map {\\ {} [ \\[ ] \\]} $name]
}

set boxes [open $results/1_1_blackboxes.v]
set lib [open $results/1_3_boxes.lib w]
puts $lib "library (hbf_boxes) \{"
puts $lib "  delay_model : table_lookup;"
puts $lib "  time_unit : \"1ps\";"
puts $lib "  capacitive_load_unit (1, ff);"
puts $lib "  voltage_unit : \"1V\";"
puts $lib "  current_unit : \"1mA\";"
puts $lib "  pulling_resistance_unit : \"1kohm\";"
set widths {}
set cells {}
set module ""
foreach line [split [read $boxes] "\n"] {
  if {[regexp {^module\s+(\S+)} $line -> name]} {
    set module [liberty_name $name]
    lappend cells $module {}
  } elseif {[regexp {^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;} $line -> direction msb lsb name]} {
    set entry [dict get $cells $module]
    lappend entry [list [string trimleft $name \\] $direction $msb $lsb]
    dict set cells $module $entry
    if {$msb != ""} {
      dict set widths "${msb}_$lsb" 1
    }
  }
}
close $boxes

# bus types
foreach range [dict keys $widths] {
  lassign [split $range _] msb lsb
  puts $lib "  type (bus_$range) \{"
  puts $lib "    base_type : array;"
  puts $lib "    data_type : bit;"
  set bits [expr {abs($msb - $lsb) + 1}]
  puts $lib "    bit_width : $bits;"
  puts $lib "    bit_from : $msb;"
  puts $lib "    bit_to : $lsb;"
  set downto [expr {$msb >= $lsb ? "true" : "false"}]
  puts $lib "    downto : $downto;"
  puts $lib "  \}"
}

# afe ports and resets are left without arcs, as in the synthesis timing
foreach {module ports} $cells {
  set unit [lindex [split $module "\$"] 0]
  puts $lib "  cell (\"$module\") \{"
  foreach port $ports {
    lassign $port name direction msb lsb
    if {$msb == ""} {
      puts $lib "    pin (\"[liberty_name $name]\") \{"
    } else {
      puts $lib "    bus (\"[liberty_name $name]\") \{"
      puts $lib "      bus_type : bus_${msb}_$lsb;"
    }
    puts $lib "      direction : $direction;"
    if {$name == "clk"} {
      puts $lib "      clock : true;"
    } elseif {![string match afe_* $name] && $name != "tx_trigger" && $name != "rst_n"} {
      set arc [expr {$clk_period - $core_setup_uncertainty - [boundary_delay $unit $name $direction]}]
      puts $lib "      timing () \{"
      puts $lib "        related_pin : \"clk\";"
      if {$direction == "input"} {
        puts $lib "        timing_type : setup_rising;"
        puts $lib "        rise_constraint (scalar) \{ values (\"$arc\"); \}"
        puts $lib "        fall_constraint (scalar) \{ values (\"$arc\"); \}"
      } else {
        puts $lib "        timing_type : rising_edge;"
        puts $lib "        cell_rise (scalar) \{ values (\"$arc\"); \}"
        puts $lib "        cell_fall (scalar) \{ values (\"$arc\"); \}"
        puts $lib "        rise_transition (scalar) \{ values (\"20\"); \}"
        puts $lib "        fall_transition (scalar) \{ values (\"20\"); \}"
      }
      puts $lib "      \}"
    }
    puts $lib "    \}"
  }
  puts $lib "  \}"
}
puts $lib "\}"
close $lib

foreach file $::env(LIB_FILES) {
  read_liberty $file
}
read_liberty $results/1_3_boxes.lib
read_verilog $results/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Paths from a reset into registers are cut, as in the timing of a unit
# alone. The boxes carry no arcs from a reset, because each unit's own run
# times rst_n to its output ports with the block's delays.
set_false_path -from [get_ports -quiet {rst_n afe_rst_n*}] \
  -to [get_clocks -quiet {core_clk afe_clk_*}]

# A block port that meets a black box would count its driving cell twice,
# because the unit's own run already timed it from the port.
set_drive 0 [all_inputs]

set corner_args {}
source $::env(HBF_SYN_DIR)/timing_report.tcl

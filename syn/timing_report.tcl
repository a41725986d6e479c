set report $::env(REPORTS_DIR)/synth_timing.rpt
set summary [open $::env(REPORTS_DIR)/synth_timing_summary.txt w]

proc path_line {kind name path} {
  set points [get_property $path points]
  # logic depth counts the cells after the launching register
  set cells 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
      incr cells
    }
  }
  if {[get_property [get_property [lindex $points 0] pin] is_register_clock]} {
    incr cells -1
  }
  return [format "%s %s slack %.1f depth %d start %s end %s" $kind $name \
    [get_property $path slack] $cells [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# worst path per clock
foreach clock [all_clocks] {
  set name [get_name $clock]
  set paths [find_timing_paths -path_delay max {*}$corner_args -to $clock -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $summary "clock $name unconstrained"
  } else {
    puts $summary [path_line clock $name [lindex $paths 0]]
  }
}

# worst path from each reset port
set resets [get_ports -quiet {rst_n afe_rst_n*}]
foreach port $resets {
  set name [get_full_name $port]
  set paths [find_timing_paths -path_delay max {*}$corner_args -from $port -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $summary "reset $name unconstrained"
  } else {
    puts $summary [path_line reset $name [lindex $paths 0]]
  }
}

# worst path per top-level instance, by the endpoint's instance, and per
# instance two levels down in a file of its own
set units [dict create]
set blocks [dict create]
set block_file [open $::env(REPORTS_DIR)/synth_timing_blocks.txt w]
foreach path [find_timing_paths -path_delay max {*}$corner_args -group_path_count 20000 \
    -endpoint_path_count 1 -sort_by_slack] {
  set endpoint [get_full_name [get_property $path endpoint]]
  set levels [split $endpoint "/"]
  if {[llength $levels] > 2} {
    set unit [lindex [split $endpoint "/."] 0]
    set block [join [lrange $levels 0 [expr {min([llength $levels] - 3, 1)}]] "/"]
  } else {
    set unit $::env(DESIGN_NAME)
    set block $::env(DESIGN_NAME)
  }
  if {![dict exists $units $unit]} {
    dict set units $unit 1
    puts $summary [path_line unit $unit $path]
  }
  if {![dict exists $blocks $block]} {
    dict set blocks $block 1
    puts $block_file [path_line block $block $path]
  }
}
close $summary
close $block_file

report_checks -path_delay max {*}$corner_args -group_path_count 5 -fields {fanout} -digits 1 \
  > $report
report_checks -path_delay max {*}$corner_args -group_path_count 20 -endpoint_path_count 1 \
  -format end >> $report
if {[llength $resets] > 0} {
  report_checks -path_delay max {*}$corner_args -from $resets -fields {fanout} -digits 1 >> $report
  report_checks -path_delay max {*}$corner_args -from $resets -group_path_count 100 \
    -endpoint_path_count 1 -format end >> $report
}
report_tns -max >> $report
report_wns -max >> $report

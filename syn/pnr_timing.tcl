source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# extracted parasitics of the routed layout
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
set block [ord::get_db_block]

# cells and their area, leaving out fill, decap and tap cells
set dbu [$block getDefUnits]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[string match FILLER* $name] || [string match DECAP* $name] ||
      [string match TAPCELL* $name]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $cell_area]
puts $summary [format "core_area %.1f" $core_area]

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

# worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $summary "$check $corner unconstrained"
    } else {
      set path [lindex $paths 0]
      puts $summary [format "%s %s slack %.1f start %s end %s" $check $corner \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
# earliest and latest arrival of the clock at a sink, rise to rise
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clk -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  if {[regexp -line {^\s*([-\d.]+)\s+([-\d.]+)\s+latency$} $text -> early late]} {
    puts $summary "latency $corner min $early max $late"
  }
}
close $summary

set report $::env(REPORTS_DIR)/pnr_timing.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 -digits 1 >> $report
  report_checks -path_delay min -corner $corner -group_path_count 3 -digits 1 >> $report
}
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report

# Black-box the units only after slang has elaborated the whole design,
# because slang refuses a black box with interface ports. Slang names the
# module of every instance NAME$PATH.
set boxes {}
foreach unit $::env(HBF_UNITS) {
  foreach module [tee -q -s result.string select -list-mod ${unit}\$*] {
    blackbox $module
    lappend boxes $module
  }
}

# their ports, for the timing models of the top
select {*}[lmap box $boxes {string cat = $box}]
write_verilog -blackboxes -selected -noattr $::env(RESULTS_DIR)/1_1_blackboxes.v
select -clear

# Keep each engine's own logic a module of its own, so that ABC maps the
# eight engines one at a time instead of the whole shell at once.
foreach module [tee -q -s result.string select -list-mod hbf_engine\$*] {
  setattr -mod -set keep_hierarchy 1 $module
}
